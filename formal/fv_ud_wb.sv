// Formal wrapper of ud_port (ud_port specification, Verification, property 1)
// at its Wishbone pins, with any i_rx and any answers: STB equals CYC; CYC,
// STB and the request held until ACK, ERR or the timeout and dropped in the
// next clock; CYC never high for more than WB_TIMEOUT clocks; an access
// starts only on a request of the engine. The wrapper counts CYC clocks itself.
// TOP 1: the whole port; TOP 0: ud_wb_master alone with any request (where a
// cover run reaches every kind of access end).
module fv_ud_wb #(
    parameter bit          TOP        = 1'b1,
    parameter int unsigned CLK_DIV    = 16,
    parameter int unsigned WR_WORDS   = 1,
    parameter int unsigned RX_DEPTH   = 14,
    parameter int unsigned TX_DEPTH   = 2,
    parameter int unsigned WB_TIMEOUT = 4,
    parameter int unsigned GAP_BITS   = 2
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_rx,
    input logic        i_req,
    input logic        i_req_we,
    input logic [29:0] i_req_adr,
    input logic [ 3:0] i_req_sel,
    input logic [31:0] i_req_dat,
    input logic [31:0] i_wb_dat,
    input logic        i_wb_ack,
    input logic        i_wb_err
);
  logic        tx;
  logic        cyc;
  logic        stb;
  logic        we;
  logic [29:0] adr;
  logic [ 3:0] sel;
  logic [31:0] dat;

  logic [15:0] m_wait;
  logic        m_req;

  if (TOP) begin : g_top
    ud_port #(
        .CLK_DIV   (CLK_DIV),
        .WR_WORDS  (WR_WORDS),
        .RX_DEPTH  (RX_DEPTH),
        .TX_DEPTH  (TX_DEPTH),
        .WB_TIMEOUT(WB_TIMEOUT),
        .GAP_BITS  (GAP_BITS)
    ) u_dut (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_rx    (i_rx),
        .o_tx    (tx),
        .o_wb_cyc(cyc),
        .o_wb_stb(stb),
        .o_wb_we (we),
        .o_wb_adr(adr),
        .o_wb_sel(sel),
        .o_wb_dat(dat),
        .i_wb_dat(i_wb_dat),
        .i_wb_ack(i_wb_ack),
        .i_wb_err(i_wb_err)
    );
    assign m_wait = 16'(u_dut.u_master.wait_r);
    assign m_req  = u_dut.u_master.i_req;
  end else begin : g_master
    logic end_any;
    logic end_err;
    logic end_tmo;
    ud_wb_master #(
        .WB_TIMEOUT(WB_TIMEOUT)
    ) u_mst (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (i_req),
        .i_req_we (i_req_we),
        .i_req_adr(i_req_adr),
        .i_req_sel(i_req_sel),
        .i_req_dat(i_req_dat),
        .o_wb_cyc (cyc),
        .o_wb_stb (stb),
        .o_wb_we  (we),
        .o_wb_adr (adr),
        .o_wb_sel (sel),
        .o_wb_dat (dat),
        .i_wb_ack (i_wb_ack),
        .i_wb_err (i_wb_err),
        .o_end    (end_any),
        .o_end_err(end_err),
        .o_end_tmo(end_tmo)
    );
    assign tx     = 1'b1;
    assign m_wait = 16'(u_mst.wait_r);
    assign m_req  = i_req;
  end

  // CYC clocks of the access in progress, this one included; the previous
  // clock's pins and whether that clock ended the access.
  logic [16:0] cnt_r;
  logic        past_valid_r;
  logic        cyc_r;
  logic        end_r;
  logic        req_r;
  logic [66:0] fields_r;
  logic        init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    past_valid_r <= i_rst_n;
    cyc_r <= cyc;
    end_r <= cyc && (i_wb_ack || i_wb_err || cnt_r == 17'(WB_TIMEOUT));
    req_r <= m_req;
    fields_r <= {we, adr, sel, dat};
    if (!i_rst_n || !cyc) cnt_r <= 17'd1;
    else if (cnt_r != '1) cnt_r <= cnt_r + 1'b1;
  end

  always_comb if (init_r) assume (!i_rst_n);

  always_comb begin
    if (i_rst_n) begin
      // The wrapper's count is the master's wait counter plus one.
      if (cyc) a_inv_count : assert (cnt_r == 17'(m_wait) + 17'd1);
      a_stb : assert (stb == cyc);
      a_bound : assert (!cyc || cnt_r <= 17'(WB_TIMEOUT));
      if (past_valid_r) begin
        // Held until the end, dropped in the clock after it.
        if (cyc_r && !end_r) a_held : assert (cyc && {we, adr, sel, dat} == fields_r);
        if (cyc_r && end_r) a_drop : assert (!cyc);
        // A new access only on a request of the engine.
        if (!cyc_r && cyc) a_start : assert (req_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && past_valid_r) begin
      c_timeout : cover (cyc && cnt_r == 17'(WB_TIMEOUT) && !i_wb_ack && !i_wb_err);
      c_drop : cover (cyc_r && end_r && !cyc && !m_req);
      c_ack : cover (cyc && i_wb_ack);
    end
  end

endmodule
