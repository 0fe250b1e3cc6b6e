// Top-level bench of ribbon_trace: register map and record view taken from
// doc/spec.rst, the host cycle (the shared host model's cycle with the
// target's wait states), the ready model and the clock-exact reference model.
package rt_top_pkg;
  /* verilator tracing_off */
  import hbus_host_pkg::*;

  // Register byte offsets (doc/spec.rst, Registers).
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CONFIG0 = 12'h004;
  localparam logic [11:0] A_CONFIG1 = 12'h008;
  localparam logic [11:0] A_CTRL = 12'h010;
  localparam logic [11:0] A_STATUS = 12'h014;
  localparam logic [11:0] A_IRQ_STATUS = 12'h018;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] A_TRIG_CTRL = 12'h020;
  localparam logic [11:0] A_TRIG_ADDR_VAL = 12'h024;
  localparam logic [11:0] A_TRIG_ADDR_MASK = 12'h028;
  localparam logic [11:0] A_TRIG_DATA_VAL = 12'h02C;
  localparam logic [11:0] A_TRIG_DATA_MASK = 12'h030;
  localparam logic [11:0] A_TRIG_VIOL_MASK = 12'h034;
  localparam logic [11:0] A_PRE_DEPTH = 12'h038;
  localparam logic [11:0] A_POST_COUNT = 12'h03C;
  localparam logic [11:0] A_LIMIT_AS = 12'h040;
  localparam logic [11:0] A_LIMIT_CS = 12'h044;
  localparam logic [11:0] A_LIMIT_ST = 12'h048;
  localparam logic [11:0] A_LIMIT_HOLD = 12'h04C;
  localparam logic [11:0] A_LIMIT_TIMEOUT = 12'h050;
  localparam logic [11:0] A_STAT_CYCLES = 12'h060;
  localparam logic [11:0] A_STAT_VIOL_CYCLES = 12'h064;
  localparam logic [11:0] A_STAT_VIOL_OR = 12'h068;
  localparam logic [11:0] A_SEQ_CTRL = 12'h070;
  localparam logic [11:0] A_TRIGA_CTRL = 12'h074;
  localparam logic [11:0] A_TRIGA_ADDR_VAL = 12'h078;
  localparam logic [11:0] A_TRIGA_ADDR_MASK = 12'h07C;
  localparam logic [11:0] A_TRIGA_DATA_VAL = 12'h080;
  localparam logic [11:0] A_TRIGA_DATA_MASK = 12'h084;
  localparam logic [11:0] A_TRIGA_VIOL_MASK = 12'h088;
  localparam logic [11:0] A_WINDOW = 12'h800;
  localparam logic [11:0] A_REG_END = 12'h100;

  localparam logic [31:0] ID_VALUE = 32'h5254_0200;  // "RT", release 2.0
  localparam int unsigned FIFO_ENTRIES = 4;
  localparam int unsigned WCNT_FLOOR = 7;

  // CTRL bits and the TRIG_CTRL layout.
  localparam logic [31:0] CTRL_ARM = 32'h1;
  localparam logic [31:0] CTRL_STOP = 32'h2;
  localparam logic [31:0] CTRL_FORCE = 32'h4;
  localparam logic [31:0] TC_SRC_CYCLE = 32'h01;
  localparam logic [31:0] TC_SRC_VIOL = 32'h02;
  localparam logic [31:0] TC_SRC_TRIP = 32'h04;
  localparam logic [31:0] TC_KIND_RD = 32'h10;
  localparam logic [31:0] TC_KIND_WR = 32'h20;
  localparam int unsigned TC_COUNT_LSB = 8;
  localparam logic [31:0] TC_FIELDS = 32'h0000_FF37;
  localparam logic [31:0] TC_RESET = 32'h0000_0130;
  // Stage A (TRIGA_CTRL), SEQ_CTRL, POST_COUNT and STATUS.SEQ_ARMED.
  localparam logic [31:0] TA_FIELDS = 32'h0000_0037;
  localparam logic [31:0] TA_RESET = 32'h0000_0030;
  localparam logic [31:0] SEQ_EN = 32'h1;
  localparam int unsigned SEQ_WINDOW_LSB = 16;
  localparam logic [31:0] SEQ_FIELDS = 32'hFFFF_0001;
  localparam logic [31:0] POST_EN = 32'h1;
  localparam int unsigned POST_COUNT_LSB = 8;
  localparam logic [31:0] POST_FIELDS = 32'h0000_FF01;
  localparam int unsigned ST_SEQ_ARMED = 24;
  localparam logic [31:0] IRQ_TRIGGERED = 32'h1;
  localparam logic [31:0] IRQ_DONE = 32'h2;

  // Record kinds.
  localparam logic [2:0] K_READ = 3'd0;
  localparam logic [2:0] K_WRITE = 3'd1;
  localparam logic [2:0] K_TRIP = 3'd2;
  localparam logic [2:0] K_FORCE = 3'd3;
  localparam logic [2:0] K_TS_WRAP = 3'd4;
  localparam logic [2:0] K_CS_ONLY = 3'd5;

  // Violation bits.
  localparam int unsigned V_SHORT_AS = 0;
  localparam int unsigned V_SHORT_CS = 1;
  localparam int unsigned V_SHORT_ST = 2;
  localparam int unsigned V_SHORT_HOLD = 3;
  localparam int unsigned V_NO_CS = 4;
  localparam int unsigned V_RW_BOTH = 5;
  localparam int unsigned V_CS_LOST = 6;
  localparam int unsigned V_LANE_MISMATCH = 7;
  localparam int unsigned V_TIMEOUT = 8;
  localparam int unsigned VIOL_BITS = 9;

  // Capture states as read in STATUS.
  localparam logic [2:0] S_IDLE = 3'd0;
  localparam logic [2:0] S_PRE = 3'd1;
  localparam logic [2:0] S_POST = 3'd2;
  localparam logic [2:0] S_DONE = 3'd3;
  localparam logic [2:0] S_STOPPED = 3'd4;

  // Decoder states of the phase model.
  localparam int unsigned D_IDLE = 0;
  localparam int unsigned D_CS_SETUP = 1;
  localparam int unsigned D_STROBE = 2;
  localparam int unsigned D_HOLD = 3;
  localparam int unsigned D_RESYNC = 4;

  // A record in the readout view, every field at its widest.
  typedef struct packed {
    logic [2:0]  kind;
    logic        mark;
    logic [3:0]  be;
    logic [15:0] addr;
    logic [31:0] data;
    logic [8:0]  viol;
    logic [23:0] delta;
  } trec_t;

  function automatic string kind_name(logic [2:0] kind);
    case (kind)
      K_READ: return "READ";
      K_WRITE: return "WRITE";
      K_TRIP: return "TRIP";
      K_FORCE: return "FORCE";
      K_TS_WRAP: return "TS_WRAP";
      K_CS_ONLY: return "CS_ONLY";
      default: return "RESERVED";
    endcase
  endfunction

  function automatic string rec_str(trec_t rec);
    return $sformatf(
        "%s%s be=%h addr=%h data=%h viol=%03h delta=%0d",
        kind_name(
            rec.kind
        ),
        rec.mark ? "*" : "",
        rec.be,
        rec.addr,
        rec.data,
        rec.viol,
        rec.delta
    );
  endfunction

  // The four window words of a record (doc/spec.rst, Records).
  function automatic logic [31:0] rec_word(trec_t rec, int unsigned word);
    case (word)
      0: return rec.data;
      1: return {rec.mark, 4'd0, rec.kind, 4'd0, rec.be, rec.addr};
      2: return {8'd0, rec.delta};
      default: return {23'd0, rec.viol};
    endcase
  endfunction

  function automatic trec_t rec_from_words(logic [31:0] w0, logic [31:0] w1, logic [31:0] w2,
                                           logic [31:0] w3);
    trec_t rec;
    rec.data = w0;
    rec.addr = w1[15:0];
    rec.be = w1[19:16];
    rec.kind = w1[26:24];
    rec.mark = w1[31];
    rec.delta = w2[23:0];
    rec.viol = w3[8:0];
    return rec;
  endfunction

  // One host-bus cycle of the shared host model, with the target's wait
  // states for its strobe (the ready driver of the bench plays them).
  class host_cycle extends hbus_cycle;
    int unsigned wait_w;  // ready high for the first wait_w strobe clocks

    function new();
      super.new();
      wait_w = 0;
    endfunction

    virtual function string sprint();
      return $sformatf("%s wait=%0d", super.sprint(), wait_w);
    endfunction
  endclass

  // Ready model of the target: wait states at the start of each strobe.
  class ready_model;
    int unsigned wait_w;
    function new();
      wait_w = 0;
    endfunction
    function void set_cycle(int unsigned waits);
      wait_w = waits;
    endfunction
    // rdy_n for strobe clock n of the cycle, counted from 0.
    function bit rdy_n(int unsigned n);
      return n < wait_w;
    endfunction
  endclass

  // What the model takes each clock: the pins and reset at the next edge and
  // the Wishbone master signals of the current clock.
  typedef struct {
    bit          rst_n;
    bit          cs_n;
    bit          rd_n;
    logic [3:0]  wr_n;
    bit          rdy_n;
    logic [15:0] addr;
    logic [31:0] data;
    bit          trip;
    bit          cyc;
    bit          stb;
    bit          we;
    logic [9:0]  adr;
    logic [3:0]  sel;
    logic [31:0] dat;
  } step_in_t;

  // Accumulated phase counts of the cycle being decoded.
  typedef struct {
    int unsigned t_as;
    int unsigned t_cs;
    int unsigned t_st;
    int unsigned t_wait;
    int unsigned wait_run;
    int unsigned cur_run;
    int unsigned t_hold;
    int unsigned lane_cnt[4];
    bit          any_wr;
    bit          any_rd;
    logic [3:0]  be;
    logic [15:0] addr;
    logic [31:0] data;
    bit          no_cs;
    bit          rw_both;
    bit          cs_lost;
    bit          first_cs;
    bit          timeout;
  } dacc_t;

  // Clock-exact reference model of ribbon_trace, written from doc/spec.rst.
  // step() is called once a clock: it produces the expected outputs of the
  // current clock (out_*) and advances every stage to the next clock.
  class top_model #(
      int unsigned DATA_W = 16,
      int unsigned ADDR_W = 4,
      int unsigned DEPTH  = 64,
      int unsigned TS_W   = 16,
      int unsigned TCNT_W = 8
  );
    localparam int unsigned LANES = DATA_W / 8;
    localparam int unsigned PTR_W = $clog2(DEPTH);
    localparam int unsigned WCNT_W = (TCNT_W > WCNT_FLOOR) ? TCNT_W : WCNT_FLOOR;
    localparam int unsigned TMAX = (1 << TCNT_W) - 1;
    localparam int unsigned WMAX = (1 << WCNT_W) - 1;
    localparam int unsigned TSMAX = (1 << TS_W) - 1;
    localparam logic [31:0] DMASK = (DATA_W == 32) ? 32'hFFFF_FFFF : ((32'h1 << DATA_W) - 1);
    localparam logic [15:0] AMASK = (ADDR_W == 16) ? 16'hFFFF : ((16'h1 << ADDR_W) - 1);
    localparam logic [3:0] LMASK = (4'h1 << LANES) - 1;
    localparam logic [31:0] TMASK32 = (32'h1 << TCNT_W) - 1;
    localparam logic [31:0] WMASK32 = (32'h1 << WCNT_W) - 1;
    localparam logic [31:0] PMASK32 = (32'h1 << PTR_W) - 1;

    bit valid;  // a reset has been seen: the state is known
    longint unsigned clk;  // the clock the state describes
    int unsigned errors;

    // Front end: sample of this clock, the previous one, and the trip path.
    bit s_cs;
    bit s_rd;
    bit s_wait;
    logic [3:0] s_wr;
    logic [15:0] s_addr;
    logic [31:0] s_data;
    bit p_cs;
    logic [15:0] p_addr;
    bit tr_f1;
    bit tr_f2;
    bit tr_f2d;
    bit tr_evt;
    bit tr_q1;
    bit tr_q2;

    // Decoder, checker.
    int unsigned dstate;
    int unsigned as_run;  // as_run of the previous sample
    dacc_t acc;
    bit desc_valid;
    dacc_t desc;
    bit ck_valid;
    trec_t ck_rec;

    // Trigger and stamper.
    bit fired;
    int unsigned ev_count;
    // Sequencer: a stage-A event seen (window open unless it expired) and
    // the trigger-stage clock of the last one.
    bit seq_open;
    longint unsigned seq_t_a;
    bit src_valid[3];
    trec_t src_rec[3];
    bit trig_r;
    int unsigned ts;

    // FIFO and capture control.
    trec_t fifo[$];
    logic [2:0] cstate;
    int unsigned wr_ptr;
    int unsigned written;
    int unsigned held;
    int unsigned start_ptr;
    int unsigned trig_index;
    int unsigned post_cnt;
    bit triggered;
    // Event pulses of the capture control, high in the first clock STATUS
    // shows the event; IRQ_STATUS takes them one clock later.
    bit evt_trig_p;
    bit evt_done_p;
    trec_t buffer[DEPTH];

    // Registers.
    logic [1:0] irq_st;
    logic [1:0] irq_en;
    bit irq_r;
    logic [31:0] trig_ctrl;
    logic [31:0] aval;
    logic [31:0] amask;
    logic [31:0] dval;
    logic [31:0] dmask;
    logic [31:0] vmask;
    logic [31:0] pre_depth;
    logic [31:0] post_count;
    logic [31:0] seq_ctrl;
    logic [31:0] ta_ctrl;
    logic [31:0] ta_aval;
    logic [31:0] ta_amask;
    logic [31:0] ta_dval;
    logic [31:0] ta_dmask;
    logic [31:0] ta_vmask;
    logic [31:0] l_as;
    logic [31:0] l_cs;
    logic [31:0] l_st;
    logic [31:0] l_hold;
    logic [31:0] l_to;
    logic [31:0] stat_cycles;
    logic [31:0] stat_viol;
    logic [31:0] stat_or;
    bit arm_p;
    bit stop_p;
    bit force_p;

    // Wishbone request of the previous clock and its decided response.
    bit req_pend;
    bit req_we;
    logic [9:0] req_adr;
    logic [3:0] req_sel;
    logic [31:0] req_dat;
    bit req_err;
    logic [31:0] req_rdata;
    logic [31:0] req_mask;

    // Expected outputs of the clock just stepped.
    bit out_trig;
    bit out_irq;
    bit out_resp;
    bit out_ack;
    bit out_err;
    logic [31:0] out_rdata;
    logic [31:0] out_mask;
    bit out_we;
    logic [2:0] out_state;
    bit out_capturing;

    // Bookkeeping for the tests.
    longint unsigned arm_clk;  // the ARM pulse clock a of the last arm
    longint unsigned force_clk;  // the clock of the last FORCE pulse
    longint unsigned stop_clk;  // the clock of the last STOP pulse
    longint unsigned n_records_written;
    int unsigned fifo_peak;
    int unsigned cov_kind[8];  // records written, by kind
    int unsigned cov_mark[8];  // marked records written, by kind
    int unsigned cov_viol[VIOL_BITS];  // written cycle records with each flag
    int unsigned n_descs;
    // ARM boundaries seen: a record at the trigger stage in the ARM clock
    // (dropped) and in the clock after it (kept), records flushed at ARM, and
    // an ARM clock that would otherwise have made a TS_WRAP marker.
    int unsigned cov_arm_stage;
    int unsigned cov_arm_next;
    int unsigned cov_arm_flush;
    int unsigned cov_arm_wrap;
    // Sequencer events: stage-A arms, B events counted in a window, B events
    // outside one, expiries, a trip B after an A cycle record of its clock.
    int unsigned cov_seq_arm;
    int unsigned cov_seq_b_in;
    int unsigned cov_seq_b_out;
    int unsigned cov_seq_expire;
    int unsigned cov_seq_same_clock;
    int unsigned cov_post_short;  // captures ended by the post count before the room ran out
    // Locked register writes decided in an ARM pulse clock with capturing low
    // (refused by the ARM clock alone) and while capturing.
    int unsigned cov_lock_arm_clock;
    int unsigned cov_lock_capturing;
    bit arm_prev;  // the previous clock was an ARM clock
    bit rst_sample;  // the sample of this clock was taken in reset

    function new();
      valid = 1'b0;
      clk = 1;
      arm_clk = 0;
      force_clk = 0;
      stop_clk = 0;
      n_records_written = 0;

      errors = 0;
      fifo_peak = 0;
      n_descs = 0;
      cov_arm_stage = 0;
      cov_arm_next = 0;
      cov_arm_flush = 0;
      cov_arm_wrap = 0;
      cov_seq_arm = 0;
      cov_seq_b_in = 0;
      cov_seq_b_out = 0;
      cov_seq_expire = 0;
      cov_seq_same_clock = 0;
      cov_post_short = 0;
      cov_lock_arm_clock = 0;
      cov_lock_capturing = 0;
      arm_prev = 1'b0;
      reset_state();
      valid = 1'b0;
    endfunction

    function bit capturing();
      return cstate == S_PRE || cstate == S_POST;
    endfunction

    function int unsigned sat(int unsigned value, int unsigned limit);
      return (value > limit) ? limit : value;
    endfunction

    // Records held as STATUS reports them.
    function int unsigned status_held();
      case (cstate)
        S_IDLE:  return 0;
        S_PRE:   return (written < DEPTH) ? written : DEPTH;
        default: return held;
      endcase
    endfunction

    function int unsigned seq_window();
      return int'(seq_ctrl[SEQ_WINDOW_LSB+:16]);
    endfunction

    // STATUS.SEQ_ARMED in this clock: the window is open from the clock
    // after the A event to t_a + W, and closed whenever the trigger stage
    // takes no events (outside capture, the ARM clock, after the trigger).
    function bit seq_armed();
      return (seq_ctrl & SEQ_EN) != 0 && capturing() && !arm_p && !fired && seq_open &&
          (seq_window() == 0 || clk <= seq_t_a + seq_window());
    endfunction

    function logic [31:0] status_word();
      return {7'd0, seq_armed(), 8'(trig_index), 8'(status_held()), 4'd0, triggered, cstate};
    endfunction

    // Expected records held, oldest first.
    function void held_records(ref trec_t recs[$]);
      int unsigned count = status_held();
      recs.delete();
      for (int unsigned i = 0; i < count; i++) recs.push_back(buffer[(start_ptr+i)%DEPTH]);
    endfunction

    function void reset_state();
      valid = 1'b1;
      s_cs = 1'b0;
      s_rd = 1'b0;
      s_wait = 1'b0;
      s_wr = '0;
      tr_f1 = 1'b0;
      tr_f2 = 1'b0;
      tr_f2d = 1'b0;
      tr_evt = 1'b0;
      tr_q1 = 1'b0;
      tr_q2 = 1'b0;
      dstate = D_IDLE;
      as_run = 0;
      rst_sample = 1'b1;
      p_cs = 1'b0;
      desc_valid = 1'b0;
      ck_valid = 1'b0;
      fired = 1'b0;
      ev_count = 0;
      seq_open = 1'b0;
      seq_t_a = 0;
      foreach (src_valid[i]) src_valid[i] = 1'b0;
      trig_r = 1'b0;
      ts = 1;
      fifo.delete();
      cstate = S_IDLE;
      wr_ptr = 0;
      written = 0;
      held = 0;
      start_ptr = 0;
      trig_index = 0;
      post_cnt = 0;
      triggered = 1'b0;
      evt_trig_p = 1'b0;
      evt_done_p = 1'b0;
      irq_st = '0;
      irq_en = '0;
      irq_r = 1'b0;
      trig_ctrl = TC_RESET;
      aval = '0;
      amask = '0;
      dval = '0;
      dmask = '0;
      vmask = 32'h1FF;
      pre_depth = '0;
      post_count = '0;
      seq_ctrl = '0;
      ta_ctrl = TA_RESET;
      ta_aval = '0;
      ta_amask = '0;
      ta_dval = '0;
      ta_dmask = '0;
      ta_vmask = 32'h1FF;
      l_as = 1;
      l_cs = 1;
      l_st = 3;
      l_hold = 1;
      l_to = 64;
      stat_cycles = '0;
      stat_viol = '0;
      stat_or = '0;
      arm_p = 1'b0;
      stop_p = 1'b0;
      force_p = 1'b0;
      arm_prev = 1'b0;
      req_pend = 1'b0;
    endfunction

    // ------------------------------------------------------------ registers
    // The registers whose writes are refused while capturing and in the ARM
    // pulse clock (specification, Wishbone slave).
    static function bit locked_reg(logic [11:0] byte_adr);
      return byte_adr inside {A_TRIG_CTRL, A_TRIG_ADDR_VAL, A_TRIG_ADDR_MASK, A_TRIG_DATA_VAL,
                              A_TRIG_DATA_MASK, A_TRIG_VIOL_MASK, A_PRE_DEPTH, A_POST_COUNT,
                              A_LIMIT_AS, A_LIMIT_CS, A_LIMIT_ST, A_LIMIT_HOLD, A_LIMIT_TIMEOUT,
                              A_SEQ_CTRL, A_TRIGA_CTRL, A_TRIGA_ADDR_VAL, A_TRIGA_ADDR_MASK,
                              A_TRIGA_DATA_VAL, A_TRIGA_DATA_MASK, A_TRIGA_VIOL_MASK};
    endfunction

    // Response and read data of a request seen in this clock.
    function void decide(bit we, logic [9:0] adr, output bit err, output logic [31:0] rdata);
      logic [11:0] byte_adr = {adr, 2'b00};
      err   = 1'b0;
      rdata = '0;
      if (byte_adr >= A_WINDOW) begin
        int unsigned index = (byte_adr - A_WINDOW) >> 4;
        int unsigned word = (byte_adr >> 2) & 3;
        if (we || capturing() || index >= status_held()) err = 1'b1;
        else rdata = rec_word(buffer[(start_ptr+index)%DEPTH], word);
      end else begin
        case (byte_adr)
          A_ID: rdata = ID_VALUE;
          A_CONFIG0: rdata = {8'(TS_W), 8'(ADDR_W), 8'(DATA_W), 8'(DEPTH)};
          A_CONFIG1: rdata = {8'd0, 8'(FIFO_ENTRIES), 8'(WCNT_W), 8'(TCNT_W)};
          A_CTRL: rdata = '0;
          A_STATUS: rdata = status_word();
          A_IRQ_STATUS: rdata = {30'd0, irq_st};
          A_IRQ_ENABLE: rdata = {30'd0, irq_en};
          A_TRIG_CTRL: rdata = trig_ctrl;
          A_TRIG_ADDR_VAL: rdata = aval;
          A_TRIG_ADDR_MASK: rdata = amask;
          A_TRIG_DATA_VAL: rdata = dval;
          A_TRIG_DATA_MASK: rdata = dmask;
          A_TRIG_VIOL_MASK: rdata = vmask;
          A_PRE_DEPTH: rdata = pre_depth;
          A_POST_COUNT: rdata = post_count;
          A_SEQ_CTRL: rdata = seq_ctrl;
          A_TRIGA_CTRL: rdata = ta_ctrl;
          A_TRIGA_ADDR_VAL: rdata = ta_aval;
          A_TRIGA_ADDR_MASK: rdata = ta_amask;
          A_TRIGA_DATA_VAL: rdata = ta_dval;
          A_TRIGA_DATA_MASK: rdata = ta_dmask;
          A_TRIGA_VIOL_MASK: rdata = ta_vmask;
          A_LIMIT_AS: rdata = l_as;
          A_LIMIT_CS: rdata = l_cs;
          A_LIMIT_ST: rdata = l_st;
          A_LIMIT_HOLD: rdata = l_hold;
          A_LIMIT_TIMEOUT: rdata = l_to;
          A_STAT_CYCLES: rdata = stat_cycles;
          A_STAT_VIOL_CYCLES: rdata = stat_viol;
          A_STAT_VIOL_OR: rdata = stat_or;
          default: err = 1'b1;
        endcase
        if (we) begin
          if (locked_reg(byte_adr)) begin
            // refused while capturing and in the ARM pulse clock, where it
            // would commit in the first capturing clock
            if (capturing() || arm_p) err = 1'b1;
          end else if (!(byte_adr inside {A_CTRL, A_IRQ_STATUS, A_IRQ_ENABLE})) begin
            err = 1'b1;
          end
        end
        if (err) rdata = '0;
        if (we) rdata = '0;
      end
    endfunction

    static function logic [31:0] merge(logic [31:0] old, logic [31:0] value, logic [3:0] sel,
                                       logic [31:0] fields);
      logic [31:0] bytes;
      for (int i = 0; i < 4; i++) bytes[8*i+:8] = {8{sel[i]}};
      return ((old & ~bytes) | (value & bytes)) & fields;
    endfunction

    // A write at the end of its ACK clock. Returns the IRQ_STATUS bits cleared.
    function logic [1:0] commit(logic [9:0] adr, logic [3:0] sel, logic [31:0] value);
      logic [11:0] byte_adr = {adr, 2'b00};
      logic [ 1:0] w1c = '0;
      case (byte_adr)
        A_CTRL:
        if (sel[0]) begin
          if (value[0]) arm_p = 1'b1;
          else if (value[1]) stop_p = 1'b1;
          else if (value[2]) force_p = 1'b1;
        end
        A_IRQ_STATUS: if (sel[0]) w1c = value[1:0];
        A_IRQ_ENABLE: irq_en = 2'(merge({30'd0, irq_en}, value, sel, 32'h3));
        A_TRIG_CTRL: trig_ctrl = merge(trig_ctrl, value, sel, TC_FIELDS);
        A_TRIG_ADDR_VAL: aval = merge(aval, value, sel, 32'(AMASK));
        A_TRIG_ADDR_MASK: amask = merge(amask, value, sel, 32'(AMASK));
        A_TRIG_DATA_VAL: dval = merge(dval, value, sel, DMASK);
        A_TRIG_DATA_MASK: dmask = merge(dmask, value, sel, DMASK);
        A_TRIG_VIOL_MASK: vmask = merge(vmask, value, sel, 32'h1FF);
        A_PRE_DEPTH: pre_depth = merge(pre_depth, value, sel, PMASK32);
        A_POST_COUNT: post_count = merge(post_count, value, sel, POST_FIELDS);
        A_SEQ_CTRL: seq_ctrl = merge(seq_ctrl, value, sel, SEQ_FIELDS);
        A_TRIGA_CTRL: ta_ctrl = merge(ta_ctrl, value, sel, TA_FIELDS);
        A_TRIGA_ADDR_VAL: ta_aval = merge(ta_aval, value, sel, 32'(AMASK));
        A_TRIGA_ADDR_MASK: ta_amask = merge(ta_amask, value, sel, 32'(AMASK));
        A_TRIGA_DATA_VAL: ta_dval = merge(ta_dval, value, sel, DMASK);
        A_TRIGA_DATA_MASK: ta_dmask = merge(ta_dmask, value, sel, DMASK);
        A_TRIGA_VIOL_MASK: ta_vmask = merge(ta_vmask, value, sel, 32'h1FF);
        A_LIMIT_AS: l_as = merge(l_as, value, sel, TMASK32);
        A_LIMIT_CS: l_cs = merge(l_cs, value, sel, TMASK32);
        A_LIMIT_ST: l_st = merge(l_st, value, sel, TMASK32);
        A_LIMIT_HOLD: l_hold = merge(l_hold, value, sel, TMASK32);
        A_LIMIT_TIMEOUT: l_to = merge(l_to, value, sel, WMASK32);
        default: ;
      endcase
      return w1c;
    endfunction

    // -------------------------------------------------------------- decoder
    function void strobe_clock(bit first);
      acc.t_st = sat(acc.t_st + 1, TMAX);
      if (s_wait) begin
        acc.t_wait  = sat(acc.t_wait + 1, WMAX);
        acc.cur_run = sat(acc.cur_run + 1, WMAX);
        if (acc.cur_run > acc.wait_run) acc.wait_run = acc.cur_run;
      end else begin
        acc.cur_run = 0;
      end
      for (int i = 0; i < LANES; i++) if (s_wr[i]) acc.lane_cnt[i] = sat(acc.lane_cnt[i] + 1, TMAX);
      if (s_wr[LANES-1:0] != '0) acc.any_wr = 1'b1;
      if (s_rd) acc.any_rd = 1'b1;
      acc.be = acc.be | (s_wr & LMASK);
      if (s_rd && s_wr[LANES-1:0] != '0) acc.rw_both = 1'b1;
      if (first) begin
        acc.first_cs = s_cs;
        acc.no_cs = !s_cs;
      end else if (acc.first_cs && !s_cs) begin
        acc.cs_lost = 1'b1;
      end
      acc.addr = s_addr;
      acc.data = s_data;
    endfunction

    function void open_cycle(int unsigned tas, int unsigned tcs);
      acc = '{default: 0};
      acc.t_as = sat(tas, TMAX);
      acc.t_cs = sat(tcs, TMAX);
    endfunction

    // The decoder handles sample s_* of this clock; the descriptor of a close
    // shows in the next clock.
    function void decoder_step(output bit close, output dacc_t closed);
      bit strobe = s_rd || (s_wr[LANES-1:0] != '0);
      int unsigned tas_open = (s_addr == p_addr) ? as_run : 0;
      bit timeout;
      close  = 1'b0;
      closed = acc;
      case (dstate)
        D_IDLE: begin
          if (strobe) begin
            open_cycle(tas_open, 0);
            strobe_clock(1'b1);
            dstate = D_STROBE;
          end else if (s_cs) begin
            open_cycle(tas_open, 1);
            acc.addr = s_addr;
            acc.data = s_data;
            dstate   = D_CS_SETUP;
          end
        end
        D_CS_SETUP: begin
          if (strobe) begin
            strobe_clock(1'b1);
            dstate = D_STROBE;
          end else if (s_cs) begin
            acc.t_cs = sat(acc.t_cs + 1, TMAX);
            acc.addr = s_addr;
            acc.data = s_data;
          end else begin
            close  = 1'b1;
            closed = acc;
            dstate = D_IDLE;
          end
        end
        D_STROBE: begin
          if (strobe) begin
            strobe_clock(1'b0);
          end else if (s_cs) begin
            acc.t_hold = 1;
            dstate = D_HOLD;
          end else begin
            close  = 1'b1;
            closed = acc;
            dstate = D_IDLE;
          end
        end
        D_HOLD: begin
          if (strobe) begin
            int unsigned prev_hold = acc.t_hold;
            close  = 1'b1;
            closed = acc;
            open_cycle(0, prev_hold);
            strobe_clock(1'b1);
            dstate = D_STROBE;
          end else if (s_cs) begin
            acc.t_hold = sat(acc.t_hold + 1, TMAX);
          end else begin
            close  = 1'b1;
            closed = acc;
            dstate = D_IDLE;
          end
        end
        default: begin
          // RESYNC: the host has given the timed-out cycle up once it
          // releases chip select, whatever the strobes do; nothing opens in
          // this sample, a strobe still active opens from IDLE in the next.
          if (!s_cs) dstate = D_IDLE;
        end
      endcase
      // Live ready timeout on a strobe sample of an open cycle.
      if (dstate == D_STROBE && strobe && s_wait) begin
        timeout = (l_to != 0) && (acc.cur_run > l_to);
        if (timeout) begin
          if (close) begin
            $error("model: timeout in the sample of another close (clock %0d)", clk);
            errors++;
          end
          acc.timeout = 1'b1;
          close = 1'b1;
          closed = acc;
          dstate = D_RESYNC;
        end
      end
      // as_run runs in every state; a cycle in progress at reset release
      // opens at the first sample after reset with address setup 0.
      if (rst_sample) as_run = 0;
      else if (s_cs) as_run = 0;
      else if (!p_cs && p_addr == s_addr) as_run = sat(as_run + 1, TMAX);
      else as_run = 1;
    endfunction

    // -------------------------------------------------------------- checker
    function trec_t check(dacc_t d);
      trec_t rec = '0;
      logic [8:0] viol = '0;
      rec.kind = d.any_wr ? K_WRITE : (d.any_rd ? K_READ : K_CS_ONLY);
      rec.be = (rec.kind == K_WRITE) ? d.be : ((rec.kind == K_READ) ? LMASK : 4'd0);
      rec.addr = d.addr & AMASK;
      rec.data = d.data & DMASK;
      viol[V_SHORT_AS] = d.t_as < l_as;
      viol[V_SHORT_CS] = d.t_cs < l_cs;
      viol[V_SHORT_ST] = d.t_st < l_st;
      viol[V_SHORT_HOLD] = (rec.kind == K_WRITE) && !d.timeout && (d.t_hold < l_hold);
      viol[V_NO_CS] = d.no_cs;
      viol[V_RW_BOTH] = d.rw_both;
      viol[V_CS_LOST] = d.cs_lost;
      for (int i = 0; i < LANES; i++)
      for (int j = 0; j < LANES; j++)
      if (d.lane_cnt[i] != 0 && d.lane_cnt[j] != 0 && d.lane_cnt[i] != d.lane_cnt[j])
        viol[V_LANE_MISMATCH] = 1'b1;
      viol[V_TIMEOUT] = (l_to != 0) && (d.wait_run > l_to);
      rec.viol = viol;
      return rec;
    endfunction

    // Data compare by byte lane: a lane with mask bits passes only if the
    // cycle carried it and its masked bits equal the value.
    function bit data_hit(trec_t rec, logic [31:0] val, logic [31:0] mask);
      for (int i = 0; i < LANES; i++) begin
        logic [7:0] m = mask[8*i+:8];
        if (m != 0 && !(rec.be[i] && ((rec.data[8*i+:8] & m) == (val[8*i+:8] & m)))) return 1'b0;
      end
      return 1'b1;
    endfunction

    // One comparator set: kinds, address, data.
    function bit set_hit(trec_t rec, logic [31:0] ctrl, logic [31:0] av, logic [31:0] am,
                         logic [31:0] dv, logic [31:0] dm);
      bit kind_ok = (rec.kind == K_READ && (ctrl & TC_KIND_RD) != 0) ||
          (rec.kind == K_WRITE && (ctrl & TC_KIND_WR) != 0);
      return kind_ok && ((rec.addr & am[15:0]) == (av[15:0] & am[15:0])) && data_hit(rec, dv, dm);
    endfunction

    function bit cycle_hit(trec_t rec);
      return set_hit(rec, trig_ctrl, aval, amask, dval, dmask);
    endfunction

    function bit viol_hit(trec_t rec);
      return (rec.viol & vmask[8:0]) != 0;
    endfunction

    // Events of stage B (TRIG_*) and stage A (TRIGA_*) for a cycle record.
    function bit b_cycle_event(trec_t rec);
      return ((trig_ctrl & TC_SRC_CYCLE) != 0 && cycle_hit(rec)) ||
          ((trig_ctrl & TC_SRC_VIOL) != 0 && viol_hit(rec));
    endfunction

    function bit a_cycle_event(trec_t rec);
      return ((ta_ctrl & TC_SRC_CYCLE) != 0 &&
              set_hit(rec, ta_ctrl, ta_aval, ta_amask, ta_dval, ta_dmask)) ||
          ((ta_ctrl & TC_SRC_VIOL) != 0 && (rec.viol & ta_vmask[8:0]) != 0);
    endfunction

    // One record at the trigger stage in a clock that takes events: returns
    // whether it fires. With sequence mode on, a stage-A event arms (or
    // re-arms) the window and is not counted; a stage-B event counts only
    // while the window is open.
    function bit take_event(bit a_ev, bit b_ev, bit same_clock_a);
      int unsigned n_req = trig_ctrl[TC_COUNT_LSB+:8];
      if (fired) return 1'b0;
      if ((seq_ctrl & SEQ_EN) == 0) begin
        if (!b_ev) return 1'b0;
      end else if (a_ev) begin
        seq_open = 1'b1;
        seq_t_a  = clk;
        cov_seq_arm++;
        return 1'b0;
      end else if (!b_ev) begin
        return 1'b0;
      end else if (!seq_open) begin
        cov_seq_b_out++;
        return 1'b0;
      end else begin
        cov_seq_b_in++;
        if (same_clock_a) cov_seq_same_clock++;
      end
      ev_count++;
      if (n_req != 0 && ev_count == n_req) begin
        fired = 1'b1;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // ------------------------------------------------------------------ step
    function void step(step_in_t in);
      bit resp_now;
      bit new_req;
      bit pred_err;
      logic [31:0] pred_rdata;
      logic [1:0] w1c;
      bit next_arm, next_stop, next_force;
      bit cap;
      bit evt_trig, evt_done;
      bit have;
      trec_t head;
      bit nv[3];
      trec_t nrec[3];
      bit fire;
      bit close;
      dacc_t closed;

      // Expected outputs of this clock.
      out_trig = trig_r;
      out_irq = irq_r;
      out_state = cstate;
      out_capturing = capturing();
      resp_now = req_pend && in.cyc && in.stb;
      out_resp = resp_now;
      out_ack = resp_now && !req_err;
      out_err = resp_now && req_err;
      out_rdata = req_rdata;
      out_mask = req_mask;
      out_we = req_we;

      if (!in.rst_n) begin
        reset_state();
        s_addr = in.addr & AMASK;
        s_data = in.data & DMASK;
        p_addr = s_addr;
        clk++;
        return;
      end
      if (!valid) begin
        clk++;
        return;
      end

      if (force_p) force_clk = clk;
      if (stop_p) stop_clk = clk;

      // Wishbone: a request in this clock, and the write of the ACK clock.
      new_req = in.cyc && in.stb && !resp_now;
      if (new_req) decide(in.we, in.adr, pred_err, pred_rdata);
      if (new_req && in.we && locked_reg({in.adr, 2'b00})) begin
        if (capturing()) cov_lock_capturing++;
        else if (arm_p) cov_lock_arm_clock++;
      end
      next_arm = 1'b0;
      next_stop = 1'b0;
      next_force = 1'b0;
      w1c = '0;
      cap = capturing();

      // Capture control drains one FIFO record this clock.
      have = fifo.size() > 0;
      if (have) head = fifo.pop_front();
      evt_trig = 1'b0;
      evt_done = 1'b0;
      if (arm_p) begin
        cstate = S_PRE;
        wr_ptr = 0;
        written = 0;
        held = 0;
        start_ptr = 0;
        trig_index = 0;
        triggered = 1'b0;
        arm_clk = clk;
      end else if (stop_p && cap) begin
        if (cstate == S_PRE) begin
          held = (written < DEPTH) ? written : DEPTH;
          start_ptr = (wr_ptr + DEPTH - held) % DEPTH;
        end
        cstate = S_STOPPED;
      end else if (cap && have) begin
        buffer[wr_ptr] = head;
        n_records_written++;
        cov_kind[head.kind]++;
        if (head.mark) cov_mark[head.kind]++;
        for (int b = 0; b < VIOL_BITS; b++) if (head.viol[b]) cov_viol[b]++;
        if (cstate == S_PRE) begin
          if (head.mark) begin
            int unsigned pre_held = (written < pre_depth) ? written : pre_depth;
            start_ptr = (wr_ptr + DEPTH - pre_held) % DEPTH;
            trig_index = pre_held;
            held = pre_held + 1;
            post_cnt = DEPTH - 1 - pre_depth;
            if ((post_count & POST_EN) != 0 && post_count[POST_COUNT_LSB+:8] < post_cnt) begin
              post_cnt = post_count[POST_COUNT_LSB+:8];
              cov_post_short++;
            end
            triggered = 1'b1;
            evt_trig  = 1'b1;
            if (post_cnt == 0) begin
              cstate   = S_DONE;
              evt_done = 1'b1;
            end else begin
              cstate = S_POST;
            end
          end
        end else begin
          if (head.mark) begin
            $error("model: a second marked record in one capture (clock %0d)", clk);
            errors++;
          end
          post_cnt--;
          held++;
          if (post_cnt == 0) begin
            cstate   = S_DONE;
            evt_done = 1'b1;
          end
        end
        wr_ptr = (wr_ptr + 1) % DEPTH;
        if (written < DEPTH) written++;
      end

      // Statistics: the cycle records the trigger stage accepted, as they
      // leave it; ARM clears them and wins over a record leaving in its clock.
      if (arm_p) begin
        stat_cycles = '0;
        stat_viol = '0;
        stat_or = '0;
      end else if (src_valid[0]) begin
        if (stat_cycles != 32'hFFFF_FFFF) stat_cycles++;
        if (src_rec[0].viol != 0) begin
          if (stat_viol != 32'hFFFF_FFFF) stat_viol++;
          stat_or = stat_or | 32'(src_rec[0].viol);
        end
      end

      // Stamper on the trigger outputs of this clock; the FIFO takes them.
      begin
        bit first = 1'b1;
        bit any = src_valid[0] || src_valid[1] || src_valid[2];
        for (int s = 0; s < 3; s++) begin
          if (src_valid[s]) begin
            trec_t rec = src_rec[s];
            rec.delta = first ? 24'(ts) : 24'd0;
            first = 1'b0;
            fifo.push_back(rec);
          end
        end
        if (arm_p && cap && !any && ts == TSMAX) cov_arm_wrap++;
        if (arm_p && (any || fifo.size() > 0 || have)) cov_arm_flush++;
        // No marker in the ARM clock: the stamper restarts there.
        if (!any && cap && !arm_p && ts == TSMAX) begin
          trec_t marker = '0;
          marker.kind  = K_TS_WRAP;
          marker.delta = 24'(TSMAX);
          fifo.push_back(marker);
          ts = 1;
        end else if (any) begin
          ts = 1;
        end else if (ts < TSMAX) begin
          ts++;
        end
        if (arm_p) begin
          ts = 1;
          fifo.delete();
        end
        if (fifo.size() > fifo_peak) fifo_peak = fifo.size();
        if (fifo.size() > FIFO_ENTRIES) begin
          $error("model: record FIFO above %0d entries (clock %0d)", FIFO_ENTRIES, clk);
          errors++;
        end
      end

      // Trigger stage on the checked cycle, the aligned trip event and FORCE.
      // Records at the stage in the ARM clock belong to the old capture and
      // are dropped; the new capture starts with the stage of the next clock.
      foreach (nv[i]) nv[i] = 1'b0;
      fire = 1'b0;
      if (arm_p && cap && (ck_valid || tr_q2)) cov_arm_stage++;
      if (arm_prev && (ck_valid || tr_q2)) cov_arm_next++;
      arm_prev = arm_p;
      // The sequencer waits for A whenever the stage takes no events; in a
      // clock that takes them the window expires at t_a + W + 1, before the
      // records of that clock, and the count is cleared.
      if (!cap || arm_p || fired) begin
        seq_open = 1'b0;
      end else if (seq_open && seq_window() != 0 && clk > seq_t_a + seq_window()) begin
        seq_open = 1'b0;
        ev_count = 0;
        cov_seq_expire++;
      end
      if (cap && !arm_p) begin
        bit a_cycle = 1'b0;
        if (ck_valid) begin
          trec_t rec = ck_rec;
          a_cycle = !fired && a_cycle_event(rec);
          if (take_event(a_cycle, b_cycle_event(rec), 1'b0)) begin
            rec.mark = 1'b1;
            fire = 1'b1;
          end
          nv[0]   = 1'b1;
          nrec[0] = rec;
        end
        if (tr_q2) begin
          trec_t rec = '0;
          rec.kind = K_TRIP;
          if (take_event(
                  (ta_ctrl & TC_SRC_TRIP) != 0, (trig_ctrl & TC_SRC_TRIP) != 0, a_cycle
              )) begin
            rec.mark = 1'b1;
            fire = 1'b1;
          end
          nv[1]   = 1'b1;
          nrec[1] = rec;
        end
        if (force_p && !fired) begin
          trec_t rec = '0;
          rec.kind = K_FORCE;
          rec.mark = 1'b1;
          fire = 1'b1;
          fired = 1'b1;
          nv[2] = 1'b1;
          nrec[2] = rec;
        end
      end
      if (arm_p) begin
        ev_count = 0;
        fired = 1'b0;
        seq_open = 1'b0;
      end
      for (int s = 0; s < 3; s++) begin
        src_valid[s] = nv[s];
        src_rec[s]   = nrec[s];
      end
      trig_r   = fire;

      // Checker registers the code of the descriptor of this clock.
      ck_valid = desc_valid;
      if (desc_valid) ck_rec = check(desc);

      // Decoder on the sample of this clock.
      decoder_step(close, closed);
      desc_valid = close;
      if (close) begin
        desc = closed;
        n_descs++;
      end

      // Trip path: event of this clock moves into the trigger alignment.
      tr_q2   = tr_q1;
      tr_q1   = tr_evt;
      tr_evt  = tr_f2 && !tr_f2d;
      tr_f2d  = tr_f2;
      tr_f2   = tr_f1;
      tr_f1   = in.trip;

      // Registers: the write of the ACK clock, interrupt, next pulses.
      arm_p   = 1'b0;
      stop_p  = 1'b0;
      force_p = 1'b0;
      irq_r   = (irq_st & irq_en) != 0;
      if (resp_now && !req_err && req_we) w1c = commit(req_adr, req_sel, req_dat);
      // The event pulse of this clock sets IRQ_STATUS; a set wins over a
      // write-one-to-clear in the same clock.
      irq_st = (irq_st & ~w1c) | {evt_done_p, evt_trig_p};
      evt_trig_p = evt_trig;
      evt_done_p = evt_done;

      req_pend = new_req;
      if (new_req) begin
        req_we = in.we;
        req_adr = in.adr;
        req_sel = in.sel;
        req_dat = in.dat;
        req_err = pred_err;
        req_rdata = pred_rdata;
        // The trigger index is only defined with TRIGGERED.
        req_mask = ({in.adr, 2'b00} == A_STATUS && !pred_rdata[3]) ? 32'hFF00_FFFF : 32'hFFFF_FFFF;
      end

      // Front end registers the pins of the next edge.
      rst_sample = 1'b0;
      p_cs = s_cs;
      p_addr = s_addr;
      s_cs = !in.cs_n;
      s_rd = !in.rd_n;
      s_wr = ~in.wr_n & LMASK;
      s_wait = in.rdy_n;
      s_addr = in.addr & AMASK;
      s_data = in.data & DMASK;
      clk++;
    endfunction
  endclass

endpackage
