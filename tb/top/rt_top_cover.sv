// Cover points of the test plan, bound into every ribbon_trace of the
// top-level bench; each is a cover property whose count lands in the
// coverage data (make coverage counts the bins from there).
module rt_top_cover
  import rt_pkg::*;
/* verilator tracing_off */
#(
    parameter  int unsigned DATA_W = 16,
    parameter  int unsigned ADDR_W = 4,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned LANES  = DATA_W / 8,
    localparam int unsigned PTR_W  = $clog2(DEPTH)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_trip,
    input logic                    i_trip_evt,
    input logic                    i_irq,
    input logic                    i_trig,
    input logic                    i_arm,
    input logic                    i_stop,
    input logic                    i_force,
    input trig_cfg_t               i_trig_cfg,
    input logic       [ PTR_W-1:0] i_pre_depth,
    input logic       [ SRC_N-1:0] i_src_valid,
    input rec_t       [ SRC_N-1:0] i_src_rec,
    input logic       [SLOT_N-1:0] i_slot_valid,
    input logic       [       2:0] i_fifo_level,
    input logic                    i_ram_we,
    input rec_t                    i_fifo_rec,
    input cap_state_e              i_state,
    input logic                    i_capturing,
    input logic       [   PTR_W:0] i_held,
    input logic                    i_evt_trig,
    input logic                    i_evt_done,
    input logic                    i_req_valid,
    input logic                    i_req_we,
    input logic       [      11:2] i_req_adr,
    input logic                    i_req_err,
    input logic       [ PTR_W-1:0] i_rd_index,
    input logic       [ PTR_W-1:0] i_ram_raddr,
    input logic                    i_fired,
    input logic                    i_seq_armed,
    input post_cfg_t               i_post_cfg
);

  localparam logic [11:0] HIGH_HOLE = 12'h100;
  localparam logic [PTR_W-1:0] PRE_HALF = PTR_W'(DEPTH / 2);
  localparam logic [PTR_W-1:0] PRE_LAST = PTR_W'(DEPTH - 1);
  // The trigger counts to N in 8 bits: the plan's N values.
  localparam logic [7:0] N_ONE = 8'd1;
  localparam logic [7:0] N_TWO = 8'd2;
  localparam logic [7:0] N_TOP = 8'd255;

  // Which reference the next delta counts from (doc/spec.rst, Timestamps).
  typedef enum logic [1:0] {
    REF_ARM  = 2'd0,
    REF_REC  = 2'd1,
    REF_WRAP = 2'd2
  } ref_e;

  // The register map as the specification lists it, for the ERR cases.
  function automatic logic reg_ro(input logic [11:0] byte_adr);
    return byte_adr inside {REG_ID, REG_CONFIG0, REG_CONFIG1, REG_STATUS, REG_STAT_CYCLES,
                            REG_STAT_VIOL_CYCLES, REG_STAT_VIOL_OR};
  endfunction

  function automatic logic reg_locked(input logic [11:0] byte_adr);
    return byte_adr inside {REG_TRIG_CTRL, REG_TRIG_ADDR_VAL, REG_TRIG_ADDR_MASK,
                            REG_TRIG_DATA_VAL, REG_TRIG_DATA_MASK, REG_TRIG_VIOL_MASK,
                            REG_PRE_DEPTH, REG_POST_COUNT, REG_LIMIT_AS, REG_LIMIT_CS,
                            REG_LIMIT_ST, REG_LIMIT_HOLD, REG_LIMIT_TIMEOUT, REG_SEQ_CTRL,
                            REG_TRIGA_CTRL, REG_TRIGA_ADDR_VAL, REG_TRIGA_ADDR_MASK,
                            REG_TRIGA_DATA_VAL, REG_TRIGA_DATA_MASK, REG_TRIGA_VIOL_MASK};
  endfunction

  function automatic logic reg_mapped(input logic [11:0] byte_adr);
    return reg_ro(byte_adr) || reg_locked(byte_adr) ||
        (byte_adr inside {REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE});
  endfunction

  // A comparator set of doc/spec.rst, Trigger, written from the text: it
  // tells a cycle-source firing from a violation-source one, and finds the
  // stage events. It reads some fields of the structs only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cycle_hit(input match_cfg_t cfg, input rec_t rec);
    logic addr_ok;
    logic data_ok;
    logic kind_ok;
    logic [7:0] lane_mask;
    addr_ok = ((rec.addr[ADDR_W-1:0] ^ cfg.aval[ADDR_W-1:0]) & cfg.amask[ADDR_W-1:0]) == '0;
    data_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_mask = cfg.dmask[8*lane+:8];
      if (lane_mask != '0) begin
        if (!rec.be[lane] || (((rec.data[8*lane+:8] ^ cfg.dval[8*lane+:8]) & lane_mask) != '0)) begin
          data_ok = 1'b0;
        end
      end
    end
    kind_ok = ((rec.kind == KIND_READ) && cfg.kind_rd) || ((rec.kind == KIND_WRITE) && cfg.kind_wr);
    return addr_ok && data_ok && kind_ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [11:0] req_byte;
  logic win_req;
  logic [6:0] win_index;
  logic [1:0] win_word;
  logic win_read_ok;
  logic win_wrapped;
  logic win_first;
  logic win_last;
  logic trig_write;
  logic history_full;
  logic cyc_marked;
  logic fire_cycle;
  logic fire_viol;
  logic fire_trip;
  logic fire_force;
  ref_e ts_ref_r;
  // Sequence mode: the stage events of the records the trigger took in the
  // previous clock, read from its output records, and the clocks since the
  // last stage-A event.
  logic fired_prev_r;
  logic armed_prev_r;
  logic [16:0] since_a_r;
  logic a_evt;
  logic b_evt;
  logic [PTR_W-1:0] post_room;
  // Power-on state is random: reset bins count only after the first reset
  // has been released (set apart from the clocked cover state below).
  logic reset_seen_r;
  initial reset_seen_r = 1'b0;
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  always_comb begin
    req_byte = {i_req_adr, 2'b00};
    win_req = req_byte >= WINDOW_BASE;
    win_index = req_byte[10:4];
    win_word = req_byte[3:2];
    win_read_ok = i_req_valid && !i_req_we && win_req && !i_req_err;
    // The slot is start + index modulo DEPTH: below the index once it wrapped.
    win_wrapped = i_ram_raddr < i_rd_index;
    win_first = win_index == '0;
    win_last = {1'b0, win_index} == 8'(i_held) - 8'd1;
    trig_write = i_ram_we && i_fifo_rec.mark && (i_state == CAP_PRE);
    history_full = i_held >= {1'b0, i_pre_depth};
    cyc_marked = i_src_valid[SRC_CYCLE] && i_src_rec[SRC_CYCLE].mark;
    fire_cycle = cyc_marked && i_trig_cfg.src_cycle &&
        cycle_hit(i_trig_cfg.match, i_src_rec[SRC_CYCLE]);
    fire_viol = cyc_marked && i_trig_cfg.src_viol &&
        ((i_src_rec[SRC_CYCLE].viol & i_trig_cfg.match.vmask) != '0);
    fire_trip = i_src_valid[SRC_TRIP] && i_src_rec[SRC_TRIP].mark;
    fire_force = i_src_valid[SRC_FORCE];
    a_evt = !fired_prev_r && ((i_src_valid[SRC_CYCLE] &&
        ((i_trig_cfg.stage_a.src_cycle && cycle_hit(i_trig_cfg.stage_a.match, i_src_rec[SRC_CYCLE]))
        || (i_trig_cfg.stage_a.src_viol &&
            ((i_src_rec[SRC_CYCLE].viol & i_trig_cfg.stage_a.match.vmask) != '0)))) ||
        (i_src_valid[SRC_TRIP] && i_trig_cfg.stage_a.src_trip));
    b_evt = !fired_prev_r &&
        ((i_src_valid[SRC_CYCLE] &&
          ((i_trig_cfg.src_cycle && cycle_hit(i_trig_cfg.match, i_src_rec[SRC_CYCLE])) || (
           i_trig_cfg.src_viol && ((i_src_rec[SRC_CYCLE].viol & i_trig_cfg.match.vmask) != '0)))) ||
         (i_src_valid[SRC_TRIP] && i_trig_cfg.src_trip));
    post_room = PRE_LAST - i_pre_depth;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_arm) begin
      fired_prev_r <= 1'b0;
      armed_prev_r <= 1'b0;
      since_a_r    <= '0;
    end else begin
      fired_prev_r <= i_fired;
      armed_prev_r <= i_seq_armed;
      if (a_evt) begin
        since_a_r <= 17'd1;
      end else if (since_a_r != '1 && since_a_r != '0) begin
        since_a_r <= since_a_r + 17'd1;
      end
    end
    if (!i_rst_n || i_arm) begin
      ts_ref_r <= REF_ARM;
    end else if (i_slot_valid[SLOT_TS_WRAP]) begin
      ts_ref_r <= REF_WRAP;
    end else if (i_slot_valid[SRC_N-1:0] != '0) begin
      ts_ref_r <= REF_REC;
    end
  end

  // Each record kind written to the buffer.
  c_written_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && (i_fifo_rec.kind == KIND_READ));
  c_written_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && (i_fifo_rec.kind == KIND_WRITE));
  c_written_trip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && (i_fifo_rec.kind == KIND_TRIP));
  c_written_force :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && (i_fifo_rec.kind == KIND_FORCE));
  c_written_ts_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && (i_fifo_rec.kind == KIND_TS_WRAP));
  c_written_cs_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && (i_fifo_rec.kind == KIND_CS_ONLY));

  // Each violation bit in a written cycle record.
  c_viol_short_as :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && i_fifo_rec.viol[VB_SHORT_AS]);
  c_viol_short_cs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && i_fifo_rec.viol[VB_SHORT_CS]);
  c_viol_short_st :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && i_fifo_rec.viol[VB_SHORT_ST]);
  c_viol_short_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && i_fifo_rec.viol[VB_SHORT_HOLD]);
  c_viol_no_cs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && i_fifo_rec.viol[VB_NO_CS]);
  c_viol_rw_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && i_fifo_rec.viol[VB_RW_BOTH]);
  c_viol_cs_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && i_fifo_rec.viol[VB_CS_LOST]);
  c_viol_lane_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && i_fifo_rec.viol[VB_LANE_MISMATCH]);
  c_viol_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_we && i_fifo_rec.viol[VB_TIMEOUT]);

  // Each capture state, ARM in each state and reset in each state.
  c_state_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == CAP_IDLE);
  c_state_pre :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == CAP_PRE);
  c_state_post :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == CAP_POST);
  c_state_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == CAP_DONE);
  c_state_stopped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_state == CAP_STOPPED);
  c_arm_in_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arm && (i_state == CAP_IDLE));
  c_arm_in_pre :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arm && (i_state == CAP_PRE));
  c_arm_in_post :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arm && (i_state == CAP_POST));
  c_arm_in_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arm && (i_state == CAP_DONE));
  c_arm_in_stopped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arm && (i_state == CAP_STOPPED));
  c_reset_in_idle :
  cover property (@(posedge i_clk) reset_seen_r && !i_rst_n && (i_state == CAP_IDLE));
  c_reset_in_pre :
  cover property (@(posedge i_clk) reset_seen_r && !i_rst_n && (i_state == CAP_PRE));
  c_reset_in_post :
  cover property (@(posedge i_clk) reset_seen_r && !i_rst_n && (i_state == CAP_POST));
  c_reset_in_done :
  cover property (@(posedge i_clk) reset_seen_r && !i_rst_n && (i_state == CAP_DONE));
  c_reset_in_stopped :
  cover property (@(posedge i_clk) reset_seen_r && !i_rst_n && (i_state == CAP_STOPPED));

  // Capture transitions.
  c_idle_to_pre :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_state == CAP_IDLE) ##1 (i_state == CAP_PRE));
  c_pre_to_post :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_state == CAP_PRE) ##1 (i_state == CAP_POST));
  c_pre_to_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_state == CAP_PRE) ##1 (i_state == CAP_DONE));
  c_post_to_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_state == CAP_POST) ##1 (i_state == CAP_DONE));
  c_stop_in_pre :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop && (i_state == CAP_PRE) ##1 (i_state == CAP_STOPPED));
  c_stop_in_post :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop && (i_state == CAP_POST) ##1 (i_state == CAP_STOPPED));

  // Each trigger source firing, at N = 1, 2 and 255.
  c_fire_cycle_n1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fire_cycle && (i_trig_cfg.count == N_ONE));
  c_fire_cycle_n2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fire_cycle && (i_trig_cfg.count == N_TWO));
  c_fire_cycle_n255 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fire_cycle && (i_trig_cfg.count == N_TOP));
  c_fire_viol_n1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fire_viol && (i_trig_cfg.count == N_ONE));
  c_fire_viol_n2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fire_viol && (i_trig_cfg.count == N_TWO));
  c_fire_viol_n255 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fire_viol && (i_trig_cfg.count == N_TOP));
  c_fire_trip_n1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fire_trip && (i_trig_cfg.count == N_ONE));
  c_fire_trip_n2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fire_trip && (i_trig_cfg.count == N_TWO));
  c_fire_trip_n255 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fire_trip && (i_trig_cfg.count == N_TOP));
  c_fire_force_n1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fire_force && (i_trig_cfg.count == N_ONE));
  c_fire_force_n2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fire_force && (i_trig_cfg.count == N_TWO));
  c_fire_force_n255 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    fire_force && (i_trig_cfg.count == N_TOP));

  // PRE_DEPTH 0, 1, DEPTH/2 and DEPTH-1 at the trigger write, with the full
  // history before it and with fewer records (for 0: none at all).
  c_pre0_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write && (i_pre_depth == '0) && (i_held != '0));
  c_pre0_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write && (i_pre_depth == '0) && (i_held == '0));
  c_pre1_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write && (i_pre_depth == PTR_W'(1)) && history_full);
  c_pre1_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write && (i_pre_depth == PTR_W'(1)) && !history_full);
  c_pre_half_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write && (i_pre_depth == PRE_HALF) && history_full);
  c_pre_half_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write && (i_pre_depth == PRE_HALF) && !history_full);
  c_pre_last_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write && (i_pre_depth == PRE_LAST) && history_full);
  c_pre_last_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write && (i_pre_depth == PRE_LAST) && !history_full);

  // Record FIFO occupancy 0 to 3 while capturing.
  c_fifo_level_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_capturing && (i_fifo_level == 3'd0));
  c_fifo_level_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_capturing && (i_fifo_level == 3'd1));
  c_fifo_level_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_capturing && (i_fifo_level == 3'd2));
  c_fifo_level_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_capturing && (i_fifo_level == 3'd3));

  // TS_WRAP counted from a record, and from ARM with no record since.
  c_wrap_after_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_valid[SLOT_TS_WRAP] && (ts_ref_r == REF_REC));
  c_wrap_after_arm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_valid[SLOT_TS_WRAP] && (ts_ref_r == REF_ARM));

  // Window reads of each word at index 0, at held-1, and at held-1 on a slot
  // past the end of the buffer (the held records wrap).
  c_win_word0_index0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) win_read_ok && (win_word == 2'd0) && win_first);
  c_win_word0_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) win_read_ok && (win_word == 2'd0) && win_last);
  c_win_word0_last_wrapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) win_read_ok && (win_word == 2'd0) && win_last && win_wrapped);
  c_win_word1_index0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) win_read_ok && (win_word == 2'd1) && win_first);
  c_win_word1_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) win_read_ok && (win_word == 2'd1) && win_last);
  c_win_word1_last_wrapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) win_read_ok && (win_word == 2'd1) && win_last && win_wrapped);
  c_win_word2_index0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) win_read_ok && (win_word == 2'd2) && win_first);
  c_win_word2_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) win_read_ok && (win_word == 2'd2) && win_last);
  c_win_word2_last_wrapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) win_read_ok && (win_word == 2'd2) && win_last && win_wrapped);
  c_win_word3_index0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) win_read_ok && (win_word == 2'd3) && win_first);
  c_win_word3_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) win_read_ok && (win_word == 2'd3) && win_last);
  c_win_word3_last_wrapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) win_read_ok && (win_word == 2'd3) && win_last && win_wrapped);

  // Each ERR case of doc/spec.rst, Wishbone slave.
  c_err_unmapped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_err && (req_byte < HIGH_HOLE) && !reg_mapped(
      req_byte
  ));
  c_err_high_hole :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_err && (req_byte >= HIGH_HOLE) && !win_req);
  c_err_ro_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_req_err && i_req_we && reg_ro(
      req_byte
  ));
  c_err_win_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_req_err && i_req_we && win_req);
  c_err_locked_capturing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_req_err && i_req_we && reg_locked(
      req_byte
  ) && i_capturing);
  c_err_locked_arm_clock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_req_err && i_req_we && reg_locked(
      req_byte
  ) && i_arm && !i_capturing);
  c_err_win_capturing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_err && !i_req_we && win_req && i_capturing);
  c_err_win_beyond :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_err && !i_req_we && win_req && !i_capturing && ({1'b0, win_index} >= 8'(i_held)));

  // Each interrupt source reaching o_irq (IRQ_STATUS one clock after the
  // event pulse, o_irq one after that).
  c_irq_triggered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_trig ##2 (i_irq && !$past(i_irq)));
  c_irq_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_done ##2 (i_irq && !$past(i_irq)));

  // One- and two-clock trip pulses as the pin shows them at the clock edges.
  c_trip_1clk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip ##1 i_trip ##1 !i_trip);
  c_trip_2clk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trip ##1 i_trip ##1 i_trip ##1 !i_trip);

  // Sequence mode off and on, firing; the window opened, restarted by a
  // stage-A event, expired; a stage-B event exactly WINDOW clocks after the
  // stage-A event (counted) and one clock later (not); firing with WINDOW 0.
  c_seq_off_fire :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trig && !fire_force && !i_trig_cfg.seq_en);
  c_seq_on_fire :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trig && !fire_force && i_trig_cfg.seq_en);
  c_seq_window0_fire :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trig && !fire_force && i_trig_cfg.seq_en && (i_trig_cfg.window == '0));
  c_seq_window_opened :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_seq_armed && !armed_prev_r);
  c_seq_window_restarted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trig_cfg.seq_en && a_evt && armed_prev_r);
  c_seq_window_expired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trig_cfg.seq_en && (i_trig_cfg.window != '0) && armed_prev_r && !i_seq_armed &&
    i_capturing && !i_arm && !i_fired);
  c_seq_b_at_window_edge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trig_cfg.seq_en && (i_trig_cfg.window != '0) && b_evt && !a_evt && armed_prev_r &&
    (since_a_r == {1'b0, i_trig_cfg.window}));
  c_seq_b_past_window_edge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trig_cfg.seq_en && (i_trig_cfg.window != '0) && b_evt && !a_evt &&
    (since_a_r == {1'b0, i_trig_cfg.window} + 17'd1));

  // Post-trigger stop count at the trigger write: disabled, 0, 1, between 1
  // and the room left, above the room.
  c_post_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) trig_write && !i_post_cfg.en);
  c_post_count0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write && i_post_cfg.en && (i_post_cfg.count == 8'd0));
  c_post_count1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write && i_post_cfg.en && (i_post_cfg.count == 8'd1));
  c_post_count_mid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write && i_post_cfg.en && (i_post_cfg.count > 8'd1) && (i_post_cfg.count < 8'(post_room)));
  c_post_count_above_room :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_write && i_post_cfg.en && (i_post_cfg.count > 8'(post_room)));

  // The trigger output is part of the o_trig bins through the marks above.
  // Record fields and inputs no bin looks at.
  logic unused_cover;
  assign unused_cover = ^{i_trig, i_force, i_trip_evt, i_fifo_rec.addr, i_fifo_rec.data,
                          i_fifo_rec.delta, i_fifo_rec.be};

endmodule

bind ribbon_trace rt_top_cover #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W),
    .DEPTH (DEPTH)
) u_top_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_trip      (i_trip),
    .i_trip_evt  (trip_evt),
    .i_irq       (o_irq),
    .i_trig      (o_trig),
    .i_arm       (cmd_arm),
    .i_stop      (cmd_stop),
    .i_force     (cmd_force),
    .i_trig_cfg  (trig_cfg),
    .i_pre_depth (pre_depth),
    .i_src_valid (src_valid),
    .i_src_rec   (src_rec),
    .i_slot_valid(slot_valid),
    .i_fifo_level(fifo_level),
    .i_ram_we    (ram_we),
    .i_fifo_rec  (fifo_rec),
    .i_state     (cap_state),
    .i_capturing (capturing),
    .i_held      (held),
    .i_evt_trig  (evt_trig),
    .i_evt_done  (evt_done),
    .i_req_valid (req_valid),
    .i_req_we    (req_we),
    .i_req_adr   (req_adr),
    .i_req_err   (req_err),
    .i_rd_index  (rd_index),
    .i_ram_raddr (ram_raddr),
    .i_fired     (trig_fired),
    .i_seq_armed (seq_armed),
    .i_post_cfg  (post_cfg)
);
