// Formal wrappers for mutant u22 of the ud_port mutant table (ud_flop_ram:
// a read address past DEPTH reads ones instead of zero). ud_flop_ram is
// used three times in ud_port: the storage of the RX and TX FIFOs (read at
// the FIFO's read pointer) and the command engine's write buffer (read at
// the word index; its data is o_req_dat, which the Wishbone master loads
// into o_wb_dat when an access starts).
// Run (from the repository root): bash formal/equiv/equiv.sh tests/cases/ud_mutants.tsv u22
//
// ud_u22_fifo_fv: ud_fifo with any push, pop and data, reset at any clock:
// the storage is never read past DEPTH (its read address, the read
// pointer, stays below DEPTH in every clock after the first reset).
module ud_u22_fifo_fv #(
    parameter int unsigned DEPTH = 14
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_push,
    input logic [7:0] i_data,
    input logic       i_pop
);
  logic                       ready;
  logic                       valid;
  logic [                7:0] data;
  logic [$clog2(DEPTH+1)-1:0] count;

  ud_fifo #(
      .WIDTH(8),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .o_ready(ready),
      .o_valid(valid),
      .o_data (data),
      .i_pop  (i_pop),
      .o_count(count)
  );

  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!init_r) begin
      a_rd_in_range : assert (32'(u_dut.u_ram.i_rd_addr) < DEPTH);
      // Helper invariant: the write pointer too.
      a_wr_in_range : assert (32'(u_dut.wr_ptr_r) < DEPTH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) c_last : cover (32'(u_dut.rd_ptr_r) == DEPTH - 1 && i_pop && valid);
  end
endmodule

// ud_u22_cmd_fv: ud_cmd with any RX entry stream, TX room and access end,
// reset at any clock: whenever the engine requests a write access, the
// write buffer is read below WR_WORDS, so the write data o_req_dat never
// comes from an address past DEPTH. (A read request may read the buffer
// there; the master then loads o_wb_dat for a read, where the
// specification does not define it.)
module ud_u22_cmd_fv
  import ud_pkg::*;
#(
    parameter int unsigned WR_WORDS = 1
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

  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;

  logic [3:0] st;
  logic       run;
  assign st  = u_dut.state_r;
  assign run = (st == CMD_WB_REQ) || (st == CMD_WB_WAIT);

  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!init_r) begin
      a_wr_req_in_range : assert (!(req && req_we) || (32'(u_dut.u_wbuf.i_rd_addr) < WR_WORDS));
      // Helper invariants: a write run stays within its checked count,
      // and a write never sends response data.
      if (run && u_dut.op_r == OP_WRITE) begin
        a_run_count : assert (u_dut.word_idx_r <= u_dut.cnt_m1_r && 32'(u_dut.cnt_m1_r) < WR_WORDS);
      end
      if (u_dut.op_r == OP_WRITE && !u_dut.rx_state) a_no_data : assert (!u_dut.rsp_data_r);
      if (st == CMD_RSP_DATA) a_data_op : assert (u_dut.op_r != OP_WRITE && u_dut.rsp_data_r);
      if (run && u_dut.op_r != OP_WRITE) a_read_data : assert (u_dut.rsp_data_r);
      a_op_known : assert (u_dut.op_r inside {OP_READ, OP_WRITE, OP_PING});
      a_state_known : assert (st <= CMD_RSP_CRC);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) c_write : cover (req && req_we && u_dut.word_idx_r == 8'(WR_WORDS - 1));
  end
endmodule
