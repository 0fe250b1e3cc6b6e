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

  // Only the low ADDR_W / DATA_W bits of the bus take part in a compare; the
  // struct fields above them are zero by convention and are masked off so a
  // stray upper bit can never break a match.
  localparam logic [ADDR_W_MAX-1:0] ADDR_BITS = ADDR_W_MAX'((1 << ADDR_W) - 1);
  localparam logic [DATA_W_MAX-1:0] DATA_BITS = DATA_W_MAX'((64'd1 << DATA_W) - 64'd1);

  logic addr_hit;
  logic data_hit;
  logic kind_hit;

  always_comb begin
    addr_hit = ((i_rec.addr ^ i_cfg.aval) & i_cfg.amask & ADDR_BITS) == '0;
    data_hit = ((i_rec.data ^ i_cfg.dval) & i_cfg.dmask & DATA_BITS) == '0;
    kind_hit = ((i_rec.kind == KIND_READ) && i_cfg.kind_rd) ||
               ((i_rec.kind == KIND_WRITE) && i_cfg.kind_wr);
  end

  assign o_cycle_hit = addr_hit && data_hit && kind_hit;
  assign o_viol_hit  = |(i_rec.viol & i_cfg.vmask);

  // Record fields the comparators do not look at.
  logic unused_rec_fields;
  assign unused_rec_fields = ^{i_rec.mark, i_rec.be, i_rec.delta};

endmodule
