rtl/rt_pkg.sv
rtl/rt_sync_2ff.sv
rtl/rt_pin_frontend.sv
rtl/rt_cycle_decoder.sv
rtl/rt_timing_checker.sv
rtl/rt_trig_match.sv
rtl/rt_trig_seq.sv
rtl/rt_trigger.sv
rtl/rt_stamper.sv
rtl/rt_rec_fifo.sv
rtl/rt_capture_ctrl.sv
rtl/rt_flop_ram.sv
rtl/rt_wb_slave.sv
rtl/rt_regs.sv
rtl/ribbon_trace.sv
