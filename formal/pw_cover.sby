# pw_pwm proofs' cover points (pw_pwm specification, Verification): the gate
# path turns a side on after a delay of several clocks, suppresses a run of
# exactly its delay, switches with dead time 0, kills an active output, enables
# again, refuses an enable, drives an active-low output; at the ports an ACK,
# an ERR, an update event that changes an active copy while running, a kill
# with MOE set, an MOE rise and a high side on. smtbmc BMC. Run from build/formal.
[tasks]
cover_gate gate
cover_top top

[options]
mode cover
gate: depth 24
top: depth 24

[engines]
smtbmc yices

[script]
gate: read_slang -DSYNTHESIS -G DT_W=10 -G CHECK=0 --top fv_pw_gate pw_pkg.sv pw_deadtime.sv pw_outstage.sv fv_pw_gate.sv
gate: prep -top fv_pw_gate
top: read_slang -DSYNTHESIS -G CNT_W=8 -G DT_W=10 -G CHECK=0 --top fv_pw_top cm_wb_regif.sv pw_pkg.sv pw_timebase.sv pw_compare.sv pw_deadtime.sv pw_outstage.sv pw_regs.sv pw_pwm.sv fv_pw_top.sv
top: prep -top fv_pw_top

[files]
../../rtl/cm_wb_regif.sv
../../rtl/pw_pkg.sv
../../rtl/pw_timebase.sv
../../rtl/pw_compare.sv
../../rtl/pw_deadtime.sv
../../rtl/pw_outstage.sv
../../rtl/pw_regs.sv
../../rtl/pw_pwm.sv
../../formal/fv_pw_gate.sv
../../formal/fv_pw_top.sv
