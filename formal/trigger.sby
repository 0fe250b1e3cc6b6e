# rt_trigger, sequence mode (doc/spec.rst, Sequence mode): a firing cycle or
# trip record had a stage-A event at most WINDOW clocks before it (any time
# with WINDOW 0), after the last ARM and with the stage taking events since
# (a trip may also follow a stage-A cycle record of its clock); the firing
# record is a stage-B event and not a stage-A one; SEQ_ARMED is 1 exactly
# while the window is open. The window and the counters keep the RTL's
# widths (16-bit WINDOW, any value). Default parameter set (DATA_W 16,
# ADDR_W 4) and the widest (DATA_W 32, ADDR_W 16). Run from build/formal
# (formal/formal.mk).
#
# Each parameter set is proven in two tasks. model_*: SEQ_ARMED equals the
# count-down view of the window in fv_trigger.sv (a_model_armed alone), by
# abc pdr; it needs only equalities between the sequencer's state and the
# view's. prop_*: the properties (a_seq_*), with the invariants that tie the
# count-down view to the clocks since the stage-A event (a_lem_*), by
# k-induction, assuming a_model_armed. That assumption holds in every
# reachable state once model_* has passed, so the pair is a full proof;
# either task failing fails the target. The cover task reaches the
# interesting cases under the same assumption.
[tasks]
model_def model def
prop_def prop def
model_max model max
prop_max prop max
cover_def cover def

[options]
model: mode prove
prop: mode prove
prop: depth 3
cover: mode cover
cover: depth 12

[engines]
model: abc pdr
prop: smtbmc yices
cover: smtbmc yices

[script]
def: read_slang -DSYNTHESIS -G DATA_W=16 -G ADDR_W=4 --top fv_trigger rt_pkg.sv rt_trig_match.sv rt_trig_seq.sv rt_trigger.sv fv_trigger.sv
max: read_slang -DSYNTHESIS -G DATA_W=32 -G ADDR_W=16 --top fv_trigger rt_pkg.sv rt_trig_match.sv rt_trig_seq.sv rt_trigger.sv fv_trigger.sv
model: chformal -assert -remove fv_trigger/a_* fv_trigger/a_model_* %d
model: chformal -assume -remove fv_trigger/e_cfg_steady
prop: chformal -assert2assume fv_trigger/a_model_*
cover: chformal -assert2assume fv_trigger/a_model_*
prep -top fv_trigger

[files]
../../rtl/rt_pkg.sv
../../rtl/rt_trig_match.sv
../../rtl/rt_trig_seq.sv
../../rtl/rt_trigger.sv
../../formal/fv_trigger.sv
