// SPI timing monitor for the as_adc_seq benches: measures every frame on the
// pins in clocks (CS setup to the first SCLK edge, SCLK half periods, hold
// after the last edge, quiet time to the next CS fall, MOSI setup and hold
// around every sampling edge of the slave) and flags two chip selects low.
module as_spi_mon
  import as_top_pkg::*;
#(
    parameter int unsigned CS_N = 4
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input longint unsigned            i_now,
    input logic            [CS_N-1:0] i_cs_n,
    input logic                       i_sclk,
    input logic                       i_mosi
);
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;


  // The mode the bench has programmed.
  bit                         cpol;
  bit                         cpha;

  spi_frame_t                 cur;
  spi_frame_t                 frame_q          [$];
  longint unsigned            multi_cs_clocks;
  // SCLK edges while no chip select is low (a mode change may make one).
  longint unsigned            idle_edges;
  longint unsigned            frames_total;
  logic            [CS_N-1:0] cs_prev;
  logic                       sclk_prev;
  logic                       mosi_prev;
  longint unsigned            last_rise;
  longint unsigned            last_edge;
  longint unsigned            last_mosi_change;
  longint unsigned            pending_sample;
  bit                         in_frame;
  bit                         hold_pending;

  initial begin
    cpol = 1'b0;
    cpha = 1'b0;
    multi_cs_clocks = 0;
    idle_edges = 0;
    frames_total = 0;
    cs_prev = '1;
    sclk_prev = 1'b0;
    mosi_prev = 1'b0;
    last_rise = NEVER;
    last_edge = 0;
    last_mosi_change = 0;
    pending_sample = 0;
    in_frame = 1'b0;
    hold_pending = 1'b0;
  end

  function automatic int unsigned low_count(input logic [CS_N-1:0] cs_n);
    int unsigned n = 0;
    for (int i = 0; i < int'(CS_N); i++) if (cs_n[i] === 1'b0) n++;
    return n;
  endfunction

  function automatic int unsigned low_index(input logic [CS_N-1:0] cs_n);
    for (int i = 0; i < int'(CS_N); i++) if (cs_n[i] === 1'b0) return i;
    return 0;
  endfunction

  function automatic longint unsigned lmin(input longint unsigned a, input longint unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint unsigned lmax(input longint unsigned a, input longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Forget the frame in progress and the quiet-time reference (reset).
  function automatic void restart();
    in_frame = 1'b0;
    hold_pending = 1'b0;
    last_rise = NEVER;
  endfunction

  // In the middle of every clock, on that clock's levels.
  always @(negedge i_clk) begin
    logic        [CS_N-1:0] cs_now;
    logic                   sclk_now;
    logic                   mosi_now;
    bit                     sclk_edge;
    bit                     mosi_edge;
    bit                     leading;
    int unsigned            lows;
    // Block variables of an always are static: assigned, not initialized.
    cs_now    = i_cs_n;
    sclk_now  = i_sclk;
    mosi_now  = i_mosi;
    sclk_edge = (sclk_now !== sclk_prev);
    mosi_edge = (mosi_now !== mosi_prev);
    lows      = low_count(cs_now);
    if (lows > 1) multi_cs_clocks++;
    if (mosi_edge) begin
      last_mosi_change = i_now;
      // The first MOSI change after a sampling edge ends its hold time.
      if (in_frame && hold_pending) begin
        cur.mosi_hold_min = lmin(cur.mosi_hold_min, i_now - pending_sample);
        hold_pending = 1'b0;
      end
    end
    // A CS rise ends the frame; a fall in the same clock starts the next.
    if (in_frame && cs_now[cur.cs] !== 1'b0) begin
      in_frame = 1'b0;
      cur.rise_clk = i_now;
      cur.hold = (cur.edges == 0) ? NEVER : i_now - last_edge;
      cur.idle_at_rise = (sclk_now === cpol) && !sclk_edge;
      // MOSI held to the CS rise counts as held.
      if (hold_pending) cur.mosi_hold_min = lmin(cur.mosi_hold_min, i_now - pending_sample);
      hold_pending = 1'b0;
      frame_q.push_back(cur);
      frames_total++;
      last_rise = i_now;
    end else if (in_frame && sclk_edge) begin
      leading = (sclk_now !== cpol);
      if (cur.edges == 0) cur.setup = i_now - cur.fall_clk;
      else begin
        cur.half_min = lmin(cur.half_min, i_now - last_edge);
        cur.half_max = lmax(cur.half_max, i_now - last_edge);
      end
      cur.edges++;
      last_edge = i_now;
      // The slave samples on the leading edge in CPHA 0, the trailing in 1.
      if (leading != cpha) begin
        // A MOSI change in the edge clock itself is a setup of zero.
        cur.mosi_setup_min = lmin(cur.mosi_setup_min, mosi_edge ? 0 : i_now - last_mosi_change);
        if (mosi_edge) cur.mosi_hold_min = 0;
        cur.mosi_word = {cur.mosi_word[30:0], mosi_prev};
        cur.bits++;
        pending_sample = i_now;
        hold_pending   = !mosi_edge;
      end
    end else if (!in_frame && lows == 0 && sclk_edge) begin
      idle_edges++;
    end
    if (!in_frame && lows >= 1 && (cs_prev & ~cs_now) != '0) begin
      in_frame = 1'b1;
      cur = '{default: 0};
      cur.cs = low_index(cs_now);
      cur.fall_clk = i_now;
      cur.quiet = (last_rise == NEVER) ? NEVER : i_now - last_rise;
      cur.setup = NEVER;
      cur.half_min = NEVER;
      cur.half_max = 0;
      cur.mosi_setup_min = NEVER;
      cur.mosi_hold_min = NEVER;
      cur.idle_at_fall = (sclk_now === cpol) && !sclk_edge;
      hold_pending = 1'b0;
    end
    if (!i_rst_n) restart();
    cs_prev   = cs_now;
    sclk_prev = sclk_now;
    mosi_prev = mosi_now;
  end

endmodule
