# ot_trip properties 1 to 5 (ot_trip specification, Verification) at the ports
# and the block's status: latency (a cause to o_trip in the next clock, and
# from the pins within 2 + F + 1 clocks), no rise without a cause, no fall
# while a cause holds, a refused clear changes nothing, one ACK or ERR per
# strobe. Pins, windows, i_cycle, i_ext and the bus free, so every
# configuration is reachable through the bus. smtbmc k-induction (depth 3)
# with invariants that tie the wrapper's model to the design's state. Run
# from build/formal.
[tasks]
# Sets (N_CH, BLANK_N): default (4, 3), widest (8, 8), narrowest (1, 1).
latency_def
latency_max
latency_min
rise_def
rise_max
fall_def
fall_max
refused_def
refused_max
wb_def
wb_max

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
latency_def: read_slang -DSYNTHESIS -G N_CH=4 -G BLANK_N=3 -G CHECK=1 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
latency_max: read_slang -DSYNTHESIS -G N_CH=8 -G BLANK_N=8 -G CHECK=1 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
latency_min: read_slang -DSYNTHESIS -G N_CH=1 -G BLANK_N=1 -G CHECK=1 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
rise_def: read_slang -DSYNTHESIS -G N_CH=4 -G BLANK_N=3 -G CHECK=2 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
rise_max: read_slang -DSYNTHESIS -G N_CH=8 -G BLANK_N=8 -G CHECK=2 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
fall_def: read_slang -DSYNTHESIS -G N_CH=4 -G BLANK_N=3 -G CHECK=3 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
fall_max: read_slang -DSYNTHESIS -G N_CH=8 -G BLANK_N=8 -G CHECK=3 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
refused_def: read_slang -DSYNTHESIS -G N_CH=4 -G BLANK_N=3 -G CHECK=4 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
refused_max: read_slang -DSYNTHESIS -G N_CH=8 -G BLANK_N=8 -G CHECK=4 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
wb_def: read_slang -DSYNTHESIS -G N_CH=4 -G BLANK_N=3 -G CHECK=5 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
wb_max: read_slang -DSYNTHESIS -G N_CH=8 -G BLANK_N=8 -G CHECK=5 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
prep -top fv_ot_trip

[files]
../../rtl/ot_pkg.sv
../../rtl/cm_sync_2ff.sv
../../rtl/cm_wb_regif.sv
../../rtl/ot_channel.sv
../../rtl/ot_blank.sv
../../rtl/ot_latch.sv
../../rtl/ot_regs.sv
../../rtl/ot_trip.sv
../../formal/fv_ot_trip.sv
