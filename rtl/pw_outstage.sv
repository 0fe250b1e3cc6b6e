// pw_pwm output stage: the main output enable with kill and refusal, the
// polarity, the six gate-output flops and the per-phase turn-on pulses.
module pw_outstage
  import pw_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_kill,
    input  logic                 i_en_wr,
    input  logic                 i_en_wdata,
    input  logic                 i_pol_wr,
    input  logic [PW_PHASES-1:0] i_pol_h,
    input  logic [PW_PHASES-1:0] i_pol_l,
    input  logic [PW_PHASES-1:0] i_on_h_nxt,
    input  logic [PW_PHASES-1:0] i_on_l_nxt,
    output logic                 o_en_nxt,
    output logic                 o_moe,
    output logic                 o_refused,
    output logic [PW_PHASES-1:0] o_pol_h,
    output logic [PW_PHASES-1:0] o_pol_l,
    output logic [PW_PHASES-1:0] o_pwm_h,
    output logic [PW_PHASES-1:0] o_pwm_l,
    output logic [PW_PHASES-1:0] o_edge
);

  logic                 moe_r;
  logic                 moe_nxt;
  logic [PW_PHASES-1:0] pol_h_r;
  logic [PW_PHASES-1:0] pol_h_nxt;
  logic [PW_PHASES-1:0] pol_l_r;
  logic [PW_PHASES-1:0] pol_l_nxt;
  // The pins themselves: the gate drivers see these flops and nothing else.
  logic [PW_PHASES-1:0] pwm_h_r;
  logic [PW_PHASES-1:0] pwm_h_nxt;
  logic [PW_PHASES-1:0] pwm_l_r;
  logic [PW_PHASES-1:0] pwm_l_nxt;
  logic [PW_PHASES-1:0] edge_r;
  logic [PW_PHASES-1:0] edge_nxt;

  // Sides conducting now (pins relative to their polarity) and next.
  logic [PW_PHASES-1:0] act_h;
  logic [PW_PHASES-1:0] act_l;
  logic [PW_PHASES-1:0] on_h_gated;
  logic [PW_PHASES-1:0] on_l_gated;

  // A kill wins over any write; a set while killed is refused. The enable
  // has a block of its own: the dead-time generators take it and return the
  // sides, so sharing a block with the pin terms would look like a loop.
  always_comb begin
    o_refused = i_en_wr && i_en_wdata && i_kill;
    if (i_kill) moe_nxt = 1'b0;
    else if (i_en_wr) moe_nxt = i_en_wdata;
    else moe_nxt = moe_r;
  end

  always_comb begin
    pol_h_nxt  = i_pol_wr ? i_pol_h : pol_h_r;
    pol_l_nxt  = i_pol_wr ? i_pol_l : pol_l_r;
    // The enable of the next clock gates the pins directly, so a kill or a
    // cleared enable is inactive at the pins one clock later from any state.
    on_h_gated = i_on_h_nxt & {PW_PHASES{moe_nxt}};
    on_l_gated = i_on_l_nxt & {PW_PHASES{moe_nxt}};
    pwm_h_nxt  = on_h_gated ^ pol_h_nxt;
    pwm_l_nxt  = on_l_gated ^ pol_l_nxt;
    act_h      = pwm_h_r ^ pol_h_r;
    act_l      = pwm_l_r ^ pol_l_r;
    edge_nxt   = (on_h_gated & ~act_h) | (on_l_gated & ~act_l);
  end

  // Reset values: disabled, active-high polarity, so every pin is at its
  // inactive level 0 from the first reset edge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moe_r   <= 1'b0;
      pol_h_r <= '0;
      pol_l_r <= '0;
      pwm_h_r <= '0;
      pwm_l_r <= '0;
      edge_r  <= '0;
    end else begin
      moe_r   <= moe_nxt;
      pol_h_r <= pol_h_nxt;
      pol_l_r <= pol_l_nxt;
      pwm_h_r <= pwm_h_nxt;
      pwm_l_r <= pwm_l_nxt;
      edge_r  <= edge_nxt;
    end
  end

  assign o_en_nxt = moe_nxt;
  assign o_moe    = moe_r;
  assign o_pol_h  = pol_h_r;
  assign o_pol_l  = pol_l_r;
  assign o_pwm_h  = pwm_h_r;
  assign o_pwm_l  = pwm_l_r;
  assign o_edge   = edge_r;

`ifndef SYNTHESIS
  // No overlap at the pins, after polarity.
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (act_h & act_l) == '0);
  // Kill: every output inactive in the next clock, and the enable cleared.
  a_kill_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kill |=> ((act_h == '0) && (act_l == '0) && !moe_r));
  // Disabled outputs are inactive; so they stay off after a kill until the
  // enable is set again.
  a_disabled_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !moe_r |-> ((act_h == '0) && (act_l == '0)));
  // The enable rises only by a set written while i_kill is low.
  a_moe_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !moe_r ##1 moe_r |-> $past(
      i_en_wr && i_en_wdata && !i_kill
  ));
  // A turn-on pulse exactly in the first clock of each turn-on.
  a_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (o_edge == ((act_h & ~$past(
      act_h
  )) | (act_l & ~$past(
      act_l
  )))));
  a_edge_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_edge & ~(act_h | act_l)) == '0);
`endif

endmodule
