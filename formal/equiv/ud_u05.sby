# Mutant u05 of the ud_port mutant table (tests/cases/ud_mutants.tsv):
# ud_cmd.sv line 403, "hdr_idx_r     <= '0;" becomes "hdr_idx_r     <= '1;"
# (the header index's reset value). Proves by k-induction (smtbmc), on the
# unmutated ud_cmd with any entry stream, TX room and access end and a
# reset at any clock, that in CMD_HDR hdr_idx_r has always been written
# since the last reset (by IDLE taking the opcode: hdr_idx_nxt =
# UD_HDR_FLAGS, which does not read the register) and holds the number of
# header bytes taken since that opcode. hdr_idx_r is read nowhere else:
# its other uses in ud_cmd.sv are its own hold (hdr_idx_nxt = hdr_idx_r)
# and the CMD_HDR branch (the field case, the address bytes, the last-byte
# compare and the increment); no assertion reads it. So its reset value
# never reaches another register or an output: until the first opcode the
# mutant and the design differ in hdr_idx_r alone, and from the opcode on
# not at all. The mutant is equivalent (no output of ud_port can tell it).
# Tasks: WR_WORDS 1 (the narrowest set), 16 (default); cover: the header's
# last byte reached.
# Run (from the repository root): bash formal/equiv/equiv.sh tests/cases/ud_mutants.tsv u05
[tasks]
prove_w1 prove w1
prove_w16 prove w16
cover_w1 cover w1

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
w1: read_slang -DSYNTHESIS -G WR_WORDS=1 --top ud_u05_fv ud_pkg.sv ud_flop_ram.sv ud_cmd.sv ud_u05_fv.sv
w16: read_slang -DSYNTHESIS -G WR_WORDS=16 --top ud_u05_fv ud_pkg.sv ud_flop_ram.sv ud_cmd.sv ud_u05_fv.sv
prep -top ud_u05_fv
techmap t:$shiftx
setundef -anyseq

[files]
rtl/ud_pkg.sv
rtl/ud_flop_ram.sv
rtl/ud_cmd.sv
formal/equiv/ud_u05_fv.sv
