// Formal wrapper for mutant u05 of the ud_port mutant table (ud_cmd: the
// header index hdr_idx_r reset to '1 instead of '0). The unmutated ud_cmd,
// on any RX entry stream, any TX room and any access end, reset at any
// clock (the first clock is a reset). Shadow state: hdr_written_r, set when
// the engine takes a good byte in IDLE (the only assignment of hdr_idx_r
// that does not read it: hdr_idx_nxt = UD_HDR_FLAGS, ud_cmd IDLE) and
// cleared by reset; hdr_n_r, the header bytes taken since that opcode.
// Asserted: in CMD_HDR, the only state whose logic reads hdr_idx_r, the
// index has been written since the last reset and equals hdr_n_r, a value
// that does not depend on the register's reset value.
// Run (from the repository root): bash formal/equiv/equiv.sh tests/cases/ud_mutants.tsv u05
module ud_u05_fv
  import ud_pkg::*;
#(
    parameter int unsigned WR_WORDS = 16
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_rx_valid,
    input logic [        10:0] i_rx_entry,
    input logic                i_tx_ready,
    input logic                i_end,
    input logic                i_end_err,
    input logic                i_end_tmo,
    input logic [WB_DAT_W-1:0] i_end_dat
);
  logic                rx_pop;
  logic                tx_push;
  logic [         7:0] tx_data;
  logic                req;
  logic                req_we;
  logic [WB_ADR_W-1:0] req_adr;
  logic [WB_SEL_W-1:0] req_sel;
  logic [WB_DAT_W-1:0] req_dat;

  ud_cmd #(
      .WR_WORDS(WR_WORDS)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rx_valid(i_rx_valid),
      .i_rx_entry(i_rx_entry),
      .o_rx_pop  (rx_pop),
      .o_tx_push (tx_push),
      .o_tx_data (tx_data),
      .i_tx_ready(i_tx_ready),
      .o_req     (req),
      .o_req_we  (req_we),
      .o_req_adr (req_adr),
      .o_req_sel (req_sel),
      .o_req_dat (req_dat),
      .i_end     (i_end),
      .i_end_err (i_end_err),
      .i_end_tmo (i_end_tmo),
      .i_end_dat (i_end_dat)
  );

  // Entry fields {ovr, kind[1:0], data[7:0]}; a good byte is kind BYTE, ovr 0.
  logic good;
  assign good = (i_rx_entry[9:8] == 2'b00) && !i_rx_entry[10];

  logic       hdr_written_r;
  logic [2:0] hdr_n_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_written_r <= 1'b0;
    end else if (u_dut.state_r == CMD_IDLE && i_rx_valid && good) begin
      hdr_written_r <= 1'b1;
      hdr_n_r       <= '0;
    end else if (u_dut.state_r == CMD_HDR && i_rx_valid && good) begin
      hdr_n_r <= hdr_n_r + 1'b1;
    end
  end

  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!init_r && u_dut.state_r == CMD_HDR) begin
      a_written : assert (hdr_written_r);
      a_value : assert (u_dut.hdr_idx_r == hdr_n_r && hdr_n_r <= UD_HDR_LAST);
    end
  end

  // Not vacuous: the header is parsed to its last byte.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      c_hdr_last : cover (u_dut.state_r == CMD_HDR && u_dut.hdr_idx_r == UD_HDR_LAST && i_rx_valid);
    end
  end

endmodule
