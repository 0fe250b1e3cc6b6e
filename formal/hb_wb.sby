# hb_bridge, property 4 of doc/hb_bridge.rst (Verification), at the ports:
# o_wb_stb equals o_wb_cyc; CYC held with stable WE, address, SEL
# and data until ACK, ERR or the timeout (T_eff wait clocks, the value of the
# clock before CYC rises), dropped in the next clock.
# Posted (WBUF_DEPTH 2) and not posted (0), DATA_W 8 and 16; the environment
# keeps i_wb_timeout at 1 to 3 (TMO_MAX), so an access lasts at most 4 clocks.
# Run from build/formal (formal/formal.mk).
[tasks]
prove_b2 prove b2
prove_b0 prove b0
prove_b2_w16 prove b2_w16

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
b2: read_slang -DSYNTHESIS -G CHECK=4 -G TMO_MAX=3 -G WBUF_DEPTH=2 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b0: read_slang -DSYNTHESIS -G CHECK=4 -G TMO_MAX=3 -G WBUF_DEPTH=0 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
b2_w16: read_slang -DSYNTHESIS -G CHECK=4 -G TMO_MAX=3 -G WBUF_DEPTH=2 -G DATA_W=16 --top fv_hb_bridge hb_pkg.sv hb_host.sv hb_wbuf.sv hb_wb_master.sv hb_err.sv hb_bridge.sv fv_hb_bridge.sv
prep -top fv_hb_bridge
# Don't-care constants of the design become free values.
setundef -anyseq

[files]
../../rtl/hb_pkg.sv
../../rtl/hb_host.sv
../../rtl/hb_wbuf.sv
../../rtl/hb_wb_master.sv
../../rtl/hb_err.sv
../../rtl/hb_bridge.sv
../../formal/fv_hb_bridge.sv
