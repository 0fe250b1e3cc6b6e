# Mutant u22 of the ud_port mutant table (tests/cases/ud_mutants.tsv):
# ud_flop_ram.sv line 29, "o_rd_data = '0;" becomes "o_rd_data = '1;"
# (the value read at an address past DEPTH, which exists only when DEPTH
# is not a power of two). Proves by k-induction (smtbmc), on the unmutated
# units with free inputs and a reset at any clock:
# - fifo_*: ud_fifo never reads its storage past DEPTH (the read pointer
#   stays below DEPTH), at DEPTH 3, 5, 14 (the narrowest RX_DEPTH), 42,
#   80 (the default RX_DEPTH), 138 and 255: in the RX and TX FIFOs the
#   fault changes no value read;
# - cmd_*: ud_cmd requests a write access only with the write buffer read
#   below WR_WORDS, at WR_WORDS 1 (the narrowest set, where a one-word
#   buffer is read at address 1 for every odd word of a read), 3, 5 and
#   17: write data o_req_dat never comes from past DEPTH.
# The write buffer's read data is o_req_dat and nothing else (ud_cmd.sv),
# and the master loads it into o_wb_dat only when an access starts
# (ud_wb_master.sv), so the fault can change o_wb_dat only for a read
# access (and after it, with o_wb_cyc low), where the ud_port
# specification leaves o_wb_dat undefined (Pins: "For a read, o_wb_dat is
# not defined"; the data registers are meaningful only while o_wb_cyc is
# high). The mutant changes no output the specification defines.
# Run (from the repository root): bash formal/equiv/equiv.sh tests/cases/ud_mutants.tsv u22
[tasks]
fifo_3 fifo d3
fifo_5 fifo d5
fifo_14 fifo d14
fifo_42 fifo d42
fifo_80 fifo d80
fifo_138 fifo d138
fifo_255 fifo d255
cmd_w1 cmd w1
cmd_w3 cmd w3
cmd_w5 cmd w5
cmd_w17 cmd w17
cover_fifo_5 fifo d5 cover
cover_cmd_w3 cmd w3 cover

[options]
mode prove
depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
d3: read_slang -DSYNTHESIS -G DEPTH=3 --top ud_u22_fifo_fv ud_pkg.sv ud_flop_ram.sv ud_fifo.sv ud_u22_fv.sv
d5: read_slang -DSYNTHESIS -G DEPTH=5 --top ud_u22_fifo_fv ud_pkg.sv ud_flop_ram.sv ud_fifo.sv ud_u22_fv.sv
d14: read_slang -DSYNTHESIS -G DEPTH=14 --top ud_u22_fifo_fv ud_pkg.sv ud_flop_ram.sv ud_fifo.sv ud_u22_fv.sv
d42: read_slang -DSYNTHESIS -G DEPTH=42 --top ud_u22_fifo_fv ud_pkg.sv ud_flop_ram.sv ud_fifo.sv ud_u22_fv.sv
d80: read_slang -DSYNTHESIS -G DEPTH=80 --top ud_u22_fifo_fv ud_pkg.sv ud_flop_ram.sv ud_fifo.sv ud_u22_fv.sv
d138: read_slang -DSYNTHESIS -G DEPTH=138 --top ud_u22_fifo_fv ud_pkg.sv ud_flop_ram.sv ud_fifo.sv ud_u22_fv.sv
d255: read_slang -DSYNTHESIS -G DEPTH=255 --top ud_u22_fifo_fv ud_pkg.sv ud_flop_ram.sv ud_fifo.sv ud_u22_fv.sv
w1: read_slang -DSYNTHESIS -G WR_WORDS=1 --top ud_u22_cmd_fv ud_pkg.sv ud_flop_ram.sv ud_fifo.sv ud_cmd.sv ud_u22_fv.sv
w3: read_slang -DSYNTHESIS -G WR_WORDS=3 --top ud_u22_cmd_fv ud_pkg.sv ud_flop_ram.sv ud_fifo.sv ud_cmd.sv ud_u22_fv.sv
w5: read_slang -DSYNTHESIS -G WR_WORDS=5 --top ud_u22_cmd_fv ud_pkg.sv ud_flop_ram.sv ud_fifo.sv ud_cmd.sv ud_u22_fv.sv
w17: read_slang -DSYNTHESIS -G WR_WORDS=17 --top ud_u22_cmd_fv ud_pkg.sv ud_flop_ram.sv ud_fifo.sv ud_cmd.sv ud_u22_fv.sv
fifo: prep -top ud_u22_fifo_fv
cmd: prep -top ud_u22_cmd_fv
techmap t:$shiftx
setundef -anyseq

[files]
rtl/ud_pkg.sv
rtl/ud_flop_ram.sv
rtl/ud_fifo.sv
rtl/ud_cmd.sv
formal/equiv/ud_u22_fv.sv
