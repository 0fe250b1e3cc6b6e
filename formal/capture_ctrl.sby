# rt_capture_ctrl: pointers never overrun, exact pre-trigger count
# (doc/spec.rst, Capture control). DEPTH 16 and 32; the data widths only
# size the record word, so they are kept small. Run from build/formal
# (formal/formal.mk).
[tasks]
prove_d16 prove d16
prove_d32 prove d32
cover_d16 cover d16

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
# sby calls pdr with -l (anytime schedule); the -l here toggles it off again,
# which proves these several times faster.
prove: abc pdr -l
cover: smtbmc yices

[script]
d16: read_slang -DSYNTHESIS -G DEPTH=16 --top fv_capture_ctrl rt_pkg.sv rt_capture_ctrl.sv fv_capture_ctrl.sv
d32: read_slang -DSYNTHESIS -G DEPTH=32 --top fv_capture_ctrl rt_pkg.sv rt_capture_ctrl.sv fv_capture_ctrl.sv
prep -top fv_capture_ctrl

[files]
../../rtl/rt_pkg.sv
../../rtl/rt_capture_ctrl.sv
../../formal/fv_capture_ctrl.sv
