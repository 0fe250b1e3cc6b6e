rtl/cm_sync_2ff.sv
rtl/cm_wb_regif.sv
rtl/ot_pkg.sv
rtl/ot_channel.sv
rtl/ot_blank.sv
rtl/ot_latch.sv
rtl/ot_regs.sv
rtl/ot_trip.sv
