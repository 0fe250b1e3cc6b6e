# pw_pwm properties 1, 2 and 4 (pw_pwm specification, Verification) on the gate
# path: no overlap at the pins, every side on only after its run has lasted the
# delay active at the run's first clock (hence the dead-time spacing), kill and
# MOE 0 give inactive outputs, MOE rises only after a set with i_kill low. Any
# demands, dead times changing at any clock, kills and enable writes; at DT_W 10
# (default) and 16 (widest). smtbmc k-induction with invariants that tie each
# generator's state to the specification's run. Run from build/formal.
[tasks]
prove_dt10 dt10
prove_dt16 dt16

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
dt10: read_slang -DSYNTHESIS -G DT_W=10 -G CHECK=1 --top fv_pw_gate pw_pkg.sv pw_deadtime.sv pw_outstage.sv fv_pw_gate.sv
dt16: read_slang -DSYNTHESIS -G DT_W=16 -G CHECK=1 --top fv_pw_gate pw_pkg.sv pw_deadtime.sv pw_outstage.sv fv_pw_gate.sv
prep -top fv_pw_gate

[files]
../../rtl/pw_pkg.sv
../../rtl/pw_deadtime.sv
../../rtl/pw_outstage.sv
../../formal/fv_pw_gate.sv
