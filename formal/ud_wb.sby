# ud_port property 1 (ud_port specification, Verification) at the Wishbone pins of
# the whole port, any i_rx and any answers: one access at a time, CYC = STB held with
# the request until ACK, ERR or the timeout, dropped in the next clock, at most
# WB_TIMEOUT clocks, started only on a request. Sets: the narrowest (CLK_DIV 16,
# WB_TIMEOUT 1), a small one (WB_TIMEOUT 4), the default, and the widest timeout
# (65535, CLK_DIV 1690 by R2); unit_*: ud_wb_master alone with any request, where the
# cover task reaches an ACK and a timeout. smtbmc k-induction. Run from build/formal.
[tasks]
t1 prove
t4 prove
t256 prove
t65535 prove
unit_t4 prove
unit_t65535 prove
cover_t4 cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
t1: read_slang -DSYNTHESIS -G WB_TIMEOUT=1 --top fv_ud_wb ud_pkg.sv cm_sync_2ff.sv ud_flop_ram.sv ud_fifo.sv ud_rx.sv ud_tx.sv ud_wb_master.sv ud_cmd.sv ud_port.sv fv_ud_wb.sv
t4: read_slang -DSYNTHESIS -G WB_TIMEOUT=4 --top fv_ud_wb ud_pkg.sv cm_sync_2ff.sv ud_flop_ram.sv ud_fifo.sv ud_rx.sv ud_tx.sv ud_wb_master.sv ud_cmd.sv ud_port.sv fv_ud_wb.sv
unit_t4: read_slang -DSYNTHESIS -G TOP=0 -G WB_TIMEOUT=4 --top fv_ud_wb ud_pkg.sv ud_wb_master.sv fv_ud_wb.sv
unit_t65535: read_slang -DSYNTHESIS -G TOP=0 -G WB_TIMEOUT=65535 --top fv_ud_wb ud_pkg.sv ud_wb_master.sv fv_ud_wb.sv
cover_t4: read_slang -DSYNTHESIS -G TOP=0 -G WB_TIMEOUT=4 --top fv_ud_wb ud_pkg.sv cm_sync_2ff.sv ud_flop_ram.sv ud_fifo.sv ud_rx.sv ud_tx.sv ud_wb_master.sv ud_cmd.sv ud_port.sv fv_ud_wb.sv
t256: read_slang -DSYNTHESIS -G CLK_DIV=139 -G WR_WORDS=16 -G RX_DEPTH=80 -G TX_DEPTH=32 -G WB_TIMEOUT=256 -G GAP_BITS=100 --top fv_ud_wb ud_pkg.sv cm_sync_2ff.sv ud_flop_ram.sv ud_fifo.sv ud_rx.sv ud_tx.sv ud_wb_master.sv ud_cmd.sv ud_port.sv fv_ud_wb.sv
t65535: read_slang -DSYNTHESIS -G CLK_DIV=1690 -G WR_WORDS=1 -G RX_DEPTH=14 -G TX_DEPTH=64 -G WB_TIMEOUT=65535 --top fv_ud_wb ud_pkg.sv cm_sync_2ff.sv ud_flop_ram.sv ud_fifo.sv ud_rx.sv ud_tx.sv ud_wb_master.sv ud_cmd.sv ud_port.sv fv_ud_wb.sv
prep -top fv_ud_wb
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/ud_pkg.sv
../../rtl/cm_sync_2ff.sv
../../rtl/ud_flop_ram.sv
../../rtl/ud_fifo.sv
../../rtl/ud_rx.sv
../../rtl/ud_tx.sv
../../rtl/ud_wb_master.sv
../../rtl/ud_cmd.sv
../../rtl/ud_port.sv
../../formal/fv_ud_wb.sv
