# hb_bridge proofs' environment reachable (hb_bridge specification, Verification): a
# read released, a timeout, a full queue, the timeout input changing during an access,
# a host cycle of exactly the bound; cover_any_* also abandoned cycles and late takes.
# cover_* tasks: a host holding each strobe until ready; cover_any_*: any host.
# i_wb_timeout free. smtbmc BMC to 40 clocks. Run from build/formal.
[tasks]
# Sets (DATA_W, ADDR_W, WBUF_DEPTH; WB_BASE 0x100): default (16, 4, 2), widest
# (32, 16, 8), DATA_W 8 posted (8, 2, 2), narrowest with writes not posted (8, 1, 0).
cover_b2_w16 b2_w16
cover_b8_w32 b8_w32
cover_b2 b2
cover_b0 b0
# The same sets with any host (HOLD 0): no strobe-holding assumption.
cover_any_b2_w16 b2_w16_any
cover_any_b8_w32 b8_w32_any
cover_any_b2 b2_any
cover_any_b0 b0_any

[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
b2_w16: read_slang -DSYNTHESIS -G CHECK=0 -G DATA_W=16 -G ADDR_W=4 -G WBUF_DEPTH=2 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b8_w32: read_slang -DSYNTHESIS -G CHECK=0 -G DATA_W=32 -G ADDR_W=16 -G WBUF_DEPTH=8 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b2: read_slang -DSYNTHESIS -G CHECK=0 -G DATA_W=8 -G ADDR_W=2 -G WBUF_DEPTH=2 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b0: read_slang -DSYNTHESIS -G CHECK=0 -G DATA_W=8 -G ADDR_W=1 -G WBUF_DEPTH=0 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b2_w16_any: read_slang -DSYNTHESIS -G CHECK=0 -G HOLD=0 -G DATA_W=16 -G ADDR_W=4 -G WBUF_DEPTH=2 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b8_w32_any: read_slang -DSYNTHESIS -G CHECK=0 -G HOLD=0 -G DATA_W=32 -G ADDR_W=16 -G WBUF_DEPTH=8 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b2_any: read_slang -DSYNTHESIS -G CHECK=0 -G HOLD=0 -G DATA_W=8 -G ADDR_W=2 -G WBUF_DEPTH=2 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b0_any: read_slang -DSYNTHESIS -G CHECK=0 -G HOLD=0 -G DATA_W=8 -G ADDR_W=1 -G WBUF_DEPTH=0 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
prep -top fv_hb_bridge
# Out-of-range part selects ($shiftx) and don't-care constants of the design
# become free values.
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/hb_pkg.sv
../../rtl/hb_host.sv
../../rtl/hb_wbuf.sv
../../rtl/hb_wb_master.sv
../../rtl/hb_err.sv
../../rtl/hb_bridge.sv
../../formal/fv_hb_bridge.sv
