# rt_cycle_decoder: IDLE the clock after any idle sample and after a RESYNC
# sample with chip select inactive, RESYNC held while chip select is active,
# never three descriptors in a row, at most floor(L/2) + 1 closes in L samples
# (doc/spec.rst, Bus phase model). The framing does not depend on the widths:
# the default parameter set (DATA_W 16, ADDR_W 4, TCNT_W 8), the widest
# (DATA_W 32, ADDR_W 16, TCNT_W 12, *_max) and two small ones (DATA_W 16,
# ADDR_W 2, TCNT_W 4; DATA_W 32, ADDR_W 4, TCNT_W 8, *_wide). The timeout is a
# free input (free) or comes from rt_timing_checker with free limits (chk).
# The *_kind tasks repeat prove_free and prove_free_max by k-induction (depth
# 8: the close-rate window is 8 samples). Run from build/formal
# (formal/formal.mk).
[tasks]
prove_free prove free
prove_free_kind prove_kind free_kind
prove_chk prove chk
prove_free_wide prove free_wide
prove_free_def prove free_def
prove_chk_def prove chk_def
prove_free_max prove free_max
prove_chk_max prove chk_max
prove_free_max_kind prove_kind free_max_kind
cover_chk cover chk
cover_chk_max cover chk_max

[options]
prove: mode prove
prove_kind: mode prove
prove_kind: depth 8
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
prove_kind: smtbmc yices
cover: smtbmc yices

[script]
free: read_slang -DSYNTHESIS -G USE_CHECKER=0 --top fv_cycle_decoder rt_pkg.sv rt_cycle_decoder.sv rt_timing_checker.sv fv_cycle_decoder.sv
chk: read_slang -DSYNTHESIS -G USE_CHECKER=1 --top fv_cycle_decoder rt_pkg.sv rt_cycle_decoder.sv rt_timing_checker.sv fv_cycle_decoder.sv
# At the ports RESYNC with chip select held looks like CS_SETUP, STROBE or
# HOLD for any number of clocks, so k-induction (depth 8) follows RESYNC only
# through its first 6 chip-select samples; pdr follows it however long.
free_kind: read_slang -DSYNTHESIS -G USE_CHECKER=0 -G RESYNC_SPAN=6 --top fv_cycle_decoder rt_pkg.sv rt_cycle_decoder.sv rt_timing_checker.sv fv_cycle_decoder.sv
free_wide: read_slang -DSYNTHESIS -G USE_CHECKER=0 -G DATA_W=32 -G ADDR_W=4 -G TCNT_W=8 --top fv_cycle_decoder rt_pkg.sv rt_cycle_decoder.sv rt_timing_checker.sv fv_cycle_decoder.sv
free_def: read_slang -DSYNTHESIS -G USE_CHECKER=0 -G DATA_W=16 -G ADDR_W=4 -G TCNT_W=8 --top fv_cycle_decoder rt_pkg.sv rt_cycle_decoder.sv rt_timing_checker.sv fv_cycle_decoder.sv
chk_def: read_slang -DSYNTHESIS -G USE_CHECKER=1 -G DATA_W=16 -G ADDR_W=4 -G TCNT_W=8 --top fv_cycle_decoder rt_pkg.sv rt_cycle_decoder.sv rt_timing_checker.sv fv_cycle_decoder.sv
free_max: read_slang -DSYNTHESIS -G USE_CHECKER=0 -G DATA_W=32 -G ADDR_W=16 -G TCNT_W=12 --top fv_cycle_decoder rt_pkg.sv rt_cycle_decoder.sv rt_timing_checker.sv fv_cycle_decoder.sv
free_max_kind: read_slang -DSYNTHESIS -G USE_CHECKER=0 -G DATA_W=32 -G ADDR_W=16 -G TCNT_W=12 -G RESYNC_SPAN=6 --top fv_cycle_decoder rt_pkg.sv rt_cycle_decoder.sv rt_timing_checker.sv fv_cycle_decoder.sv
chk_max: read_slang -DSYNTHESIS -G USE_CHECKER=1 -G DATA_W=32 -G ADDR_W=16 -G TCNT_W=12 --top fv_cycle_decoder rt_pkg.sv rt_cycle_decoder.sv rt_timing_checker.sv fv_cycle_decoder.sv
prep -top fv_cycle_decoder

[files]
../../rtl/rt_pkg.sv
../../rtl/rt_cycle_decoder.sv
../../rtl/rt_timing_checker.sv
../../formal/fv_cycle_decoder.sv
