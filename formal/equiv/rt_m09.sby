# Mutant m09 of the ribbon-trace mutant table (tests/cases/mutants.tsv):
# rt_trig_seq.sv line 67, "left_r    <= '0;" becomes "left_r    <= '1;"
# (the reset value of the sequencer's window counter). Proves that the
# mutant and the unmutated rt_trig_seq, from the same initial state with a
# reset in the first clock, then on the same free inputs (sequence enable,
# any 16-bit window, take, the stage-A and stage-B events) and the same
# reset at any later clock, give the same o_cnt_cyc, o_cnt_trip, o_expired
# and o_armed in every clock: the mutant is equivalent at the unit's
# outputs, so at ribbon_trace's. rt_trig_seq takes no parameters (WINDOW is
# 16 bits at every parameter set of ribbon_trace, and rt_trigger passes
# none), so one netlist stands for the default, the narrowest and the
# widest set. Tasks: prove_pdr, the proof by abc pdr; prove_kind, the same
# assertions (outputs and the miter's stated invariants) by k-induction;
# cover: the counters differ after a reset, and a window opened while they
# differ, and a window of 3 clocks or more, run out (o_expired).
# Run (from the repository root): bash formal/equiv/equiv.sh tests/cases/mutants.tsv m09
[tasks]
prove_pdr prove pdr
prove_kind prove kind
cover

[options]
prove: mode prove
kind: depth 3
cover: mode cover
cover: depth 12

[engines]
pdr: abc pdr
kind: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top rt_m09_miter rt_trig_seq.sv rt_trig_seq_mut.sv rt_m09_miter.sv
prep -top rt_m09_miter
setundef -anyseq

[files]
rtl/rt_trig_seq.sv
build/formal_equiv/m09/rt_trig_seq_mut.sv
formal/equiv/rt_m09_miter.sv
