// Capture control: arm / stop / trigger states, buffer pointers, the exact
// pre-trigger count and the post-trigger stop count; packs records into
// buffer words and translates readout indices to slots.
module rt_capture_ctrl
  import rt_pkg::*;
#(
    parameter  int unsigned DATA_W = 16,
    parameter  int unsigned ADDR_W = 4,
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned TS_W   = 16,
    localparam int unsigned LANES  = DATA_W / 8,
    localparam int unsigned PTR_W  = $clog2(DEPTH),
    localparam int unsigned REC_W  = 13 + LANES + ADDR_W + DATA_W + TS_W
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_arm,
    input  logic                   i_stop,
    input  logic       [PTR_W-1:0] i_pre_depth,
    input  post_cfg_t              i_post_cfg,
    input  logic                   i_fifo_valid,
    input  rec_t                   i_fifo_rec,
    output logic                   o_fifo_pop,
    output logic                   o_ram_we,
    output logic       [PTR_W-1:0] o_ram_waddr,
    output logic       [REC_W-1:0] o_ram_wdata,
    output logic       [PTR_W-1:0] o_ram_raddr,
    input  logic       [REC_W-1:0] i_ram_rdata,
    input  logic       [PTR_W-1:0] i_rd_index,
    output rec_t                   o_rd_rec,
    output cap_state_e             o_state,
    output logic                   o_capturing,
    output logic                   o_triggered,
    output logic       [  PTR_W:0] o_held,
    output logic       [PTR_W-1:0] o_trig_index,
    output logic                   o_evt_trig,
    output logic                   o_evt_done
);

  // Buffer word, most significant first:
  // {kind, mark, be, addr, data, viol, delta}. This layout is private here.
  localparam int unsigned KIND_W = $bits(rec_kind_e);
  localparam int unsigned DELTA_LSB = 0;
  localparam int unsigned VIOL_LSB = DELTA_LSB + TS_W;
  localparam int unsigned DATA_LSB = VIOL_LSB + VIOL_W;
  localparam int unsigned ADDR_LSB = DATA_LSB + DATA_W;
  localparam int unsigned BE_LSB = ADDR_LSB + ADDR_W;
  localparam int unsigned MARK_BIT = BE_LSB + LANES;
  localparam int unsigned KIND_LSB = MARK_BIT + 1;

  localparam logic [PTR_W:0] HELD_FULL = (PTR_W + 1)'(DEPTH);
  localparam logic [PTR_W-1:0] PTR_ONE = PTR_W'(1);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  // POST_COUNT.COUNT is wider than the pointers at every DEPTH.
  localparam int unsigned POST_W = $bits(i_post_cfg.count);

  if (REC_W != KIND_LSB + KIND_W) begin : g_bad_rec_w
    $fatal(
        1, "rt_capture_ctrl: buffer word layout is %0d bits, REC_W is %0d", KIND_LSB + KIND_W, REC_W
    );
  end
  if (DEPTH != (1 << PTR_W)) begin : g_bad_depth
    $fatal(1, "rt_capture_ctrl: DEPTH must be a power of two, not %0d", DEPTH);
  end
  if (PTR_W >= POST_W) begin : g_bad_post_w
    $fatal(1, "rt_capture_ctrl: DEPTH %0d is too deep for the post-trigger stop count", DEPTH);
  end

  cap_state_e             state_r;
  cap_state_e             state_nxt;
  logic                   capturing_r;
  logic                   capturing_nxt;
  logic                   triggered_r;
  logic                   triggered_nxt;
  // Next slot to write.
  logic       [PTR_W-1:0] wr_ptr_r;
  logic       [PTR_W-1:0] wr_ptr_nxt;
  // Slot of readout index 0, the oldest record held.
  logic       [PTR_W-1:0] start_ptr_r;
  logic       [PTR_W-1:0] start_ptr_nxt;
  // Records held: in PRE this is the records written since ARM, saturating
  // at DEPTH, which is exactly what the buffer keeps.
  logic       [  PTR_W:0] held_r;
  logic       [  PTR_W:0] held_nxt;
  // Writes still to come after the trigger record.
  logic       [PTR_W-1:0] post_cnt_r;
  logic       [PTR_W-1:0] post_cnt_nxt;
  logic       [PTR_W-1:0] trig_index_r;
  logic       [PTR_W-1:0] trig_index_nxt;
  logic                   evt_trig_r;
  logic                   evt_trig_nxt;
  logic                   evt_done_r;
  logic                   evt_done_nxt;

  logic                   write;
  logic                   trig_write;
  logic       [PTR_W-1:0] pre_held;
  logic       [PTR_W-1:0] post_room;
  logic       [PTR_W-1:0] post_init;

  // The FIFO always drains; records leaving outside a capturing clock, or in
  // an ARM or STOP clock, are dropped.
  assign o_fifo_pop = i_fifo_valid;
  assign write = i_fifo_valid && capturing_r && !i_arm && !i_stop;
  assign trig_write = write && (state_r == CAP_PRE) && i_fifo_rec.mark;

  // PRE_DEPTH is below DEPTH, so min(written, PRE_DEPTH) only needs the
  // saturated count.
  assign pre_held = (held_r < {1'b0, i_pre_depth}) ? held_r[PTR_W-1:0] : i_pre_depth;
  // Records that may follow the trigger record: the room left after the
  // pre-trigger slots, or fewer with the stop count enabled.
  assign post_room = PTR_LAST - i_pre_depth;
  assign post_init = (i_post_cfg.en && (i_post_cfg.count < POST_W'(post_room))) ?
      i_post_cfg.count[PTR_W-1:0] : post_room;

  always_comb begin
    state_nxt = state_r;
    triggered_nxt = triggered_r;
    wr_ptr_nxt = wr_ptr_r;
    start_ptr_nxt = start_ptr_r;
    held_nxt = held_r;
    post_cnt_nxt = post_cnt_r;
    trig_index_nxt = trig_index_r;
    evt_trig_nxt = 1'b0;
    evt_done_nxt = 1'b0;
    if (i_arm) begin
      state_nxt = CAP_PRE;
      triggered_nxt = 1'b0;
      wr_ptr_nxt = '0;
      start_ptr_nxt = '0;
      held_nxt = '0;
      post_cnt_nxt = '0;
      trig_index_nxt = '0;
    end else if (i_stop && capturing_r) begin
      state_nxt = CAP_STOPPED;
      // In PRE the buffer keeps the last min(written, DEPTH) records; in
      // POST the window set at the trigger stays.
      if (state_r == CAP_PRE) begin
        start_ptr_nxt = wr_ptr_r - held_r[PTR_W-1:0];
      end
    end else if (write) begin
      wr_ptr_nxt = wr_ptr_r + PTR_ONE;
      if (trig_write) begin
        triggered_nxt = 1'b1;
        evt_trig_nxt = 1'b1;
        start_ptr_nxt = wr_ptr_r - pre_held;
        trig_index_nxt = pre_held;
        held_nxt = {1'b0, pre_held} + (PTR_W + 1)'(1);
        post_cnt_nxt = post_init;
        if (post_init == '0) begin
          state_nxt = CAP_DONE;
          evt_done_nxt = 1'b1;
        end else begin
          state_nxt = CAP_POST;
        end
      end else if (state_r == CAP_PRE) begin
        if (held_r != HELD_FULL) begin
          held_nxt = held_r + (PTR_W + 1)'(1);
        end
      end else begin
        held_nxt = held_r + (PTR_W + 1)'(1);
        post_cnt_nxt = post_cnt_r - PTR_ONE;
        if (post_cnt_r == PTR_ONE) begin
          state_nxt = CAP_DONE;
          evt_done_nxt = 1'b1;
        end
      end
    end
    capturing_nxt = (state_nxt == CAP_PRE) || (state_nxt == CAP_POST);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= CAP_IDLE;
      capturing_r  <= 1'b0;
      triggered_r  <= 1'b0;
      wr_ptr_r     <= '0;
      start_ptr_r  <= '0;
      held_r       <= '0;
      post_cnt_r   <= '0;
      trig_index_r <= '0;
      evt_trig_r   <= 1'b0;
      evt_done_r   <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      capturing_r  <= capturing_nxt;
      triggered_r  <= triggered_nxt;
      wr_ptr_r     <= wr_ptr_nxt;
      start_ptr_r  <= start_ptr_nxt;
      held_r       <= held_nxt;
      post_cnt_r   <= post_cnt_nxt;
      trig_index_r <= trig_index_nxt;
      evt_trig_r   <= evt_trig_nxt;
      evt_done_r   <= evt_done_nxt;
    end
  end

  assign o_state = state_r;
  assign o_capturing = capturing_r;
  assign o_triggered = triggered_r;
  assign o_held = held_r;
  assign o_trig_index = trig_index_r;
  assign o_evt_trig = evt_trig_r;
  assign o_evt_done = evt_done_r;

  // Buffer write: the record packed to exactly REC_W bits.
  assign o_ram_we = write;
  assign o_ram_waddr = wr_ptr_r;
  assign o_ram_wdata = {
    i_fifo_rec.kind,
    i_fifo_rec.mark,
    i_fifo_rec.be[LANES-1:0],
    i_fifo_rec.addr[ADDR_W-1:0],
    i_fifo_rec.data[DATA_W-1:0],
    i_fifo_rec.viol,
    i_fifo_rec.delta[TS_W-1:0]
  };

  // Readout: index 0 is the oldest record held; the slave registers the
  // unpacked word, so this stays a plain adder and mux.
  assign o_ram_raddr = start_ptr_r + i_rd_index;

  always_comb begin
    o_rd_rec = '0;
    o_rd_rec.kind = rec_kind_e'(i_ram_rdata[KIND_LSB+:KIND_W]);
    o_rd_rec.mark = i_ram_rdata[MARK_BIT];
    o_rd_rec.be[LANES-1:0] = i_ram_rdata[BE_LSB+:LANES];
    o_rd_rec.addr[ADDR_W-1:0] = i_ram_rdata[ADDR_LSB+:ADDR_W];
    o_rd_rec.data[DATA_W-1:0] = i_ram_rdata[DATA_LSB+:DATA_W];
    o_rd_rec.viol = i_ram_rdata[VIOL_LSB+:VIOL_W];
    o_rd_rec.delta[TS_W-1:0] = i_ram_rdata[DELTA_LSB+:TS_W];
  end

  // Fields wider than this parameter set carry zeros and are not stored.
  logic unused_rec_bits;
  assign unused_rec_bits = ^i_fifo_rec;

`ifndef SYNTHESIS
  // Records written since ARM, not saturating, for the trigger-index check.
  logic [31:0] shadow_written_r;
  logic [31:0] shadow_pre_held;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_arm) begin
      shadow_written_r <= '0;
    end else if (write && shadow_written_r != '1) begin
      shadow_written_r <= shadow_written_r + 32'd1;
    end
  end
  assign shadow_pre_held = (shadow_written_r < 32'(i_pre_depth)) ? shadow_written_r :
      32'(i_pre_depth);

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {CAP_IDLE, CAP_PRE, CAP_POST, CAP_DONE, CAP_STOPPED});
  a_capturing_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capturing_r == (state_r inside {CAP_PRE, CAP_POST}));
  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= HELD_FULL);
  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == CAP_IDLE) |-> (held_r == '0));
  // In POST the next write slot follows the held records and never lands on
  // a pre-trigger slot.
  a_post_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CAP_POST) |-> ((wr_ptr_r - start_ptr_r) == held_r[PTR_W-1:0]));
  // There is always room in POST, and a POST write lands after the trigger
  // record, never on the oldest held slot.
  a_post_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CAP_POST) |-> (held_r < HELD_FULL));
  a_post_past_trig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ram_we && (state_r == CAP_POST)) |-> ((o_ram_waddr - start_ptr_r) > trig_index_r));
  a_post_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CAP_POST) |-> (post_cnt_r != '0));
  // The trigger record is preceded by min(records before it, PRE_DEPTH).
  a_trig_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write |=> (32'(o_trig_index) == $past(
      shadow_pre_held
  )));
  a_mark_in_pre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ram_we && i_fifo_rec.mark) |-> (state_r == CAP_PRE));
  a_we_capturing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_we |-> o_capturing);
  a_triggered_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {CAP_POST, CAP_DONE}) |-> triggered_r);
  a_pre_untriggered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {CAP_IDLE, CAP_PRE}) |-> !triggered_r);
  a_evt_done_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evt_done |-> ((state_r == CAP_DONE) && ($past(
      state_r
  ) != CAP_DONE)));
  // Post-trigger stop count, from the rule and kept apart from the design's
  // counter: the limit taken at the marked write, and the writes since.
  int unsigned shadow_room;
  int unsigned shadow_post_limit;
  int unsigned shadow_post_limit_r;
  int unsigned shadow_post_written_r;
  assign shadow_room = DEPTH - 1 - int'(i_pre_depth);
  assign shadow_post_limit = (i_post_cfg.en && int'(i_post_cfg.count) < shadow_room) ?
      int'(i_post_cfg.count) : shadow_room;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_arm) begin
      shadow_post_limit_r   <= 0;
      shadow_post_written_r <= 0;
    end else if (trig_write) begin
      shadow_post_limit_r   <= shadow_post_limit;
      shadow_post_written_r <= 0;
    end else if (write && state_r == CAP_POST) begin
      shadow_post_written_r <= shadow_post_written_r + 1;
    end
  end

  // Never more post-trigger records than the post count allows: POST still
  // has one to come, and DONE has exactly the count.
  a_post_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CAP_POST) |-> (shadow_post_written_r < shadow_post_limit_r));
  a_post_done_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CAP_DONE) |-> (shadow_post_written_r == shadow_post_limit_r));
  a_post_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r inside {CAP_POST, CAP_DONE}) |->
    (32'(held_r) == 32'(trig_index_r) + 1 + shadow_post_written_r));
  a_evt_trig_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_trig |-> (triggered_r && !$past(
      triggered_r
  )));
  // A record is written exactly when one leaves the FIFO in a capturing
  // clock that is not an ARM or STOP clock.
  a_we_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_we == (i_fifo_valid && o_capturing && !i_arm && !i_stop));
  a_we_not_arm_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_we |-> (!i_arm && !i_stop));
  // A POST write lands at or past the slot after the last record held.
  a_post_past_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ram_we && (state_r == CAP_POST)) |-> ({1'b0, o_ram_waddr - start_ptr_r} >= held_r));
  // The window set at the marked write starts trig_index slots before it.
  a_trig_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trig_write |=> (start_ptr_r == ($past(
      wr_ptr_r
  ) - o_trig_index)));
  a_trig_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write |=> (o_held == ({1'b0, o_trig_index} + (PTR_W + 1)'(1))));
  // wr_ptr is 0 after ARM and advances with every write.
  a_wr_ptr_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm |=> (wr_ptr_r == '0));
  a_wr_ptr_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_arm |=> (wr_ptr_r == ($past(
      wr_ptr_r
  ) + PTR_W'($past(
      o_ram_we
  )))));
  // Held after a STOP in POST is still the trigger record and those around it.
  a_post_held_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == CAP_STOPPED) && triggered_r) |->
    (32'(held_r) == 32'(trig_index_r) + 1 + shadow_post_written_r));
`endif

endmodule
