// ud_port top level: a UART debug port that masters Wishbone B4 classic.
// Parameter checks, the flow relations and the wiring of the units;
// doc/ud_port.rst describes every unit.
module ud_port
  import ud_pkg::*;
#(
    parameter int unsigned CLK_DIV    = 139,
    parameter int unsigned WR_WORDS   = 16,
    parameter int unsigned RX_DEPTH   = 80,
    parameter int unsigned TX_DEPTH   = 32,
    parameter int unsigned WB_TIMEOUT = 256,
    parameter int unsigned GAP_BITS   = 100
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    // UART
    input  logic        i_rx,
    output logic        o_tx,
    // Wishbone B4 classic master
    output logic        o_wb_cyc,
    output logic        o_wb_stb,
    output logic        o_wb_we,
    output logic [29:0] o_wb_adr,
    output logic [ 3:0] o_wb_sel,
    output logic [31:0] o_wb_dat,
    input  logic [31:0] i_wb_dat,
    input  logic        i_wb_ack,
    input  logic        i_wb_err
);

  // Parameter ranges (doc/ud_port.rst, Parameters).
  if (CLK_DIV < UD_CLK_DIV_MIN || CLK_DIV > UD_CLK_DIV_MAX) begin : g_bad_clk_div
    $fatal(1, "ud_port: CLK_DIV must be 16 to 65535, not %0d", CLK_DIV);
  end
  if (WR_WORDS < 1 || WR_WORDS > UD_WR_WORDS_MAX) begin : g_bad_wr_words
    $fatal(1, "ud_port: WR_WORDS must be 1 to 32, not %0d", WR_WORDS);
  end
  if (RX_DEPTH < 4 * WR_WORDS + 10 || RX_DEPTH > UD_RX_DEPTH_MAX) begin : g_bad_rx_depth
    // R1: one whole command of the largest size and two gap entries.
    $fatal(
        1,
        "ud_port: RX_DEPTH must be 4 x WR_WORDS + 10 (%0d) to 256, not %0d",
        4 * WR_WORDS + 10,
        RX_DEPTH
    );
  end
  if (TX_DEPTH < UD_TX_DEPTH_MIN || TX_DEPTH > UD_TX_DEPTH_MAX) begin : g_bad_tx_depth
    $fatal(1, "ud_port: TX_DEPTH must be 2 to 64, not %0d", TX_DEPTH);
  end
  if (WB_TIMEOUT < 1 || WB_TIMEOUT > UD_WB_TIMEOUT_MAX) begin : g_bad_wb_timeout
    $fatal(1, "ud_port: WB_TIMEOUT must be 1 to 65535, not %0d", WB_TIMEOUT);
  end
  if (GAP_BITS < UD_GAP_BITS_MIN || GAP_BITS > UD_GAP_BITS_MAX) begin : g_bad_gap_bits
    $fatal(1, "ud_port: GAP_BITS must be 2 to 65535, not %0d", GAP_BITS);
  end
  // R2: a word's access at the full timeout, with the engine's clocks around
  // it, within the line time of its four bytes from a sender 3 % fast.
  if (10 * (longint'(WB_TIMEOUT) + 8) > 388 * longint'(CLK_DIV)) begin : g_bad_timeout_rate
    $fatal(
        1,
        "ud_port: WB_TIMEOUT %0d too long for CLK_DIV %0d: need 10 (T + 8) <= 388 D",
        WB_TIMEOUT,
        CLK_DIV
    );
  end
  // R3: the next command parsed and run while a full TX FIFO drains.
  if (4 * longint'(WR_WORDS) + 16 + longint'(WR_WORDS) * (longint'(WB_TIMEOUT) + 1) >
      10 * longint'(CLK_DIV) * longint'(TX_DEPTH)) begin : g_bad_tx_drain
    $fatal(
        1, "ud_port: TX_DEPTH %0d too small: need 4 W + 16 + W (T + 1) <= 10 D TX_DEPTH", TX_DEPTH
    );
  end

  localparam int unsigned RX_COUNT_W = $clog2(RX_DEPTH + 1);
  localparam int unsigned TX_COUNT_W = $clog2(TX_DEPTH + 1);

  logic                       rx_valid;
  ud_entry_t                  rx_entry;
  logic                       rx_ready;
  logic                       rxf_valid;
  logic      [UD_ENTRY_W-1:0] rxf_data;
  ud_entry_t                  rxf_entry;
  logic                       rxf_pop;
  logic      [RX_COUNT_W-1:0] rxf_count;
  logic                       txf_push;
  logic      [           7:0] txf_data;
  logic                       txf_ready;
  logic                       txf_valid;
  logic      [           7:0] txf_head;
  logic                       txf_pop;
  logic      [TX_COUNT_W-1:0] txf_count;
  logic                       req;
  logic                       req_we;
  logic      [  WB_ADR_W-1:0] req_adr;
  logic      [  WB_SEL_W-1:0] req_sel;
  logic      [  WB_DAT_W-1:0] req_dat;
  logic                       acc_end;
  logic                       acc_end_err;
  logic                       acc_end_tmo;

  ud_rx #(
      .CLK_DIV (CLK_DIV),
      .GAP_BITS(GAP_BITS)
  ) u_rx (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rx   (i_rx),
      .o_valid(rx_valid),
      .o_entry(rx_entry),
      .i_ready(rx_ready)
  );

  ud_fifo #(
      .WIDTH(UD_ENTRY_W),
      .DEPTH(RX_DEPTH)
  ) u_rx_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rx_valid),
      .i_data (rx_entry),
      .o_ready(rx_ready),
      .o_valid(rxf_valid),
      .o_data (rxf_data),
      .i_pop  (rxf_pop),
      .o_count(rxf_count)
  );

  assign rxf_entry = ud_entry_t'(rxf_data);

  ud_cmd #(
      .WR_WORDS(WR_WORDS)
  ) u_cmd (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rx_valid(rxf_valid),
      .i_rx_entry(rxf_entry),
      .o_rx_pop  (rxf_pop),
      .o_tx_push (txf_push),
      .o_tx_data (txf_data),
      .i_tx_ready(txf_ready),
      .o_req     (req),
      .o_req_we  (req_we),
      .o_req_adr (req_adr),
      .o_req_sel (req_sel),
      .o_req_dat (req_dat),
      .i_end     (acc_end),
      .i_end_err (acc_end_err),
      .i_end_tmo (acc_end_tmo),
      .i_end_dat (i_wb_dat)
  );

  ud_wb_master #(
      .WB_TIMEOUT(WB_TIMEOUT)
  ) u_master (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (req),
      .i_req_we (req_we),
      .i_req_adr(req_adr),
      .i_req_sel(req_sel),
      .i_req_dat(req_dat),
      .o_wb_cyc (o_wb_cyc),
      .o_wb_stb (o_wb_stb),
      .o_wb_we  (o_wb_we),
      .o_wb_adr (o_wb_adr),
      .o_wb_sel (o_wb_sel),
      .o_wb_dat (o_wb_dat),
      .i_wb_ack (i_wb_ack),
      .i_wb_err (i_wb_err),
      .o_end    (acc_end),
      .o_end_err(acc_end_err),
      .o_end_tmo(acc_end_tmo)
  );

  ud_fifo #(
      .WIDTH(8),
      .DEPTH(TX_DEPTH)
  ) u_tx_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (txf_push),
      .i_data (txf_data),
      .o_ready(txf_ready),
      .o_valid(txf_valid),
      .o_data (txf_head),
      .i_pop  (txf_pop),
      .o_count(txf_count)
  );

  ud_tx #(
      .CLK_DIV(CLK_DIV)
  ) u_tx (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(txf_valid),
      .i_data (txf_head),
      .o_pop  (txf_pop),
      .o_tx   (o_tx)
  );

`ifndef SYNTHESIS
  // The engine never pushes into a full TX FIFO, never pops an empty RX FIFO.
  a_tx_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) txf_push |-> txf_ready);
  a_rx_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rxf_pop |-> rxf_valid);
  // The FIFO counts stay in range.
  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(rxf_count) <= RX_DEPTH) && (32'(txf_count) <= TX_DEPTH));
  // A Wishbone write happens only for a frame whose CRC checked.
  a_write_licensed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_wb_cyc
  ) && o_wb_we |-> $past(
      u_cmd.crc_ok_r
  ));
`endif

endmodule
