# Drive system test: the host model drives hb_bridge (DATA_W 32, ADDR_W 12,
# WB_BASE 0), a bench address decoder maps pw_pwm, ot_trip and as_adc_seq at
# 0x0000, 0x1000 and 0x2000, the blocks wired as the drive wires them, SPI ADC
# models on the four chip selects, and ribbon_trace watching the host bus.
TESTS += drive_sys
drive_sys_TOP   := tb_drive_sys
drive_sys_SRCS  := tb/common/hbus_host_pkg.sv tb/common/hbus_host_if.sv tb/common/rt_wb_if.sv \
                   tb/common/rt_wb_checker.sv tb/as_top/as_top_pkg.sv tb/as_top/as_adc_model.sv \
                   tb/drive_sys/tb_drive_sys.sv
drive_sys_BUILD := drive_sys
drive_sys_FLIST := rtl/hb_bridge.f rtl/ribbon_trace.f rtl/pw_pwm.f rtl/ot_trip.f rtl/as_adc_seq.f
drive_sys_ARGS  := +verilator+error+limit+20
drive_sys_SEED  := 1
drive_sys_POST  := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log
