// Formal wrapper of rt_capture_ctrl (doc/spec.rst, Capture control): buffer
// pointers never overrun and the pre-trigger count is exact. Every check reads
// the unit's ports only and compares them with a model of the spec kept here.
module fv_capture_ctrl
  import rt_pkg::*;
#(
    parameter  int unsigned DATA_W = 8,
    parameter  int unsigned ADDR_W = 2,
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned TS_W   = 8,
    localparam int unsigned LANES  = DATA_W / 8,
    localparam int unsigned PTR_W  = $clog2(DEPTH),
    localparam int unsigned REC_W  = 13 + LANES + ADDR_W + DATA_W + TS_W
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_arm,
    input logic             i_stop,
    input logic [PTR_W-1:0] i_pre_depth,
    input logic             i_fifo_valid,
    input rec_t             i_fifo_rec,
    input logic [REC_W-1:0] i_ram_rdata,
    input logic [PTR_W-1:0] i_rd_index
);

  localparam logic [PTR_W:0] HELD_FULL = (PTR_W + 1)'(DEPTH);
  localparam logic [PTR_W:0] HELD_ONE = (PTR_W + 1)'(1);
  localparam logic [PTR_W-1:0] PTR_ONE = PTR_W'(1);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  logic                   fifo_pop;
  logic                   ram_we;
  logic       [PTR_W-1:0] ram_waddr;
  logic       [REC_W-1:0] ram_wdata;
  logic       [PTR_W-1:0] ram_raddr;
  rec_t                   rd_rec;
  cap_state_e             state;
  logic                   capturing;
  logic                   triggered;
  logic       [  PTR_W:0] held;
  logic       [PTR_W-1:0] trig_index;
  logic                   evt_trig;
  logic                   evt_done;

  rt_capture_ctrl #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .DEPTH (DEPTH),
      .TS_W  (TS_W)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_arm       (i_arm),
      .i_stop      (i_stop),
      .i_pre_depth (i_pre_depth),
      .i_fifo_valid(i_fifo_valid),
      .i_fifo_rec  (i_fifo_rec),
      .o_fifo_pop  (fifo_pop),
      .o_ram_we    (ram_we),
      .o_ram_waddr (ram_waddr),
      .o_ram_wdata (ram_wdata),
      .o_ram_raddr (ram_raddr),
      .i_ram_rdata (i_ram_rdata),
      .i_rd_index  (i_rd_index),
      .o_rd_rec    (rd_rec),
      .o_state     (state),
      .o_capturing (capturing),
      .o_triggered (triggered),
      .o_held      (held),
      .o_trig_index(trig_index),
      .o_evt_trig  (evt_trig),
      .o_evt_done  (evt_done)
  );

  // The buffer word and the unpacked readout carry data only.
  logic unused_data;
  assign unused_data = ^{ram_wdata, rd_rec};

  // Formal-only initial values: every trace starts with a reset clock, and
  // prev_run_r is i_rst_n of the previous clock (the state followed a clock
  // that was not a reset).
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
  cap_state_e             m_state_r;
  cap_state_e             m_state_nxt;
  logic                   m_triggered_r;
  logic                   m_triggered_nxt;
  logic       [PTR_W-1:0] m_wr_ptr_r;
  logic       [PTR_W-1:0] m_wr_ptr_nxt;
  // Records written since ARM, saturating at DEPTH: the wrapper's own count.
  logic       [  PTR_W:0] m_written_r;
  logic       [  PTR_W:0] m_written_nxt;
  logic       [PTR_W-1:0] m_start_r;
  logic       [PTR_W-1:0] m_start_nxt;
  // Held count once the trigger record is written or STOP ends PRE.
  logic       [  PTR_W:0] m_held_r;
  logic       [  PTR_W:0] m_held_nxt;
  logic       [PTR_W-1:0] m_trig_idx_r;
  logic       [PTR_W-1:0] m_trig_idx_nxt;
  logic       [PTR_W-1:0] m_post_left_r;
  logic       [PTR_W-1:0] m_post_left_nxt;

  logic                   m_capturing;
  logic                   m_write;
  logic                   m_trig_write;
  logic       [PTR_W-1:0] m_pre_held;
  logic       [  PTR_W:0] m_status_held;

  always_comb begin
    m_capturing = (m_state_r == CAP_PRE) || (m_state_r == CAP_POST);
    m_write = i_fifo_valid && m_capturing && !i_arm && !i_stop;
    m_trig_write = m_write && (m_state_r == CAP_PRE) && i_fifo_rec.mark;
    m_pre_held = (m_written_r < {1'b0, i_pre_depth}) ? m_written_r[PTR_W-1:0] : i_pre_depth;
    case (m_state_r)
      CAP_IDLE: m_status_held = '0;
      CAP_PRE:  m_status_held = m_written_r;
      default:  m_status_held = m_held_r;
    endcase
  end

  always_comb begin
    m_state_nxt     = m_state_r;
    m_triggered_nxt = m_triggered_r;
    m_wr_ptr_nxt    = m_wr_ptr_r;
    m_written_nxt   = m_written_r;
    m_start_nxt     = m_start_r;
    m_held_nxt      = m_held_r;
    m_trig_idx_nxt  = m_trig_idx_r;
    m_post_left_nxt = m_post_left_r;
    // ARM acts in any state and before STOP (CTRL: the first of ARM, STOP and
    // FORCE_TRIGGER acts), so ARM with STOP is an ARM.
    if (i_arm) begin
      m_state_nxt     = CAP_PRE;
      m_triggered_nxt = 1'b0;
      m_wr_ptr_nxt    = '0;
      m_written_nxt   = '0;
      m_start_nxt     = '0;
      m_held_nxt      = '0;
    end else if (i_stop && m_capturing) begin
      m_state_nxt = CAP_STOPPED;
      if (m_state_r == CAP_PRE) begin
        m_held_nxt  = m_written_r;
        m_start_nxt = m_wr_ptr_r - m_written_r[PTR_W-1:0];
      end
    end else if (m_write) begin
      m_wr_ptr_nxt = m_wr_ptr_r + PTR_ONE;
      if (m_written_r != HELD_FULL) begin
        m_written_nxt = m_written_r + HELD_ONE;
      end
      if (m_trig_write) begin
        m_triggered_nxt = 1'b1;
        m_trig_idx_nxt  = m_pre_held;
        m_start_nxt     = m_wr_ptr_r - m_pre_held;
        m_held_nxt      = {1'b0, m_pre_held} + HELD_ONE;
        m_post_left_nxt = PTR_LAST - i_pre_depth;
        m_state_nxt     = (PTR_LAST == i_pre_depth) ? CAP_DONE : CAP_POST;
      end else if (m_state_r == CAP_POST) begin
        m_held_nxt      = m_held_r + HELD_ONE;
        m_post_left_nxt = m_post_left_r - PTR_ONE;
        if (m_post_left_r == PTR_ONE) begin
          m_state_nxt = CAP_DONE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_state_r     <= CAP_IDLE;
      m_triggered_r <= 1'b0;
      m_wr_ptr_r    <= '0;
      m_written_r   <= '0;
      m_start_r     <= '0;
      m_held_r      <= '0;
      m_trig_idx_r  <= '0;
      m_post_left_r <= '0;
    end else begin
      m_state_r     <= m_state_nxt;
      m_triggered_r <= m_triggered_nxt;
      m_wr_ptr_r    <= m_wr_ptr_nxt;
      m_written_r   <= m_written_nxt;
      m_start_r     <= m_start_nxt;
      m_held_r      <= m_held_nxt;
      m_trig_idx_r  <= m_trig_idx_nxt;
      m_post_left_r <= m_post_left_nxt;
    end
  end

  // ---------------------------------------------------------------- observed
  // start_ptr seen at the port: the readout slot of index i is start_ptr + i.
  logic [PTR_W-1:0] port_start;
  logic [PTR_W-1:0] wr_offset;
  logic             trig_write;
  assign port_start = ram_raddr - i_rd_index;
  assign wr_offset  = ram_waddr - port_start;
  assign trig_write = ram_we && i_fifo_rec.mark && (state == CAP_PRE);

  // Records written since ARM as seen on the write port, saturating at DEPTH
  // (min with PRE_DEPTH, which is below DEPTH, needs no more).
  logic [PTR_W:0] wr_count_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_arm) begin
      wr_count_r <= '0;
    end else if (ram_we && (wr_count_r != HELD_FULL)) begin
      wr_count_r <= wr_count_r + HELD_ONE;
    end
  end

  logic [PTR_W-1:0] exp_idx;
  assign exp_idx = (wr_count_r < {1'b0, i_pre_depth}) ? wr_count_r[PTR_W-1:0] : i_pre_depth;

  // Trigger-index check: expectation taken at the marked write, checked in
  // the next clock.
  logic                   exp_chk_r;
  logic       [PTR_W-1:0] exp_idx_r;
  logic       [PTR_W-1:0] exp_start_r;
  cap_state_e             prev_state_r;
  logic                   prev_triggered_r;
  always_ff @(posedge i_clk) begin
    exp_chk_r        <= i_rst_n && trig_write;
    exp_idx_r        <= exp_idx;
    exp_start_r      <= ram_waddr - exp_idx;
    prev_state_r     <= state;
    prev_triggered_r <= triggered;
  end

  always_comb begin
    if (!first_clk_r) begin
      // Pointers never overrun.
      a_ptr_held_bound : assert (held <= HELD_FULL);
      if (state == CAP_POST) begin
        a_ptr_post_slot : assert (ram_waddr == (port_start + held[PTR_W-1:0]));
        a_ptr_post_room : assert (held < HELD_FULL);
      end
      if (ram_we) begin
        a_ptr_we_capturing : assert ((state == CAP_PRE) || (state == CAP_POST));
        a_ptr_we_not_arm_stop : assert (!i_arm && !i_stop);
      end
      if (ram_we && (state == CAP_POST)) begin
        // The slot is past the trigger slot and every record held.
        a_ptr_post_past_trig : assert (wr_offset > trig_index);
        a_ptr_post_past_pre : assert ((ram_waddr - m_start_r) > m_trig_idx_r);
        a_ptr_post_past_held : assert ({1'b0, ram_waddr - m_start_r} >= m_held_r);
      end
      a_ptr_no_loss : assert (!m_write || ram_we);
      a_ptr_we_exact : assert (ram_we == m_write);
      a_ptr_fifo_drains : assert (fifo_pop == i_fifo_valid);

      // The trigger index is min(records written since ARM, PRE_DEPTH) at
      // the marked write.
      if (exp_chk_r) begin
        a_pre_trig_index : assert (trig_index == exp_idx_r);
        a_pre_triggered : assert (triggered);
        a_pre_held : assert (held == ({1'b0, exp_idx_r} + HELD_ONE));
        a_pre_start : assert (port_start == exp_start_r);
      end
      if (triggered) begin
        a_pre_index_kept : assert (trig_index == m_trig_idx_r);
      end

      // The rest of the ports against the model.
      a_model_state : assert (state == m_state_r);
      a_model_capturing : assert (capturing == m_capturing);
      a_model_triggered : assert (triggered == m_triggered_r);
      a_model_held : assert (held == m_status_held);
      if (ram_we) begin
        a_model_wr_slot : assert (ram_waddr == m_wr_ptr_r);
      end
      if ((m_state_r == CAP_POST) || (m_state_r == CAP_DONE) || (m_state_r == CAP_STOPPED)) begin
        a_model_readout : assert (ram_raddr == (m_start_r + i_rd_index));
      end
      if (prev_run_r) begin
        a_model_evt_trig : assert (evt_trig == (triggered && !prev_triggered_r));
        a_model_evt_done : assert (evt_done == ((state == CAP_DONE) && (prev_state_r != CAP_DONE)));
      end else begin
        a_model_evt_reset : assert (!evt_trig && !evt_done);
        a_model_reset_idle : assert ((state == CAP_IDLE) && (held == '0) && !triggered);
      end
    end
  end

  // Reachability of the interesting cases, for the cover task.
  always_comb begin
    if (!first_clk_r && i_rst_n) begin
      c_trig_after_wrap : cover (trig_write && (wr_count_r == HELD_FULL) && (i_pre_depth != '0));
      c_trig_short : cover (trig_write && (wr_count_r < {1'b0, i_pre_depth}));
      c_trig_to_done : cover (trig_write && (i_pre_depth == PTR_LAST));
      c_post_write : cover (ram_we && (state == CAP_POST));
      c_done_full : cover ((state == CAP_DONE) && (held == HELD_FULL) && (port_start != '0));
      c_stop_pre_full : cover ((state == CAP_STOPPED) && (held == HELD_FULL) && (port_start != '0));
      c_stop_post : cover (i_stop && (state == CAP_POST) && (held > HELD_ONE));
    end
  end

endmodule
