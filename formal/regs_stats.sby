# rt_regs statistics: STAT_CYCLES and STAT_VIOL_CYCLES count by one per
# counted record, saturate at 2^32 - 1 and never wrap, STAT_VIOL_CYCLES never
# exceeds STAT_CYCLES, and ARM clears them (ribbon-trace specification,
# Registers), at the default and the widest parameter sets. Run from
# build/formal (formal/formal.mk).
[tasks]
prove_default prove defaults
prove_max prove widest
cover_default cover defaults

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
defaults: read_slang -DSYNTHESIS --top fv_regs_stats rt_pkg.sv rt_regs.sv fv_regs_stats.sv
widest: read_slang -DSYNTHESIS -G DATA_W=32 -G ADDR_W=16 -G DEPTH=128 -G TS_W=24 -G TCNT_W=12 --top fv_regs_stats rt_pkg.sv rt_regs.sv fv_regs_stats.sv
prep -top fv_regs_stats

[files]
../../rtl/rt_pkg.sv
../../rtl/rt_regs.sv
../../formal/fv_regs_stats.sv
