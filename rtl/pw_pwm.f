rtl/cm_wb_regif.sv
rtl/pw_pkg.sv
rtl/pw_timebase.sv
rtl/pw_compare.sv
rtl/pw_deadtime.sv
rtl/pw_outstage.sv
rtl/pw_regs.sv
rtl/pw_pwm.sv
