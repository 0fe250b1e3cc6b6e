# rt_capture_ctrl: pointers never overrun, exact pre-trigger count, no more
# post-trigger records than the post count allows (doc/spec.rst, Capture
# control), at DEPTH 16, 32, 64 and 128. The data widths only size the record
# word, which no check reads: DEPTH 64 runs at the default parameter set and
# DEPTH 128 at the widest, 16 and 32 at small widths. Run from build/formal
# (formal/formal.mk).
#
# Each DEPTH is proven in two tasks. model_*: the ports equal the spec model
# of fv_capture_ctrl.sv in every clock (the a_model_* assertions alone), by
# abc pdr; this needs only equalities between the design's state and the
# model's, so it closes fast at every DEPTH. prop_*: the properties (a_ptr_*,
# a_pre_*, a_post_*), with the invariants of the model (a_lem_*), by
# k-induction, assuming the a_model_* assertions. That assumption holds in
# every reachable state once model_* has passed, so the pair is a full proof;
# either task failing fails the target. cover_d16 reaches the interesting
# cases under the same assumption, so it excludes none of them.
[tasks]
model_d16 model d16
prop_d16 prop d16
model_d32 model d32
prop_d32 prop d32
model_d64 model d64
prop_d64 prop d64
model_d128 model d128
prop_d128 prop d128
cover_d16 cover d16

[options]
model: mode prove
prop: mode prove
prop: depth 2
cover: mode cover
cover: depth 40

[engines]
# sby calls pdr with -l (anytime schedule); the -l here toggles it off again,
# which proves these several times faster.
model: abc pdr -l
prop: smtbmc yices
cover: smtbmc yices

[script]
d16: read_slang -DSYNTHESIS -G DATA_W=8 -G ADDR_W=2 -G DEPTH=16 -G TS_W=8 --top fv_capture_ctrl rt_pkg.sv rt_capture_ctrl.sv fv_capture_ctrl.sv
d32: read_slang -DSYNTHESIS -G DATA_W=8 -G ADDR_W=2 -G DEPTH=32 -G TS_W=8 --top fv_capture_ctrl rt_pkg.sv rt_capture_ctrl.sv fv_capture_ctrl.sv
d64: read_slang -DSYNTHESIS -G DATA_W=16 -G ADDR_W=4 -G DEPTH=64 -G TS_W=16 --top fv_capture_ctrl rt_pkg.sv rt_capture_ctrl.sv fv_capture_ctrl.sv
d128: read_slang -DSYNTHESIS -G DATA_W=32 -G ADDR_W=16 -G DEPTH=128 -G TS_W=24 --top fv_capture_ctrl rt_pkg.sv rt_capture_ctrl.sv fv_capture_ctrl.sv
model: chformal -assert -remove fv_capture_ctrl/a_* fv_capture_ctrl/a_model_* %d
prop: chformal -assert2assume fv_capture_ctrl/a_model_*
cover: chformal -assert2assume fv_capture_ctrl/a_model_*
prep -top fv_capture_ctrl

[files]
../../rtl/rt_pkg.sv
../../rtl/rt_capture_ctrl.sv
../../formal/fv_capture_ctrl.sv
