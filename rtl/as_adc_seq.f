rtl/cm_sync_2ff.sv
rtl/cm_wb_regif.sv
rtl/as_pkg.sv
rtl/as_spi_master.sv
rtl/as_seq.sv
rtl/as_result.sv
rtl/as_regs.sv
rtl/as_adc_seq.sv
