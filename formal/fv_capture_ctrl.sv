// Formal wrapper of rt_capture_ctrl (doc/spec.rst, Capture control): buffer
// pointers never overrun, the pre-trigger count is exact and no more records
// follow the trigger record than the post count allows. Every check reads the
// unit's ports only and compares them with a model of the spec kept here.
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
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_arm,
    input logic                  i_stop,
    input logic      [PTR_W-1:0] i_pre_depth,
    input post_cfg_t             i_post_cfg,
    input logic                  i_fifo_valid,
    input rec_t                  i_fifo_rec,
    input logic      [REC_W-1:0] i_ram_rdata,
    input logic      [PTR_W-1:0] i_rd_index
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
      .i_post_cfg  (i_post_cfg),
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
  // The model keeps the spec's pointers in the design's own form (a post
  // count that counts down), so that the check of the ports against it needs
  // no arithmetic invariant; the properties below are stated on the ports.
  cap_state_e              m_state_r;
  cap_state_e              m_state_nxt;
  logic                    m_triggered_r;
  logic                    m_triggered_nxt;
  logic        [PTR_W-1:0] m_wr_ptr_r;
  logic        [PTR_W-1:0] m_wr_ptr_nxt;
  // Records written since ARM, saturating at DEPTH: the wrapper's own count.
  logic        [  PTR_W:0] m_written_r;
  logic        [  PTR_W:0] m_written_nxt;
  logic        [PTR_W-1:0] m_start_r;
  logic        [PTR_W-1:0] m_start_nxt;
  // Held count once the trigger record is written or STOP ends PRE.
  logic        [  PTR_W:0] m_held_r;
  logic        [  PTR_W:0] m_held_nxt;
  logic        [PTR_W-1:0] m_trig_idx_r;
  logic        [PTR_W-1:0] m_trig_idx_nxt;
  logic        [PTR_W-1:0] m_post_left_r;
  logic        [PTR_W-1:0] m_post_left_nxt;

  logic                    m_capturing;
  logic                    m_write;
  logic                    m_trig_write;
  logic        [PTR_W-1:0] m_pre_held;
  logic        [  PTR_W:0] m_status_held;
  // Records allowed after the trigger record: DEPTH - 1 - PRE_DEPTH, or with
  // POST_COUNT.ENABLE min(POST_COUNT.COUNT, DEPTH - 1 - PRE_DEPTH).
  int unsigned             m_room;
  int unsigned             m_limit;
  logic        [PTR_W-1:0] m_post_limit;

  always_comb begin
    m_capturing = (m_state_r == CAP_PRE) || (m_state_r == CAP_POST);
    m_write = i_fifo_valid && m_capturing && !i_arm && !i_stop;
    m_trig_write = m_write && (m_state_r == CAP_PRE) && i_fifo_rec.mark;
    m_pre_held = (m_written_r < {1'b0, i_pre_depth}) ? m_written_r[PTR_W-1:0] : i_pre_depth;
    m_room = DEPTH - 1 - int'(i_pre_depth);
    m_limit = m_room;
    if (i_post_cfg.en && (int'(i_post_cfg.count) < m_room)) begin
      m_limit = int'(i_post_cfg.count);
    end
    m_post_limit = PTR_W'(m_limit);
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
        m_post_left_nxt = m_post_limit;
        m_state_nxt     = (m_post_limit == '0) ? CAP_DONE : CAP_POST;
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

  // Post-trigger records as seen on the write port: the limit the spec
  // allows, taken at the marked write, and the POST writes since.
  logic [PTR_W-1:0] post_limit_r;
  logic [PTR_W-1:0] post_written_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_arm) begin
      post_limit_r   <= '0;
      post_written_r <= '0;
    end else if (trig_write) begin
      post_limit_r   <= m_post_limit;
      post_written_r <= '0;
    end else if (ram_we && (state == CAP_POST)) begin
      post_written_r <= post_written_r + PTR_ONE;
    end
  end

  // The ports against the model. The proof of these (abc pdr) needs only
  // equalities between the design's state and the model's; the tasks that
  // prove the properties below assume them (formal/capture_ctrl.sby).
  always_comb begin
    if (!first_clk_r) begin
      a_model_state : assert (state == m_state_r);
      a_model_capturing : assert (capturing == m_capturing);
      a_model_triggered : assert (triggered == m_triggered_r);
      a_model_held : assert (held == m_status_held);
      a_model_we : assert (ram_we == m_write);
      a_model_fifo_pop : assert (fifo_pop == i_fifo_valid);
      // The next slot is shown on the write port in every clock.
      a_model_wr_slot : assert (ram_waddr == m_wr_ptr_r);
      if ((m_state_r == CAP_POST) || (m_state_r == CAP_DONE) || (m_state_r == CAP_STOPPED)) begin
        a_model_readout : assert (ram_raddr == (m_start_r + i_rd_index));
      end
      if (m_triggered_r) begin
        a_model_trig_index : assert (trig_index == m_trig_idx_r);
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

  // The properties, on the ports and the wrapper's counts.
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
        a_ptr_post_beyond_held : assert ({1'b0, wr_offset} >= held);
      end
      a_ptr_no_loss : assert (!m_write || ram_we);

      // The trigger index is min(records written since ARM, PRE_DEPTH) at
      // the marked write.
      if (exp_chk_r) begin
        a_pre_trig_index : assert (trig_index == exp_idx_r);
        a_pre_triggered : assert (triggered);
        a_pre_held : assert (held == ({1'b0, exp_idx_r} + HELD_ONE));
        a_pre_start : assert (port_start == exp_start_r);
      end

      // Never more post-trigger records than the post count allows: POST
      // has one still to come, DONE has exactly the count, and held is the
      // pre-trigger records, the trigger record and those.
      if (state == CAP_POST) begin
        a_post_below_limit : assert (post_written_r < post_limit_r);
      end
      if (ram_we && (state == CAP_POST)) begin
        a_post_write_allowed : assert (post_written_r < post_limit_r);
      end
      if (state == CAP_DONE) begin
        a_post_done_exact : assert (post_written_r == post_limit_r);
      end
      if ((state == CAP_POST) || (state == CAP_DONE) || ((state == CAP_STOPPED) && triggered)) begin
        a_post_held : assert (held == ({1'b0, trig_index} + HELD_ONE + {1'b0, post_written_r}));
      end
    end
  end

  // Invariants of the model and the wrapper's counts, for the induction; they
  // read no state of the design.
  always_comb begin
    if (!first_clk_r) begin
      a_lem_written : assert ((m_written_r <= HELD_FULL) && (wr_count_r == m_written_r));
      a_lem_held : assert (m_held_r <= HELD_FULL);
      if (m_state_r == CAP_PRE) begin
        a_lem_pre : assert (!m_triggered_r && (m_start_r == '0));
        a_lem_pre_slot :
        assert ((m_written_r == HELD_FULL) || (m_wr_ptr_r == m_written_r[PTR_W-1:0]));
      end
      if (m_state_r == CAP_IDLE) begin
        a_lem_idle : assert (!m_triggered_r && (m_written_r == '0));
      end
      if ((m_state_r == CAP_POST) || (m_state_r == CAP_DONE) || (m_state_r == CAP_STOPPED)) begin
        a_lem_window : assert ((m_wr_ptr_r - m_start_r) == m_held_r[PTR_W-1:0]);
      end
      if ((m_state_r == CAP_POST) || (m_state_r == CAP_DONE)) begin
        a_lem_triggered : assert (m_triggered_r);
      end
      if (m_triggered_r) begin
        a_lem_trig_held : assert ({1'b0, m_trig_idx_r} < m_held_r);
        a_lem_post_held :
        assert (m_held_r == ({1'b0, m_trig_idx_r} + HELD_ONE + {1'b0, post_written_r}));
        // trig_index is at most PRE_DEPTH and the limit at most DEPTH - 1 -
        // PRE_DEPTH, so held stays within DEPTH.
        a_lem_post_limit : assert (post_written_r <= post_limit_r);
        a_lem_post_room : assert (({1'b0, m_trig_idx_r} + {1'b0, post_limit_r}) < HELD_FULL);
      end
      if (m_state_r == CAP_POST) begin
        a_lem_post_left :
        assert ((m_post_left_r != '0) && ((post_written_r + m_post_left_r) == post_limit_r));
      end
      if (m_state_r == CAP_DONE) begin
        a_lem_done : assert (post_written_r == post_limit_r);
      end
    end
  end

  // Reachability of the interesting cases, for the cover task.
  always_comb begin
    if (!first_clk_r && i_rst_n) begin
      c_trig_after_wrap : cover (trig_write && (wr_count_r == HELD_FULL) && (i_pre_depth != '0));
      c_trig_short : cover (trig_write && (wr_count_r < {1'b0, i_pre_depth}));
      c_trig_to_done : cover (trig_write && (i_pre_depth == PTR_LAST));
      c_trig_count_zero : cover (trig_write && i_post_cfg.en && (i_post_cfg.count == '0));
      c_post_write : cover (ram_we && (state == CAP_POST));
      c_done_full : cover ((state == CAP_DONE) && (held == HELD_FULL) && (port_start != '0));
      // DONE by the stop count before the room ran out.
      c_done_by_count :
      cover ((state == CAP_DONE) && (post_written_r != '0) && (trig_index == i_pre_depth) &&
             (held < HELD_FULL));
      c_stop_pre_full : cover ((state == CAP_STOPPED) && (held == HELD_FULL) && (port_start != '0));
      c_stop_post : cover (i_stop && (state == CAP_POST) && (held > HELD_ONE));
    end
  end

endmodule
