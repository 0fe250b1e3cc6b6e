# as_adc_seq proofs' environment reachable (as_adc_seq specification, Verification):
# a read answered, an ERR, a trigger accepted, a frame started and a chip select low,
# a sequence end with the visible set changing, a trigger while busy. smtbmc BMC to
# 40 clocks. Run from build/formal.
[tasks]
# Sets (SEQ_N, CS_N): default d (8, 4), narrowest n (1, 1).
cover_d d
cover_n n

[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
d: read_slang -DSYNTHESIS -G CHECK=0 -G SEQ_N=8 -G CS_N=4 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
n: read_slang -DSYNTHESIS -G CHECK=0 -G SEQ_N=1 -G CS_N=1 --top fv_as_top cm_sync_2ff.sv cm_wb_regif.sv as_pkg.sv as_spi_master.sv as_seq.sv as_result.sv as_regs.sv as_adc_seq.sv fv_as_top.sv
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
