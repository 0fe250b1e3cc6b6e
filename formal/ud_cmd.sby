# ud_port properties 2 to 4 (ud_port specification, Verification) on ud_cmd with
# ud_wb_master, any RX entry stream, TX room and Wishbone answer: crc, a request only
# from a checked frame; one, one response per frame; bound and bound_ready, IDLE
# within four pushes and one clock after a gap or a break (m + 5 with room in every
# clock). WR_WORDS 2, WB_TIMEOUT 3 and the widest WR_WORDS 32. smtbmc k-induction
# with the shadow parser's invariants. Run from build/formal.
[tasks]
crc_w2 prove
crc_w32 prove
one_w2 prove
one_w32 prove
bound_w2 prove
bound_ready_w2 prove
cover_w2 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
crc_w2: read_slang -DSYNTHESIS -G WR_WORDS=2 -G WB_TIMEOUT=3 -G CHECK=2 -G READY=0 --top fv_ud_cmd ud_pkg.sv ud_flop_ram.sv ud_wb_master.sv ud_cmd.sv fv_ud_cmd.sv
crc_w32: read_slang -DSYNTHESIS -G WR_WORDS=32 -G WB_TIMEOUT=3 -G CHECK=2 -G READY=0 --top fv_ud_cmd ud_pkg.sv ud_flop_ram.sv ud_wb_master.sv ud_cmd.sv fv_ud_cmd.sv
one_w2: read_slang -DSYNTHESIS -G WR_WORDS=2 -G WB_TIMEOUT=3 -G CHECK=3 -G READY=0 --top fv_ud_cmd ud_pkg.sv ud_flop_ram.sv ud_wb_master.sv ud_cmd.sv fv_ud_cmd.sv
one_w32: read_slang -DSYNTHESIS -G WR_WORDS=32 -G WB_TIMEOUT=3 -G CHECK=3 -G READY=0 --top fv_ud_cmd ud_pkg.sv ud_flop_ram.sv ud_wb_master.sv ud_cmd.sv fv_ud_cmd.sv
bound_w2: read_slang -DSYNTHESIS -G WR_WORDS=2 -G WB_TIMEOUT=3 -G CHECK=4 -G READY=0 --top fv_ud_cmd ud_pkg.sv ud_flop_ram.sv ud_wb_master.sv ud_cmd.sv fv_ud_cmd.sv
bound_ready_w2: read_slang -DSYNTHESIS -G WR_WORDS=2 -G WB_TIMEOUT=3 -G CHECK=4 -G READY=1 --top fv_ud_cmd ud_pkg.sv ud_flop_ram.sv ud_wb_master.sv ud_cmd.sv fv_ud_cmd.sv
cover_w2: read_slang -DSYNTHESIS -G WR_WORDS=2 -G WB_TIMEOUT=3 -G CHECK=2 -G READY=0 --top fv_ud_cmd ud_pkg.sv ud_flop_ram.sv ud_wb_master.sv ud_cmd.sv fv_ud_cmd.sv
prep -top fv_ud_cmd
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/ud_pkg.sv
../../rtl/ud_flop_ram.sv
../../rtl/ud_wb_master.sv
../../rtl/ud_cmd.sv
../../formal/fv_ud_cmd.sv
