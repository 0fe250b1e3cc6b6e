// One trigger comparator set: address and data value/mask, cycle kind and
// violation mask, on a checked cycle record. Combinational.
module rt_trig_match
  import rt_pkg::*;
#(
    parameter int unsigned DATA_W = 16,
    parameter int unsigned ADDR_W = 4
) (
    input  match_cfg_t i_cfg,
    input  rec_t       i_rec,
    output logic       o_cycle_hit,
    output logic       o_viol_hit
);
  // BODY
endmodule
