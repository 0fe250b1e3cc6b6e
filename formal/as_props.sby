# as_adc_seq properties (as_adc_seq specification, Verification) at the top-level
# ports, every input free: 1 one chip select active at a time, 2 no sequence starts
# while one runs, 3 the CPU-visible result set changes only after a sequence end,
# 4 exactly one ACK or ERR per strobe. smtbmc k-induction. Run from build/formal.
[tasks]
# Sets (SEQ_N, CS_N): default d (8, 4), widest w (16, 4), narrowest n (1, 1).
one_cs_d
one_cs_w
one_cs_n
no_restart_d
no_restart_w
no_restart_n
result_set_d
result_set_w
result_set_n
wb_d
wb_w
wb_n

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
one_cs_d: read_slang -DSYNTHESIS -G CHECK=1 -G SEQ_N=8 -G CS_N=4 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
one_cs_w: read_slang -DSYNTHESIS -G CHECK=1 -G SEQ_N=16 -G CS_N=4 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
one_cs_n: read_slang -DSYNTHESIS -G CHECK=1 -G SEQ_N=1 -G CS_N=1 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
no_restart_d: read_slang -DSYNTHESIS -G CHECK=2 -G SEQ_N=8 -G CS_N=4 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
no_restart_w: read_slang -DSYNTHESIS -G CHECK=2 -G SEQ_N=16 -G CS_N=4 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
no_restart_n: read_slang -DSYNTHESIS -G CHECK=2 -G SEQ_N=1 -G CS_N=1 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
result_set_d: read_slang -DSYNTHESIS -G CHECK=3 -G SEQ_N=8 -G CS_N=4 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
result_set_w: read_slang -DSYNTHESIS -G CHECK=3 -G SEQ_N=16 -G CS_N=4 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
result_set_n: read_slang -DSYNTHESIS -G CHECK=3 -G SEQ_N=1 -G CS_N=1 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
wb_d: read_slang -DSYNTHESIS -G CHECK=4 -G SEQ_N=8 -G CS_N=4 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
wb_w: read_slang -DSYNTHESIS -G CHECK=4 -G SEQ_N=16 -G CS_N=4 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
wb_n: read_slang -DSYNTHESIS -G CHECK=4 -G SEQ_N=1 -G CS_N=1 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
prep -top fv_as_top
# Out-of-range part selects ($shiftx) and don't-care constants of the design
# become free values.
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/cm_sync_2ff.sv
../../rtl/cm_wb_regif.sv
../../rtl/as_pkg.sv
../../rtl/as_spi_master.sv
../../rtl/as_seq.sv
../../rtl/as_result.sv
../../rtl/as_regs.sv
../../rtl/as_adc_seq.sv
../../formal/fv_as_top.sv
