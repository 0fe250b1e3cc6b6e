# pw_pwm properties 3, 4 and 5 (pw_pwm specification, Verification) at the
# ports, every input free: shadow loads only at the edge after an update event
# (derived in the wrapper from the specification's time base) or a stopped
# clock; kill, MOE 0 and the MOE rise at the pins; one ACK or ERR per strobe.
# Default (CNT_W 16, DT_W 10), narrowest (8, 10) and widest (16, 16) sets.
# smtbmc k-induction. Run from build/formal.
[tasks]
prove_def def
prove_min min
prove_max max

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
def: read_slang -DSYNTHESIS -G CNT_W=16 -G DT_W=10 -G CHECK=1 --top fv_pw_top cm_wb_regif.sv pw_pkg.sv pw_timebase.sv pw_compare.sv pw_deadtime.sv pw_outstage.sv pw_regs.sv pw_pwm.sv fv_pw_top.sv
min: read_slang -DSYNTHESIS -G CNT_W=8 -G DT_W=10 -G CHECK=1 --top fv_pw_top cm_wb_regif.sv pw_pkg.sv pw_timebase.sv pw_compare.sv pw_deadtime.sv pw_outstage.sv pw_regs.sv pw_pwm.sv fv_pw_top.sv
max: read_slang -DSYNTHESIS -G CNT_W=16 -G DT_W=16 -G CHECK=1 --top fv_pw_top cm_wb_regif.sv pw_pkg.sv pw_timebase.sv pw_compare.sv pw_deadtime.sv pw_outstage.sv pw_regs.sv pw_pwm.sv fv_pw_top.sv
prep -top fv_pw_top

[files]
../../rtl/cm_wb_regif.sv
../../rtl/pw_pkg.sv
../../rtl/pw_timebase.sv
../../rtl/pw_compare.sv
../../rtl/pw_deadtime.sv
../../rtl/pw_outstage.sv
../../rtl/pw_regs.sv
../../rtl/pw_pwm.sv
../../formal/fv_pw_top.sv
