// One trigger comparator set: address and data value/mask, cycle kind and
// violation mask, on a checked cycle record. Combinational. The data compare
// works by byte lane: a masked lane the cycle did not carry never matches.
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

  localparam int unsigned BYTE_W = 8;

  // Only the low ADDR_W / DATA_W bits of the bus take part in a compare; the
  // struct fields above them are zero by convention and are masked off so a
  // stray upper bit can never break a match. Lanes above DATA_W / 8 therefore
  // have an empty mask and always pass.
  localparam logic [ADDR_W_MAX-1:0] ADDR_BITS = ADDR_W_MAX'((1 << ADDR_W) - 1);
  localparam logic [DATA_W_MAX-1:0] DATA_BITS = DATA_W_MAX'((64'd1 << DATA_W) - 64'd1);

  logic [DATA_W_MAX-1:0] data_mask;
  logic [DATA_W_MAX-1:0] data_diff;
  logic [ LANES_MAX-1:0] lane_pass;
  logic                  addr_hit;
  logic                  data_hit;
  logic                  kind_hit;

  always_comb begin
    addr_hit  = ((i_rec.addr ^ i_cfg.aval) & i_cfg.amask & ADDR_BITS) == '0;
    data_mask = i_cfg.dmask & DATA_BITS;
    data_diff = (i_rec.data ^ i_cfg.dval) & data_mask;
    // A lane with mask bits compares only if the cycle carried it: on a lane
    // whose write strobe stayed inactive the pins never held written data.
    for (int lane = 0; lane < LANES_MAX; lane++) begin
      lane_pass[lane] = (data_mask[lane*BYTE_W+:BYTE_W] == '0) ||
                        (i_rec.be[lane] && (data_diff[lane*BYTE_W+:BYTE_W] == '0));
    end
    data_hit = &lane_pass;
    kind_hit = ((i_rec.kind == KIND_READ) && i_cfg.kind_rd) ||
               ((i_rec.kind == KIND_WRITE) && i_cfg.kind_wr);
  end

  assign o_cycle_hit = addr_hit && data_hit && kind_hit;
  assign o_viol_hit  = |(i_rec.viol & i_cfg.vmask);

  // Record fields the comparators do not look at.
  logic unused_rec_fields;
  assign unused_rec_fields = ^{i_rec.mark, i_rec.delta};

`ifndef SYNTHESIS
  // The unit has no clock, so its checks are deferred immediate assertions,
  // evaluated once the inputs have settled.
  always_comb begin
    for (int lane = 0; lane < LANES_MAX; lane++) begin
      // A masked lane the cycle did not carry never matches, whatever the
      // pins showed on it.
      a_uncarried_lane :
      assert final (!((i_cfg.dmask[lane*BYTE_W+:BYTE_W] & DATA_BITS[lane*BYTE_W+:BYTE_W]) != '0 &&
                      !i_rec.be[lane] && o_cycle_hit));
    end
    // Only a read or a write is a cycle hit.
    a_hit_kind : assert final (!o_cycle_hit || i_rec.kind inside {KIND_READ, KIND_WRITE});
  end
`endif

endmodule
