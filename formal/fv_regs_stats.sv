// Formal wrapper of rt_regs, statistics (ribbon-trace specification,
// Registers): STAT_CYCLES and STAT_VIOL_CYCLES count by one per counted
// record, saturate at 2^32 - 1 and never wrap, STAT_VIOL_CYCLES never exceeds
// STAT_CYCLES, and ARM clears them. Checks read the register read port; all
// inputs are free.
module fv_regs_stats
  import rt_pkg::*;
#(
    parameter  int unsigned DATA_W = 16,
    parameter  int unsigned ADDR_W = 4,
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned TS_W   = 16,
    parameter  int unsigned TCNT_W = 8,
    localparam int unsigned PTR_W  = $clog2(DEPTH)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_req_valid,
    input logic                   i_req_we,
    input logic       [     11:2] i_req_adr,
    input logic                   i_wr_valid,
    input logic       [     11:2] i_wr_adr,
    input logic       [      3:0] i_wr_sel,
    input logic       [     31:0] i_wr_dat,
    input cap_state_e             i_state,
    input logic                   i_capturing,
    input logic                   i_triggered,
    input logic       [  PTR_W:0] i_held,
    input logic       [PTR_W-1:0] i_trig_index,
    input logic                   i_evt_trig,
    input logic                   i_evt_done,
    input logic                   i_seq_armed,
    input rec_t                   i_rd_rec,
    input logic                   i_stat_valid,
    input viol_t                  i_stat_viol
);

  // The register map of the specification (Registers), not rt_pkg's.
  localparam logic [11:0] ADR_CTRL = 12'h010;
  localparam logic [11:0] ADR_STAT_CYCLES = 12'h060;
  localparam logic [11:0] ADR_STAT_VIOL_CYCLES = 12'h064;
  localparam logic [11:0] ADR_STAT_VIOL_OR = 12'h068;
  localparam int unsigned STAT_W = 32;
  localparam logic [STAT_W-1:0] STAT_MAX = '1;
  localparam int unsigned CODE_W = 9;

  logic                  req_err;
  logic      [     31:0] req_rdata;
  logic      [PTR_W-1:0] rd_index;
  logic                  arm;
  logic                  stop;
  logic                  force_trig;
  logic      [PTR_W-1:0] pre_depth;
  post_cfg_t             post_cfg;
  limits_t               limits;
  trig_cfg_t             trig_cfg;
  logic                  irq;

  rt_regs #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .DEPTH (DEPTH),
      .TS_W  (TS_W),
      .TCNT_W(TCNT_W)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (i_req_valid),
      .i_req_we    (i_req_we),
      .i_req_adr   (i_req_adr),
      .o_req_err   (req_err),
      .o_req_rdata (req_rdata),
      .i_wr_valid  (i_wr_valid),
      .i_wr_adr    (i_wr_adr),
      .i_wr_sel    (i_wr_sel),
      .i_wr_dat    (i_wr_dat),
      .i_state     (i_state),
      .i_capturing (i_capturing),
      .i_triggered (i_triggered),
      .i_held      (i_held),
      .i_trig_index(i_trig_index),
      .i_evt_trig  (i_evt_trig),
      .i_evt_done  (i_evt_done),
      .i_seq_armed (i_seq_armed),
      .o_rd_index  (rd_index),
      .i_rd_rec    (i_rd_rec),
      .i_stat_valid(i_stat_valid),
      .i_stat_viol (i_stat_viol),
      .o_arm       (arm),
      .o_stop      (stop),
      .o_force     (force_trig),
      .o_pre_depth (pre_depth),
      .o_limits    (limits),
      .o_trig_cfg  (trig_cfg),
      .o_post_cfg  (post_cfg),
      .o_irq       (irq)
  );

  // The configuration outputs are not what this proof is about.
  logic unused_outputs;
  assign unused_outputs = ^{rd_index, stop, force_trig, pre_depth, post_cfg, limits, trig_cfg, irq};

  // Formal-only initial values: every trace starts with a reset clock, and
  // prev_run_r is i_rst_n of the previous clock.
  logic first_clk_r = 1'b1;
  logic prev_run_r = 1'b0;
  always_ff @(posedge i_clk) begin
    first_clk_r <= 1'b0;
    prev_run_r  <= i_rst_n;
  end

  always_comb begin
    if (first_clk_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------- spec model
  // ARM reaches the capture path as a pulse in the clock after the ACK clock
  // of a CTRL write with byte 0 selected and bit 0 set (ARM acts first). The
  // statistics count the records offered outside that pulse clock, each
  // counter saturating; STAT_VIOL_CYCLES those with a nonzero code.
  logic              arm_cmd;
  logic              m_arm_r;
  logic [STAT_W-1:0] m_cycles_r;
  logic [STAT_W-1:0] m_cycles_nxt;
  logic [STAT_W-1:0] m_viol_cycles_r;
  logic [STAT_W-1:0] m_viol_cycles_nxt;
  logic [CODE_W-1:0] m_viol_or_r;
  logic [CODE_W-1:0] m_viol_or_nxt;

  always_comb begin
    arm_cmd = i_wr_valid && ({i_wr_adr, 2'b00} == ADR_CTRL) && i_wr_sel[0] && i_wr_dat[0];
    m_cycles_nxt = m_cycles_r;
    m_viol_cycles_nxt = m_viol_cycles_r;
    m_viol_or_nxt = m_viol_or_r;
    if (m_arm_r) begin
      m_cycles_nxt = '0;
      m_viol_cycles_nxt = '0;
      m_viol_or_nxt = '0;
    end else if (i_stat_valid) begin
      if (m_cycles_r != STAT_MAX) m_cycles_nxt = m_cycles_r + 1'b1;
      if ((i_stat_viol != '0) && (m_viol_cycles_r != STAT_MAX)) begin
        m_viol_cycles_nxt = m_viol_cycles_r + 1'b1;
      end
      m_viol_or_nxt = m_viol_or_r | i_stat_viol;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_arm_r         <= 1'b0;
      m_cycles_r      <= '0;
      m_viol_cycles_r <= '0;
      m_viol_or_r     <= '0;
    end else begin
      m_arm_r         <= arm_cmd;
      m_cycles_r      <= m_cycles_nxt;
      m_viol_cycles_r <= m_viol_cycles_nxt;
      m_viol_or_r     <= m_viol_or_nxt;
    end
  end

  // ---------------------------------------------------------------- read port
  logic read_cycles;
  logic read_viol_cycles;
  logic read_viol_or;
  always_comb begin
    read_cycles      = i_req_valid && !i_req_we && ({i_req_adr, 2'b00} == ADR_STAT_CYCLES);
    read_viol_cycles = i_req_valid && !i_req_we && ({i_req_adr, 2'b00} == ADR_STAT_VIOL_CYCLES);
    read_viol_or     = i_req_valid && !i_req_we && ({i_req_adr, 2'b00} == ADR_STAT_VIOL_OR);
  end

  // The previous clock: its ARM pulse, whether it offered a record, counted
  // it (with a nonzero code), and what a read returned in it.
  logic              prev_arm_r;
  logic              prev_offered_r;
  logic              prev_counted_r;
  logic              prev_viol_counted_r;
  logic              prev_read_cycles_r;
  logic              prev_read_viol_r;
  logic [STAT_W-1:0] prev_rdata_r;
  always_ff @(posedge i_clk) begin
    prev_arm_r          <= arm;
    prev_offered_r      <= i_stat_valid;
    prev_counted_r      <= i_stat_valid && !arm;
    prev_viol_counted_r <= i_stat_valid && !arm && (i_stat_viol != '0);
    prev_read_cycles_r  <= read_cycles;
    prev_read_viol_r    <= read_viol_cycles;
    prev_rdata_r        <= req_rdata;
  end

  always_comb begin
    if (!first_clk_r) begin
      // The ARM pulse the statistics clear on.
      a_stat_arm_pulse : assert (arm == m_arm_r);
      // Each counter reads as the model, without ERR.
      if (read_cycles) begin
        a_stat_cycles_read : assert (!req_err && (req_rdata == m_cycles_r));
      end
      if (read_viol_cycles) begin
        a_stat_viol_read : assert (!req_err && (req_rdata == m_viol_cycles_r));
        // Of the counted records, those with a nonzero code.
        a_stat_viol_le_cycles : assert (req_rdata <= m_cycles_r);
      end
      if (read_viol_or) begin
        a_stat_or_read : assert (!req_err && (req_rdata == {{(32 - CODE_W) {1'b0}}, m_viol_or_r}));
      end
      // Clock to clock at the read port: cleared by reset and in the clock
      // after the ARM pulse clock (a record offered in that clock is not
      // counted); otherwise one more per counted record, held at 2^32 - 1.
      if (read_cycles && !prev_run_r) begin
        a_stat_cycles_reset : assert (req_rdata == '0);
      end
      if (read_viol_cycles && !prev_run_r) begin
        a_stat_viol_reset : assert (req_rdata == '0);
      end
      if (read_cycles && prev_run_r && prev_arm_r) begin
        a_stat_cycles_arm_clear : assert (req_rdata == '0);
      end
      if (read_viol_cycles && prev_run_r && prev_arm_r) begin
        a_stat_viol_arm_clear : assert (req_rdata == '0);
      end
      if (read_cycles && prev_read_cycles_r && prev_run_r && !prev_arm_r) begin
        if (prev_rdata_r == STAT_MAX) begin
          a_stat_cycles_saturate : assert (req_rdata == STAT_MAX);
        end else begin
          a_stat_cycles_step : assert (req_rdata == prev_rdata_r + STAT_W'(prev_counted_r));
        end
      end
      if (read_viol_cycles && prev_read_viol_r && prev_run_r && !prev_arm_r) begin
        if (prev_rdata_r == STAT_MAX) begin
          a_stat_viol_saturate : assert (req_rdata == STAT_MAX);
        end else begin
          a_stat_viol_step : assert (req_rdata == prev_rdata_r + STAT_W'(prev_viol_counted_r));
        end
      end
      // The model's own invariant; the counters equal the model in every
      // clock. The register file shows one register per read and only when
      // the master reads, so this per-clock invariant, which the induction
      // needs, is stated on the counters themselves.
      a_lem_model_le : assert (m_viol_cycles_r <= m_cycles_r);
      a_lem_cycles : assert (u_dut.stat_cycles_r == m_cycles_r);
      a_lem_viol_cycles : assert (u_dut.stat_viol_cycles_r == m_viol_cycles_r);
      a_lem_viol_or : assert (u_dut.stat_viol_or_r == m_viol_or_r);
    end
  end

  // Reachability, for the cover task (saturation needs 2^32 - 1 counted
  // records from reset, beyond any cover depth; the induction covers it).
  always_comb begin
    if (!first_clk_r && prev_run_r) begin
      c_step : cover (read_cycles && prev_read_cycles_r && prev_counted_r && (req_rdata == 32'd2));
      c_viol_step :
      cover (read_viol_cycles && prev_read_viol_r && prev_viol_counted_r && (req_rdata == 32'd2));
      c_arm_clear : cover (read_cycles && prev_arm_r && prev_offered_r && (req_rdata == '0));
      c_viol_below : cover (read_viol_cycles && (req_rdata == 32'd1) && (m_cycles_r == 32'd2));
      c_or : cover (read_viol_or && (req_rdata[CODE_W-1:0] == '1));
    end
  end

endmodule
