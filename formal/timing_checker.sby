# rt_timing_checker: each violation bit raised iff its rule holds, and the
# live timeout rule (doc/spec.rst, Timing checker). DATA_W 32 / TCNT_W 4
# (four lanes, WCNT_W 7 wider than TCNT_W), DATA_W 16 / TCNT_W 8 (defaults),
# DATA_W 8 / TCNT_W 12 and DATA_W 32 / TCNT_W 12 (widest). Run from
# build/formal (formal/formal.mk).
[tasks]
prove_d32t4 prove d32t4
prove_d16t8 prove d16t8
prove_d8t12 prove d8t12
prove_d32t12 prove d32t12
cover_d32t4 cover d32t4

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 4

[engines]
smtbmc yices

[script]
d32t4: read_slang -DSYNTHESIS -G DATA_W=32 -G TCNT_W=4 --top fv_timing_checker rt_pkg.sv rt_timing_checker.sv fv_timing_checker.sv
d16t8: read_slang -DSYNTHESIS -G DATA_W=16 -G TCNT_W=8 --top fv_timing_checker rt_pkg.sv rt_timing_checker.sv fv_timing_checker.sv
d8t12: read_slang -DSYNTHESIS -G DATA_W=8 -G TCNT_W=12 --top fv_timing_checker rt_pkg.sv rt_timing_checker.sv fv_timing_checker.sv
d32t12: read_slang -DSYNTHESIS -G DATA_W=32 -G TCNT_W=12 --top fv_timing_checker rt_pkg.sv rt_timing_checker.sv fv_timing_checker.sv
prep -top fv_timing_checker

[files]
../../rtl/rt_pkg.sv
../../rtl/rt_timing_checker.sv
../../formal/fv_timing_checker.sv
