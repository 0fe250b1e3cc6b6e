# Mutant u07 of the ud_port mutant table (tests/cases/ud_mutants.tsv):
# ud_rx.sv line 78, "out_kind_nxt  = out_kind_r;" becomes
# "out_kind_nxt  = ENT_BYTE;" (the output entry's kind is no longer held
# in the clocks with no entry). Proves, by k-induction (smtbmc), that the
# mutant and the unmutated ud_rx, from the same initial state and on the
# same inputs (any i_rx, any i_ready, reset at any clock), give the same
# o_valid in every clock and the same o_entry in every clock with o_valid
# high: the mutant is equivalent at the receiver's entry interface. In
# ud_port the entry is used only there: the RX FIFO stores o_entry only on
# a push, and a push is o_valid (ud_port specification, Receiver, Entries
# and overrun: one entry, held one clock, written if the FIFO has room);
# no output of the port can tell the mutant from the design. Tasks: CLK_DIV 16 with GAP_BITS 2 (the
# mutant's test set), CLK_DIV 17 with GAP_BITS 5, the default 139 with
# GAP_BITS 100; cover: the copies' kinds differ in some clock, and a
# frame's data bits are reached.
# Run (from the repository root): bash formal/equiv/equiv.sh tests/cases/ud_mutants.tsv u07
[tasks]
prove_d16 prove d16
prove_d17 prove d17
prove_d139 prove d139
cover_d16 cover d16

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
d16: read_slang -DSYNTHESIS -G CLK_DIV=16 -G GAP_BITS=2 --top ud_u07_miter ud_pkg.sv cm_sync_2ff.sv ud_rx.sv ud_rx_mut.sv ud_u07_miter.sv
d17: read_slang -DSYNTHESIS -G CLK_DIV=17 -G GAP_BITS=5 --top ud_u07_miter ud_pkg.sv cm_sync_2ff.sv ud_rx.sv ud_rx_mut.sv ud_u07_miter.sv
d139: read_slang -DSYNTHESIS -G CLK_DIV=139 -G GAP_BITS=100 --top ud_u07_miter ud_pkg.sv cm_sync_2ff.sv ud_rx.sv ud_rx_mut.sv ud_u07_miter.sv
prep -top ud_u07_miter
setundef -anyseq

[files]
rtl/ud_pkg.sv
rtl/cm_sync_2ff.sv
rtl/ud_rx.sv
build/formal_equiv/u07/ud_rx_mut.sv
formal/equiv/ud_u07_miter.sv
