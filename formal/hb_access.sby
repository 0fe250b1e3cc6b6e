# hb_bridge property 1 (hb_bridge specification, Verification), at the ports: one
# Wishbone access per good host cycle the bridge takes and none without one; a released
# read or non-posted write, and an abandoned cycle's request, has had its access once.
# prove_* tasks: a host holding each strobe until ready; any_*: any host. i_wb_timeout
# free. smtbmc k-induction (depth 4) with the wrapper's invariants. Run from build/formal.
[tasks]
# Sets (DATA_W, ADDR_W, WBUF_DEPTH; WB_BASE 0x100): default (16, 4, 2), widest
# (32, 16, 8), DATA_W 8 posted (8, 2, 2), narrowest with writes not posted (8, 1, 0).
prove_b2_w16 b2_w16
prove_b8_w32 b8_w32
prove_b2 b2
prove_b0 b0
# The same sets with any host (HOLD 0): no strobe-holding assumption.
any_b2_w16 b2_w16_any
any_b8_w32 b8_w32_any
any_b2 b2_any
any_b0 b0_any

[options]
mode prove
depth 4

[engines]
# The invariants make every property inductive within 4 clocks, however long the
# accesses; a search for an invariant (abc pdr) had not closed with the timeout free.
smtbmc yices

[script]
b2_w16: read_slang -DSYNTHESIS -G CHECK=1 -G DATA_W=16 -G ADDR_W=4 -G WBUF_DEPTH=2 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b8_w32: read_slang -DSYNTHESIS -G CHECK=1 -G DATA_W=32 -G ADDR_W=16 -G WBUF_DEPTH=8 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b2: read_slang -DSYNTHESIS -G CHECK=1 -G DATA_W=8 -G ADDR_W=2 -G WBUF_DEPTH=2 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b0: read_slang -DSYNTHESIS -G CHECK=1 -G DATA_W=8 -G ADDR_W=1 -G WBUF_DEPTH=0 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b2_w16_any: read_slang -DSYNTHESIS -G CHECK=1 -G HOLD=0 -G DATA_W=16 -G ADDR_W=4 -G WBUF_DEPTH=2 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b8_w32_any: read_slang -DSYNTHESIS -G CHECK=1 -G HOLD=0 -G DATA_W=32 -G ADDR_W=16 -G WBUF_DEPTH=8 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b2_any: read_slang -DSYNTHESIS -G CHECK=1 -G HOLD=0 -G DATA_W=8 -G ADDR_W=2 -G WBUF_DEPTH=2 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b0_any: read_slang -DSYNTHESIS -G CHECK=1 -G HOLD=0 -G DATA_W=8 -G ADDR_W=1 -G WBUF_DEPTH=0 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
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
