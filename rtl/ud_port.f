rtl/cm_sync_2ff.sv
rtl/ud_pkg.sv
rtl/ud_flop_ram.sv
rtl/ud_fifo.sv
rtl/ud_rx.sv
rtl/ud_tx.sv
rtl/ud_wb_master.sv
rtl/ud_cmd.sv
rtl/ud_port.sv
