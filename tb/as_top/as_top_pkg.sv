// Reference model of as_adc_seq for the benches, clock by clock from the
// as_adc_seq specification (SPI master, Sequence and triggers, Results and
// limits, Registers, Interrupt): offsets, fields and reset values typed here.
package as_top_pkg;

  // ---------------------------------------------------------------- register map
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_CTRL = 12'h004;
  localparam logic [11:0] R_START = 12'h008;
  localparam logic [11:0] R_STATUS = 12'h00C;
  localparam logic [11:0] R_IRQ_EN = 12'h010;
  localparam logic [11:0] R_SEQ_CFG = 12'h014;
  localparam logic [11:0] R_SPI_CFG = 12'h018;
  localparam logic [11:0] R_SPI_TIME = 12'h01C;
  localparam logic [11:0] R_DELAY = 12'h020;
  localparam logic [11:0] R_FORMAT = 12'h024;
  localparam logic [11:0] R_SEQ_COUNT = 12'h028;
  localparam logic [11:0] R_OVR_COUNT = 12'h02C;
  localparam logic [11:0] R_LIMIT_FLAGS = 12'h030;
  localparam logic [11:0] R_ENTRY = 12'h100;  // CMD, CSSEL, WINDOW at +0, +4, +8; 16 bytes each
  localparam logic [11:0] R_RESULT = 12'h200;  // 4 bytes each
  localparam logic [31:0] ID_VALUE = 32'h4153_0100;

  // Writable bits of each register (fields not listed read 0).
  localparam logic [31:0] M_CTRL = 32'h0000_FF03;
  localparam logic [31:0] M_IRQ_EN = 32'h0000_0007;
  localparam logic [31:0] M_SEQ_CFG = 32'h0000_010F;
  localparam logic [31:0] M_SPI_CFG = 32'h0003_3FFF;
  localparam logic [31:0] M_SPI_TIME = 32'h00FF_FFFF;
  localparam logic [31:0] M_DELAY = 32'h0000_FFFF;
  localparam logic [31:0] M_FORMAT = 32'h0000_0F1F;
  localparam logic [31:0] M_CSSEL = 32'h0000_0003;
  localparam logic [31:0] RST_SPI_CFG = 32'h0000_1000;
  localparam logic [31:0] RST_FORMAT = 32'h0000_0F00;
  localparam logic [31:0] RST_WINDOW = 32'hFFFF_0000;

  localparam int unsigned SEQ_MAX = 16;
  localparam int unsigned CS_MAX = 4;

  function automatic logic [11:0] off_cmd(input int unsigned k);
    return R_ENTRY + 12'(16 * k);
  endfunction
  function automatic logic [11:0] off_cssel(input int unsigned k);
    return R_ENTRY + 12'(16 * k + 4);
  endfunction
  function automatic logic [11:0] off_window(input int unsigned k);
    return R_ENTRY + 12'(16 * k + 8);
  endfunction
  function automatic logic [11:0] off_result(input int unsigned k);
    return R_RESULT + 12'(4 * k);
  endfunction

  function automatic logic [31:0] lane_mask(input logic [3:0] sel);
    return {{8{sel[3]}}, {8{sel[2]}}, {8{sel[1]}}, {8{sel[0]}}};
  endfunction

  typedef enum int {
    S_IDLE,
    S_DELAY,
    S_RUN
  } seq_state_e;

  typedef enum int {
    M_IDLE,
    M_SETUP,
    M_SHIFT,
    M_HOLD,
    M_QUIET
  } spi_state_e;

  // The pins and bus of one clock, as the design samples them at its end.
  typedef struct {
    bit          rst_n;
    bit          trig_zero;
    bit          trig_peak;
    bit          cyc;
    bit          stb;
    bit          we;
    logic [11:2] adr;
    logic [3:0]  sel;
    logic [31:0] dat;
    bit          miso;
  } step_in_t;

  // A frame the model started: its clocks and what it carried.
  typedef struct {
    int unsigned     seq_no;
    int unsigned     frame_no;
    longint unsigned fall_clk;
    int unsigned     cs;
    logic [31:0]     cmd;
    int unsigned     bits;
    bit              kept;
    int unsigned     entry;
    // The receive side: bits taken so far, the word, its completion clock F.
    int unsigned     serial;
    int unsigned     taken;
    logic [31:0]     word;
    longint unsigned done_clk;
    bit              complete;
  } frame_rec_t;

  // A sequence the model ran: the trigger clock (input, or START request),
  // its first CS fall, and its end Z.
  typedef struct {
    int unsigned     seq_no;
    longint unsigned trig_clk;
    longint unsigned first_fall;
    longint unsigned end_clk;
    int unsigned     frames;
    bit              ended;
  } seq_rec_t;

  // A frame as an SPI ADC model saw it, in its log.
  typedef struct {
    longint unsigned start_clk;
    longint unsigned end_clk;
    int unsigned     bits_in;
    int unsigned     bits_out;
    logic [31:0]     mosi_word;
    int unsigned     channel;
    bit              channel_known;
    logic [31:0]     value;
    bit              value_valid;
    logic [31:0]     miso_word;
  } as_frame_log_t;

  // A frame as the SPI timing monitor measured it on the pins (clocks).
  typedef struct {
    int unsigned     cs;
    longint unsigned fall_clk;
    longint unsigned rise_clk;
    // Clocks from the previous CS rise (of any chip select) to this fall;
    // NEVER for the first frame after a reset.
    longint unsigned quiet;
    longint unsigned setup;
    longint unsigned hold;
    int unsigned     edges;
    longint unsigned half_min;
    longint unsigned half_max;
    // Clocks MOSI was stable before and after the sampling edges (least).
    longint unsigned mosi_setup_min;
    longint unsigned mosi_hold_min;
    logic [31:0]     mosi_word;
    int unsigned     bits;
    // SCLK at its idle level (CPOL) when CS fell and when it rose.
    bit              idle_at_fall;
    bit              idle_at_rise;
  } spi_frame_t;

  // A pending MISO take of the frame in flight (or a CPHA 1 frame's last).
  typedef struct {
    longint unsigned clk;
    int unsigned     bit_idx;
    int unsigned     serial;
  } take_t;

  class as_model #(
      int unsigned SEQ_N = 8,
      int unsigned CS_N  = 4
  );
    // Clock number of the clock being stepped (the bench's count).
    longint unsigned        clk;
    bit                     valid;

    // ---- CSRs and status (values in the current clock)
    logic            [31:0] ctrl;
    logic            [31:0] irq_en;
    logic            [31:0] seq_cfg;
    logic            [31:0] spi_cfg;
    logic            [31:0] spi_time;
    logic            [31:0] delay;
    logic            [31:0] format;
    logic            [31:0] cmd            [SEQ_MAX];
    logic            [31:0] cssel          [SEQ_MAX];
    logic            [31:0] window         [SEQ_MAX];
    logic            [15:0] result         [SEQ_MAX];
    logic            [15:0] working        [SEQ_MAX];
    bit                     working_known  [SEQ_MAX];
    logic            [15:0] seq_count;
    logic            [15:0] ovr_count;
    bit                     done;
    bit                     ovr;
    logic            [15:0] limit_flags;

    // ---- outputs in the current clock
    bit                     ack_r;
    bit                     err_r;
    logic            [31:0] rdata_r;
    bit                     irq;
    bit                     limit;
    logic            [ 3:0] cs_n;
    bit                     sclk;
    bit                     mosi;

    // ---- sequencer
    bit                     zero_r;
    bit                     peak_r;
    bit                     sw_r;
    int unsigned            pcount;
    seq_state_e             sstate;
    int unsigned            dcount;
    int unsigned            frames_started;
    int unsigned            frames_rx;
    int unsigned            seq_frames;
    int unsigned            seq_len;
    bit                     seq_pipe;

    // ---- SPI master
    spi_state_e             mstate;
    int unsigned            mcount;
    int unsigned            edge_no;
    int unsigned            m_bits;
    logic            [31:0] m_cmd;
    take_t                  take_q         [      $];
    int unsigned            serial;
    // Frames in flight, oldest first (the one whose word comes next).
    frame_rec_t             inflight_q     [      $];

    // ---- result path: stage 1 (clock F+1), stage 2 (F+2)
    bit                     s1_valid;
    logic            [15:0] s1_value;
    int unsigned            s1_entry;
    bit                     s2_valid;
    logic            [15:0] s2_value;
    int unsigned            s2_entry;
    bit                     s2_out;

    // ---- logs for the bench
    frame_rec_t             frame_log_q    [      $];
    seq_rec_t               seq_log_q      [      $];
    seq_rec_t               cur_seq;
    // Received words of kept frames, with their entry, in order.
    typedef struct {
      longint unsigned clk;
      int unsigned     entry;
      logic [31:0]     word;
      logic [15:0]     value;
    } rx_rec_t;
    rx_rec_t         rx_log_q         [$];
    longint unsigned n_accepted;
    longint unsigned n_overrun;
    longint unsigned n_fired;
    longint unsigned n_skipped;
    int unsigned     seq_no;
    // The clock each trigger source fired (input or request clock), for
    // the lock measurements: t of the last trigger.
    longint unsigned last_trig_in_clk;
    bit              last_trig_sw;
    // A Wishbone request taken in the last step: its kind, for the bench.
    bit              last_req;
    bit              last_req_err;

    function new();
      valid = 1'b0;
      clk = 0;
      n_accepted = 0;
      n_overrun = 0;
      n_fired = 0;
      n_skipped = 0;
      seq_no = 0;
      reset_state();
    endfunction

    // ------------------------------------------------------------ derived fields
    function automatic int unsigned div();
      return int'(spi_cfg[7:0]);
    endfunction
    function automatic int unsigned frame_bits();
      return int'(spi_cfg[13:8]);
    endfunction
    function automatic bit cpol();
      return spi_cfg[16];
    endfunction
    function automatic bit cpha();
      return spi_cfg[17];
    endfunction
    function automatic int unsigned setup();
      return int'(spi_time[7:0]);
    endfunction
    function automatic int unsigned hold();
      return int'(spi_time[15:8]);
    endfunction
    function automatic int unsigned quiet();
      return int'(spi_time[23:16]);
    endfunction
    function automatic int unsigned len();
      return int'(seq_cfg[3:0]) + 1;
    endfunction
    function automatic bit pipe();
      return seq_cfg[8];
    endfunction
    function automatic bit busy();
      return sstate != S_IDLE;
    endfunction
    function automatic bit master_ready();
      return (mstate == M_IDLE) || (mstate == M_QUIET && mcount == 0);
    endfunction
    function automatic logic [15:0] flag_mask();
      return 16'((32'h1 << SEQ_N) - 1);
    endfunction

    // Frame bit i of a word of N bits (bit 0 first on the wire).
    function automatic bit frame_bit(input logic [31:0] word, input int unsigned n,
                                     input int unsigned i);
      return word[n-1-i];
    endfunction

    function automatic logic [15:0] select_bits(input logic [31:0] word);
      int unsigned shift = int'(format[4:0]);
      int unsigned width = int'(format[11:8]) + 1;
      logic [31:0] mask = (32'h1 << width) - 1;
      return 16'((word >> shift) & mask);
    endfunction

    function automatic void reset_state();
      ctrl = '0;
      irq_en = '0;
      seq_cfg = '0;
      spi_cfg = RST_SPI_CFG;
      spi_time = '0;
      delay = '0;
      format = RST_FORMAT;
      for (int k = 0; k < int'(SEQ_MAX); k++) begin
        cmd[k] = '0;
        cssel[k] = '0;
        window[k] = RST_WINDOW;
        result[k] = '0;
        working_known[k] = 1'b0;
      end
      seq_count = '0;
      ovr_count = '0;
      done = 1'b0;
      ovr = 1'b0;
      limit_flags = '0;
      ack_r = 1'b0;
      err_r = 1'b0;
      rdata_r = '0;
      irq = 1'b0;
      limit = 1'b0;
      cs_n = 4'hF;
      sclk = 1'b0;
      mosi = 1'b0;
      zero_r = 1'b0;
      peak_r = 1'b0;
      sw_r = 1'b0;
      pcount = 0;
      sstate = S_IDLE;
      dcount = 0;
      frames_started = 0;
      frames_rx = 0;
      seq_frames = 0;
      seq_len = 0;
      seq_pipe = 1'b0;
      mstate = M_IDLE;
      mcount = 0;
      edge_no = 0;
      m_bits = 16;
      m_cmd = '0;
      take_q.delete();
      serial = 0;
      inflight_q.delete();
      s1_valid = 1'b0;
      s2_valid = 1'b0;
      // A sequence cut by reset never ends.
      cur_seq  = '{default: 0};
    endfunction

    // ------------------------------------------------------------ registers
    // Mapped offset: its kind. 0 unmapped.
    typedef enum int {
      A_NONE,
      A_ID,
      A_CTRL,
      A_START,
      A_STATUS,
      A_IRQ_EN,
      A_SEQ_CFG,
      A_SPI_CFG,
      A_SPI_TIME,
      A_DELAY,
      A_FORMAT,
      A_SEQ_COUNT,
      A_OVR_COUNT,
      A_LIMIT_FLAGS,
      A_CMD,
      A_CSSEL,
      A_WINDOW,
      A_RESULT
    } addr_kind_e;

    function automatic addr_kind_e decode(input logic [11:0] badr, output int unsigned k);
      k = 0;
      case (badr)
        R_ID: return A_ID;
        R_CTRL: return A_CTRL;
        R_START: return A_START;
        R_STATUS: return A_STATUS;
        R_IRQ_EN: return A_IRQ_EN;
        R_SEQ_CFG: return A_SEQ_CFG;
        R_SPI_CFG: return A_SPI_CFG;
        R_SPI_TIME: return A_SPI_TIME;
        R_DELAY: return A_DELAY;
        R_FORMAT: return A_FORMAT;
        R_SEQ_COUNT: return A_SEQ_COUNT;
        R_OVR_COUNT: return A_OVR_COUNT;
        R_LIMIT_FLAGS: return A_LIMIT_FLAGS;
        default: ;
      endcase
      if (badr >= R_ENTRY && badr < R_RESULT) begin
        k = int'(badr - R_ENTRY) / 16;
        if (k >= SEQ_N) return A_NONE;
        case (badr[3:2])
          2'd0: return A_CMD;
          2'd1: return A_CSSEL;
          2'd2: return A_WINDOW;
          default: return A_NONE;
        endcase
      end
      if (badr >= R_RESULT) begin
        k = int'(badr - R_RESULT) / 4;
        if (k >= SEQ_N) return A_NONE;
        return A_RESULT;
      end
      return A_NONE;
    endfunction

    function automatic logic [31:0] status_word();
      return {28'h0, busy(), limit, ovr, done};
    endfunction

    function automatic logic [31:0] read_value(input addr_kind_e kind, input int unsigned k);
      case (kind)
        A_ID: return ID_VALUE;
        A_CTRL: return ctrl;
        A_START: return '0;
        A_STATUS: return status_word();
        A_IRQ_EN: return irq_en;
        A_SEQ_CFG: return seq_cfg;
        A_SPI_CFG: return spi_cfg;
        A_SPI_TIME: return spi_time;
        A_DELAY: return delay;
        A_FORMAT: return format;
        A_SEQ_COUNT: return {16'h0, seq_count};
        A_OVR_COUNT: return {16'h0, ovr_count};
        A_LIMIT_FLAGS: return {16'h0, limit_flags};
        A_CMD: return cmd[k];
        A_CSSEL: return cssel[k];
        A_WINDOW: return window[k];
        A_RESULT: return {16'h0, result[k]};
        default: return '0;
      endcase
    endfunction

    function automatic bit is_locked(input addr_kind_e kind);
      return kind inside {A_SEQ_CFG, A_SPI_CFG, A_SPI_TIME, A_DELAY, A_FORMAT, A_CMD, A_CSSEL};
    endfunction

    function automatic bit is_read_only(input addr_kind_e kind);
      return kind inside {A_ID, A_SEQ_COUNT, A_OVR_COUNT, A_RESULT};
    endfunction

    // The merged value of a write (old value, selected lanes replaced, the
    // register's mask applied).
    function automatic logic [31:0] merged(input logic [31:0] old, input logic [31:0] data,
                                           input logic [3:0] sel, input logic [31:0] mask);
      logic [31:0] lm = lane_mask(sel);
      return ((old & ~lm) | (data & lm)) & mask;
    endfunction

    function automatic bit value_bad(input addr_kind_e kind, input int unsigned k,
                                     input logic [31:0] data, input logic [3:0] sel);
      logic [31:0] v;
      case (kind)
        A_SEQ_CFG: begin
          v = merged(seq_cfg, data, sel, M_SEQ_CFG);
          return int'(v[3:0]) >= SEQ_N;
        end
        A_SPI_CFG: begin
          v = merged(spi_cfg, data, sel, M_SPI_CFG);
          return int'(v[13:8]) < 8 || int'(v[13:8]) > 32;
        end
        A_CSSEL: begin
          v = merged(cssel[k], data, sel, M_CSSEL);
          return int'(v[1:0]) >= CS_N;
        end
        default: return 1'b0;
      endcase
    endfunction

    // ------------------------------------------------------------ one clock
    // Steps the model over the clock `clk` with its inputs; afterwards the
    // outputs are those of clock clk+1.
    function automatic void step(input step_in_t in);
      bit                 strobe;
      bit                 req;
      bit                 req_err;
      addr_kind_e         kind;
      int unsigned        k;
      logic        [11:0] badr;
      bit                 wr;
      bit                 hw_event;
      bit                 fire;
      bit                 trigger;
      bit                 accept;
      bit                 overrun;
      bit                 seq_start_frame;
      int unsigned        start_idx;
      bit                 seq_end;
      bit                 rx_valid;
      logic        [31:0] rx_done_word;
      bit                 start_cs_fall;
      // next-state copies of what several parts write
      bit                 done_nxt;
      bit                 ovr_nxt;
      logic        [15:0] ovr_count_nxt;
      logic        [15:0] flags_nxt;
      logic        [15:0] flags_set;
      logic        [15:0] flags_clr;
      logic        [31:0] ctrl_nxt;
      int unsigned        pcount_nxt;
      bit                 sw_nxt;
      bit                 irq_nxt;
      bit                 s1_valid_nxt;
      logic        [15:0] s1_value_nxt;
      int unsigned        s1_entry_nxt;
      bit                 cpol_now;
      bit                 path_busy;
      logic        [31:0] rdata_nxt;

      if (!in.rst_n) begin
        reset_state();
        valid = 1'b1;
        clk++;
        return;
      end

      // ---- Wishbone request of this clock
      strobe = in.cyc && in.stb;
      req = strobe && !(ack_r || err_r);
      badr = {in.adr, 2'b00};
      kind = decode(badr, k);
      wr = 1'b0;
      req_err = 1'b0;

      // ---- trigger evaluation (registered inputs of this clock)
      hw_event = (zero_r && ctrl[0]) || (peak_r && ctrl[1]);
      fire = hw_event && (pcount == int'(ctrl[15:8]));
      pcount_nxt = hw_event ? (fire ? 0 : pcount + 1) : pcount;
      trigger = fire || sw_r;
      accept = trigger && (sstate == S_IDLE);
      overrun = trigger && (sstate != S_IDLE);
      if (fire) n_fired++;
      if (hw_event && !fire) n_skipped++;

      path_busy = s1_valid || s2_valid;
      if (req) begin
        if (kind == A_NONE) req_err = 1'b1;
        else if (in.we) begin
          if (is_read_only(kind)) req_err = 1'b1;
          else if (is_locked(kind) && (busy() || accept)) req_err = 1'b1;
          else if (value_bad(kind, k, in.dat, in.sel)) req_err = 1'b1;
        end
        wr = in.we && !req_err;
      end
      last_req = req;
      last_req_err = req_err;
      // A read returns the value of its request clock.
      if (req && !in.we && !req_err) rdata_nxt = read_value(kind, k);
      else rdata_nxt = '0;

      // ---- result path: the write of stage 2 and the flags
      flags_set = '0;
      if (s2_valid) begin
        working[s2_entry] = s2_value;
        working_known[s2_entry] = 1'b1;
        if (s2_out) flags_set[s2_entry] = 1'b1;
      end
      flags_clr = '0;
      if (wr && kind == A_LIMIT_FLAGS) flags_clr = in.dat[15:0] & lane_mask(in.sel) & flag_mask();
      flags_nxt = ((limit_flags & ~flags_clr) | flags_set) & flag_mask();
      s2_valid  = s1_valid;
      if (s1_valid) begin
        logic [15:0] lo = window[s1_entry][15:0];
        logic [15:0] hi = window[s1_entry][31:16];
        s2_value = s1_value;
        s2_entry = s1_entry;
        s2_out   = (s1_value < lo) || (s1_value > hi);
      end

      // ---- receive: takes into their frame's word, then the word of clock F
      while (take_q.size() > 0 && take_q[0].clk == clk) begin
        take_t tk = take_q.pop_front();
        foreach (inflight_q[i]) begin
          if (inflight_q[i].serial == tk.serial) begin
            inflight_q[i].word[inflight_q[i].bits-1-tk.bit_idx] = in.miso;
            inflight_q[i].taken++;
            if (inflight_q[i].taken == inflight_q[i].bits) begin
              inflight_q[i].done_clk = clk + 3;
              inflight_q[i].complete = 1'b1;
            end
          end
        end
      end
      rx_valid = 1'b0;
      s1_valid_nxt = 1'b0;
      s1_value_nxt = '0;
      s1_entry_nxt = 0;
      if (inflight_q.size() > 0 && inflight_q[0].complete && inflight_q[0].done_clk == clk) begin
        frame_rec_t fr = inflight_q.pop_front();
        rx_valid = 1'b1;
        rx_done_word = fr.word;
        frames_rx++;
        if (fr.kept) begin
          rx_log_q.push_back('{clk, fr.entry, rx_done_word, select_bits(rx_done_word)});
        end
        s1_valid_nxt = fr.kept;
        s1_value_nxt = select_bits(rx_done_word);
        s1_entry_nxt = fr.entry;
      end

      // ---- sequencer FSM
      seq_start_frame = 1'b0;
      start_idx = 0;
      seq_end = 1'b0;
      case (sstate)
        S_IDLE: begin
          if (accept) begin
            sstate = S_DELAY;
            dcount = int'(delay[15:0]);
            frames_started = 0;
            frames_rx = 0;
            seq_len = len();
            seq_pipe = pipe();
            seq_frames = len() + (pipe() ? 1 : 0);
            n_accepted++;
            cur_seq = '{default: 0};
            cur_seq.seq_no = seq_no;
            cur_seq.trig_clk = clk - 1;
            cur_seq.frames = seq_frames;
          end
        end
        S_DELAY: begin
          if (dcount == 0) begin
            seq_start_frame = 1'b1;
            start_idx = 0;
            sstate = S_RUN;
          end else dcount--;
        end
        default: begin
          if (master_ready() && frames_started < seq_frames) begin
            seq_start_frame = 1'b1;
            start_idx = frames_started;
          end else if (master_ready() && frames_started == seq_frames && frames_rx == seq_frames &&
                       !path_busy && !rx_valid) begin
            seq_end = 1'b1;
            sstate  = S_IDLE;
          end
        end
      endcase
      if (overrun) n_overrun++;

      // ---- SPI master FSM (outputs of the next clock)
      cpol_now = cpol();
      start_cs_fall = 1'b0;
      case (mstate)
        M_IDLE: begin
          if (seq_start_frame) start_cs_fall = 1'b1;
          else begin
            sclk = cpol_now;
            mosi = 1'b0;
            cs_n = 4'hF;
          end
        end
        M_SETUP: begin
          if (mcount == 0) begin
            spi_edge();
          end else mcount--;
        end
        M_SHIFT: begin
          if (mcount == 0) spi_edge();
          else mcount--;
        end
        M_HOLD: begin
          if (mcount == 0) begin
            cs_n   = 4'hF;
            mosi   = 1'b0;
            mstate = M_QUIET;
            mcount = quiet();
          end else mcount--;
        end
        default: begin
          if (mcount == 0) begin
            if (seq_start_frame) start_cs_fall = 1'b1;
            else begin
              mstate = M_IDLE;
              sclk   = cpol_now;
            end
          end else mcount--;
        end
      endcase
      if (start_cs_fall) begin
        frame_rec_t  fr;
        int unsigned entry_idx = (start_idx < seq_len) ? start_idx : seq_len - 1;
        m_bits = frame_bits();
        m_cmd = cmd[entry_idx];
        cs_n = 4'hF & ~(4'h1 << cssel[entry_idx][1:0]);
        mosi = m_cmd[m_bits-1];
        sclk = cpol_now;
        mstate = M_SETUP;
        mcount = setup();
        edge_no = 0;
        frames_started++;
        fr.seq_no = seq_no;
        fr.frame_no = start_idx;
        fr.fall_clk = clk + 1;
        fr.cs = int'(cssel[entry_idx][1:0]);
        fr.cmd = m_cmd;
        fr.bits = m_bits;
        fr.kept = !seq_pipe || start_idx > 0;
        fr.entry = seq_pipe ? ((start_idx > 0) ? start_idx - 1 : 0) : start_idx;
        fr.serial = ++serial;
        fr.taken = 0;
        fr.word = '0;
        fr.complete = 1'b0;
        inflight_q.push_back(fr);
        frame_log_q.push_back(fr);
        if (start_idx == 0) cur_seq.first_fall = clk + 1;
      end

      // ---- sequence end: the CPU-visible set
      if (seq_end) begin
        for (int e = 0; e < int'(seq_len); e++) result[e] = working[e];
        seq_count = seq_count + 1'b1;
        cur_seq.end_clk = clk;
        cur_seq.ended = 1'b1;
        seq_log_q.push_back(cur_seq);
        seq_no++;
      end

      // ---- status and counts
      done_nxt = done;
      if (wr && kind == A_STATUS && in.sel[0] && in.dat[0]) done_nxt = 1'b0;
      if (seq_end) done_nxt = 1'b1;
      ovr_nxt = ovr;
      ovr_count_nxt = ovr_count;
      if (wr && kind == A_STATUS && in.sel[0] && in.dat[1]) begin
        ovr_nxt = 1'b0;
        ovr_count_nxt = '0;
      end
      if (overrun) begin
        ovr_nxt = 1'b1;
        if (ovr_count_nxt != 16'hFFFF) ovr_count_nxt = ovr_count_nxt + 1'b1;
      end

      // ---- interrupt of the next clock: this clock's causes
      irq_nxt  = |(status_word() [2:0] & irq_en[2:0]);

      // ---- register writes (effect at the next edge)
      ctrl_nxt = ctrl;
      sw_nxt   = 1'b0;
      if (wr) begin
        case (kind)
          A_CTRL: begin
            ctrl_nxt   = merged(ctrl, in.dat, in.sel, M_CTRL);
            pcount_nxt = 0;
          end
          A_START: sw_nxt = in.sel[0] && in.dat[0];
          A_IRQ_EN: irq_en = merged(irq_en, in.dat, in.sel, M_IRQ_EN);
          A_SEQ_CFG: seq_cfg = merged(seq_cfg, in.dat, in.sel, M_SEQ_CFG);
          A_SPI_CFG: spi_cfg = merged(spi_cfg, in.dat, in.sel, M_SPI_CFG);
          A_SPI_TIME: spi_time = merged(spi_time, in.dat, in.sel, M_SPI_TIME);
          A_DELAY: delay = merged(delay, in.dat, in.sel, M_DELAY);
          A_FORMAT: format = merged(format, in.dat, in.sel, M_FORMAT);
          A_CMD: cmd[k] = merged(cmd[k], in.dat, in.sel, 32'hFFFF_FFFF);
          A_CSSEL: cssel[k] = merged(cssel[k], in.dat, in.sel, M_CSSEL);
          A_WINDOW: window[k] = merged(window[k], in.dat, in.sel, 32'hFFFF_FFFF);
          default: ;
        endcase
      end
      rdata_r = rdata_nxt;
      ack_r = req && !req_err;
      err_r = req && req_err;

      // ---- commit
      ctrl = ctrl_nxt;
      pcount = pcount_nxt;
      zero_r = in.trig_zero;
      peak_r = in.trig_peak;
      sw_r = sw_nxt;
      done = done_nxt;
      ovr = ovr_nxt;
      ovr_count = ovr_count_nxt;
      limit_flags = flags_nxt;
      limit = |flags_nxt;
      irq = irq_nxt;
      s1_valid = s1_valid_nxt;
      s1_value = s1_value_nxt;
      s1_entry = s1_entry_nxt;
      if (trigger) begin
        last_trig_in_clk = clk - 1;
        last_trig_sw = sw_r;
      end
      clk++;
    endfunction

    // An SCLK edge for the next clock: toggle, launch MOSI, schedule a take.
    function automatic void spi_edge();
      int unsigned j;
      longint unsigned e_clk = clk + 1;
      edge_no++;
      j = edge_no;
      sclk = !sclk;
      if (!cpha()) begin
        if (j % 2 == 0 && j / 2 < m_bits) mosi = m_cmd[m_bits-1-j/2];
        if (j % 2 == 1) take_q.push_back('{e_clk + div(), (j - 1) / 2, serial});
      end else begin
        if (j % 2 == 1 && j >= 3) mosi = m_cmd[m_bits-1-(j-1)/2];
        if (j % 2 == 0) take_q.push_back('{e_clk + div(), (j - 2) / 2, serial});
      end
      if (j == 2 * m_bits) begin
        mstate = M_HOLD;
        mcount = hold();
      end else begin
        mstate = M_SHIFT;
        mcount = div();
      end
    endfunction

  endclass

endpackage
