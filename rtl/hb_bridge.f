rtl/hb_pkg.sv
rtl/hb_host.sv
rtl/hb_wbuf.sv
rtl/hb_wb_master.sv
rtl/hb_err.sv
rtl/hb_bridge.sv
