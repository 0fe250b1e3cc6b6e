# ot_trip proofs' environment reachable (ot_trip specification, Verification):
# a trip from the pins at F = 0 and F = 2, a blanked sample, refused clears
# (one while i_cycle ends the cycle-by-cycle flag), a cycle-by-cycle end, an
# accepted clear, ACK and ERR. smtbmc BMC to 30 clocks. Run from build/formal.
[tasks]
# Sets (N_CH, BLANK_N): default (4, 3), widest (8, 8).
cover_def def
cover_max max

[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
def: read_slang -DSYNTHESIS -G N_CH=4 -G BLANK_N=3 -G CHECK=0 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
max: read_slang -DSYNTHESIS -G N_CH=8 -G BLANK_N=8 -G CHECK=0 --top fv_ot_trip ot_pkg.sv cm_sync_2ff.sv cm_wb_regif.sv ot_channel.sv ot_blank.sv ot_latch.sv ot_regs.sv ot_trip.sv fv_ot_trip.sv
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
