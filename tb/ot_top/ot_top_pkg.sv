// Clock-exact reference model of ot_trip, written from doc/ot_trip.rst:
// channels (synchronizer, enable, polarity, filter), blanking windows, the
// trip flags, clear, status, interrupt, the register map and the Wishbone
// front end. One model per unit, so the unit benches use the same pieces.
package ot_top_pkg;

  // Register map (ot_trip specification, Register map), typed from it.
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_IRQ_EN = 12'h008;
  localparam logic [11:0] A_CMD = 12'h00C;
  localparam logic [11:0] A_STATUS = 12'h010;
  localparam logic [11:0] A_CAUSE = 12'h014;
  localparam logic [11:0] A_LIVE = 12'h018;
  localparam logic [11:0] A_FIRST = 12'h01C;
  localparam logic [11:0] A_TRIP_CNT = 12'h020;
  localparam logic [11:0] A_CH_CFG = 12'h040;
  localparam logic [11:0] A_BLANK_LEN = 12'h080;
  localparam logic [31:0] ID_VALUE = 32'h4F54_0100;

  // CMD bits, CTRL bits, CH_CFG fields, STATUS bits.
  localparam int unsigned CMD_CLEAR = 0;
  localparam int unsigned CMD_FORCE = 1;
  localparam int unsigned CMD_CNT_CLR = 2;
  localparam int unsigned CTRL_EXT_EN = 0;
  localparam int unsigned CTRL_EXT_MODE = 1;
  localparam int unsigned CFG_EN = 0;
  localparam int unsigned CFG_POL = 1;
  localparam int unsigned CFG_MODE = 2;
  localparam int unsigned CFG_FILT = 8;
  localparam int unsigned CFG_MASK = 16;
  localparam int unsigned ST_TRIP = 0;
  localparam int unsigned ST_LATCHED = 1;
  localparam int unsigned ST_CBC = 2;
  localparam int unsigned ST_ACTIVE = 3;
  localparam int unsigned ST_CLR_REFUSED = 4;
  localparam int unsigned ST_OPEN = 16;

  // Cause bits in the registers, first-cause codes.
  localparam int unsigned CB_EXT = 8;
  localparam int unsigned CB_FORCE = 9;
  localparam int unsigned FIRST_EXT = 9;
  localparam int unsigned FIRST_FORCE = 10;

  localparam int unsigned LEN_MAX = 255;  // filter and window lengths
  localparam int unsigned CNT_MAX = 65535;  // trip count

  // ---------------------------------------------------------------- channel
  // One comparator channel (ot_channel): synchronizer, act, filter, Q.
  class ot_chan_model;
    bit          meta;
    bit          sync;
    int unsigned run;
    bit          qual;

    function new();
      reset();
    endfunction

    function void reset();
      meta = 1'b0;
      sync = 1'b0;
      run  = 0;
      qual = 1'b0;
    endfunction

    function bit act(input bit en, input bit pol);
      return en && (sync ^ pol);
    endfunction

    // Q of this clock, with the configuration and hold of this clock.
    function bit q(input bit en, input bit pol, input int unsigned filt, input bit held);
      if (filt == 0) return act(en, pol) && !held;
      return qual;
    endfunction

    // To the next clock, with this clock's pin and configuration.
    function void step(input bit pin, input bit en, input bit pol, input int unsigned filt,
                       input bit held);
      bit go;
      go   = act(en, pol) && !held;
      qual = go && (run + 1 >= filt);
      run  = go ? ((run < LEN_MAX) ? run + 1 : LEN_MAX) : 0;
      sync = meta;
      meta = pin;
    endfunction
  endclass

  // ---------------------------------------------------------------- blanking
  // The BLANK_N windows (ot_blank): remaining counts and holds.
  class ot_blank_model #(
      int unsigned BLANK_N = 3
  );
    int unsigned rem [BLANK_N];
    bit          hold[BLANK_N];

    function new();
      reset();
    endfunction

    function void reset();
      for (int w = 0; w < BLANK_N; w++) begin
        rem[w]  = 0;
        hold[w] = 1'b0;
      end
    endfunction

    function void step(input logic [BLANK_N-1:0] blank, input int unsigned len[BLANK_N]);
      for (int w = 0; w < BLANK_N; w++) begin
        int unsigned dec;
        dec = (rem[w] == 0) ? 0 : rem[w] - 1;
        hold[w] = (rem[w] != 0);
        rem[w] = (blank[w] && len[w] > dec) ? len[w] : dec;
      end
    endfunction

    function logic [BLANK_N-1:0] hold_vec();
      logic [BLANK_N-1:0] v;
      for (int w = 0; w < BLANK_N; w++) v[w] = hold[w];
      return v;
    endfunction
  endclass

  // ---------------------------------------------------------------- trip
  // The trip (ot_latch): flags, clear, sticky causes, first cause, count,
  // interrupt. Causes in register order: channel c at bit c, i_ext at 8,
  // the force at 9.
  typedef struct {
    logic [7:0] qual;
    logic [7:0] mode;
    bit         ext;
    bit         ext_en;
    bit         ext_mode;
    bit         frc;
    bit         clear;
    bit         cnt_clr;
    bit         cycle;
  } latch_in_t;

  class ot_latch_model #(
      int unsigned N_CH = 4
  );
    bit                lat;
    bit                cbc;
    bit                trip;
    bit                refused;
    logic        [9:0] cause;
    int unsigned       first;
    int unsigned       count;
    // Of the last step: the clear was accepted, refused; o_trip rose.
    bit                last_clr_ok;
    bit                last_clr_refused;
    bit                last_rise;

    function new();
      reset();
    endfunction

    function void reset();
      lat = 1'b0;
      cbc = 1'b0;
      trip = 1'b0;
      refused = 1'b0;
      cause = '0;
      first = 0;
      count = 0;
      last_clr_ok = 1'b0;
      last_clr_refused = 1'b0;
      last_rise = 1'b0;
    endfunction

    // The cause vector of a clock, register order.
    static function logic [9:0] causes(input latch_in_t in);
      logic [9:0] v;
      v = '0;
      for (int c = 0; c < N_CH; c++) v[c] = in.qual[c];
      v[CB_EXT]   = in.ext && in.ext_en;
      v[CB_FORCE] = in.frc;
      return v;
    endfunction

    function void step(input latch_in_t in);
      logic [9:0] vec;
      bit any_cause;
      bit lat_cause;
      bit cbc_cause;
      bit clr_ok;
      bit lat_nxt;
      bit cbc_nxt;
      bit trip_nxt;
      vec = causes(in);
      any_cause = |vec;
      lat_cause = vec[CB_FORCE] || (vec[CB_EXT] && !in.ext_mode);
      cbc_cause = vec[CB_EXT] && in.ext_mode;
      for (int c = 0; c < N_CH; c++) begin
        if (vec[c] && !in.mode[c]) lat_cause = 1'b1;
        if (vec[c] && in.mode[c]) cbc_cause = 1'b1;
      end
      clr_ok = in.clear && !any_cause;
      lat_nxt = lat_cause || (lat && !clr_ok);
      cbc_nxt = cbc_cause || (cbc && !in.cycle && !clr_ok);
      trip_nxt = lat_nxt || cbc_nxt;
      last_rise = trip_nxt && !trip;
      last_clr_ok = clr_ok;
      last_clr_refused = in.clear && any_cause;
      if (in.cnt_clr) count = last_rise ? 1 : 0;
      else if (last_rise && count < CNT_MAX) count++;
      if (clr_ok) begin
        cause   = '0;
        first   = 0;
        refused = 1'b0;
      end else begin
        if (first == 0 && any_cause) begin
          for (int b = 9; b >= 0; b--) if (vec[b]) first = b + 1;
        end
        cause = cause | vec;
        if (in.clear) refused = 1'b1;
      end
      lat  = lat_nxt;
      cbc  = cbc_nxt;
      trip = trip_nxt;
    endfunction
  endclass

  // ---------------------------------------------------------------- block
  // What the block model takes each clock: every input as it is in that
  // clock (sampled at the edge that ends it).
  typedef struct {
    bit          rst_n;
    logic [7:0]  cmp;
    logic [7:0]  blank;
    bit          cycle;
    bit          ext;
    bit          cyc;
    bit          stb;
    bit          we;
    logic [11:2] adr;
    logic [3:0]  sel;
    logic [31:0] dat;
  } in_t;

  // The configuration registers.
  typedef struct {
    bit          ext_en;
    bit          ext_mode;
    logic [9:0]  irq_en;
    bit          en[8];
    bit          pol[8];
    bit          mode[8];
    int unsigned filt[8];
    logic [7:0]  mask[8];
    int unsigned len[8];
  } cfg_t;

  class ot_model #(
      int unsigned N_CH    = 4,
      int unsigned BLANK_N = 3
  );
    ot_chan_model chan[N_CH];
    ot_blank_model #(BLANK_N) blk;
    ot_latch_model #(N_CH) lch;
    cfg_t cfg;
    // Wishbone front end: the registered answer and read data.
    bit ack_r;
    bit err_r;
    logic [31:0] rdata_r;
    bit valid;  // a reset clock has been seen
    // Of the last step, for the benches: a request, its kind and answer.
    bit last_req;
    bit last_we;
    logic [11:0] last_addr;
    bit last_err;
    logic [31:0] last_rdata;
    // Values of the clock the state describes (before the step).
    logic [7:0] q_now;
    bit any_now;

    function new();
      for (int c = 0; c < N_CH; c++) chan[c] = new();
      blk   = new();
      lch   = new();
      valid = 1'b0;
      reset();
      valid = 1'b0;
    endfunction

    function void reset();
      foreach (chan[c]) chan[c].reset();
      blk.reset();
      lch.reset();
      cfg.ext_en   = 1'b0;
      cfg.ext_mode = 1'b0;
      cfg.irq_en   = '0;
      for (int c = 0; c < 8; c++) begin
        cfg.en[c]   = 1'b0;
        cfg.pol[c]  = 1'b0;
        cfg.mode[c] = 1'b0;
        cfg.filt[c] = 0;
        cfg.mask[c] = '0;
        cfg.len[c]  = 0;
      end
      ack_r = 1'b0;
      err_r = 1'b0;
      last_req = 1'b0;
      valid = 1'b1;
    endfunction

    // hold vector and a channel's held of this clock.
    function bit held(input int c);
      bit h;
      h = 1'b0;
      for (int w = 0; w < BLANK_N; w++) if (blk.hold[w] && cfg.mask[c][w]) h = 1'b1;
      return h;
    endfunction

    function logic [7:0] q_vec();
      logic [7:0] v;
      v = '0;
      for (int c = 0; c < N_CH; c++) v[c] = chan[c].q(cfg.en[c], cfg.pol[c], cfg.filt[c], held(c));
      return v;
    endfunction

    function bit irq();
      return |(lch.cause & cfg.irq_en);
    endfunction

    // Expected bus outputs in this clock, given its strobe.
    function bit ack_out(input bit cyc, input bit stb);
      return ack_r && cyc && stb;
    endfunction
    function bit err_out(input bit cyc, input bit stb);
      return err_r && cyc && stb;
    endfunction

    // Register decode of a request in this clock.
    function void decode(input bit we, input logic [11:0] addr, output bit err,
                         output logic [31:0] rdata);
      int unsigned idx;
      logic [7:0] q;
      err   = 1'b0;
      rdata = '0;
      q     = q_vec();
      if (addr == A_ID) begin
        rdata = ID_VALUE;
        err   = we;
      end else if (addr == A_CTRL) begin
        rdata[CTRL_EXT_EN]   = cfg.ext_en;
        rdata[CTRL_EXT_MODE] = cfg.ext_mode;
        err                  = we && lch.trip;
      end else if (addr == A_IRQ_EN) begin
        rdata[9:0] = cfg.irq_en;
      end else if (addr == A_CMD) begin
        rdata = '0;
      end else if (addr == A_STATUS) begin
        rdata[ST_TRIP]        = lch.trip;
        rdata[ST_LATCHED]     = lch.lat;
        rdata[ST_CBC]         = lch.cbc;
        rdata[ST_ACTIVE]      = (|q) || (cfg.ext_en && cur_ext);
        rdata[ST_CLR_REFUSED] = lch.refused;
        for (int w = 0; w < BLANK_N; w++) rdata[ST_OPEN+w] = blk.hold[w];
        err = we;
      end else if (addr == A_CAUSE) begin
        rdata[9:0] = lch.cause;
        err = we;
      end else if (addr == A_LIVE) begin
        rdata[7:0] = q;
        rdata[CB_EXT] = cfg.ext_en && cur_ext;
        err = we;
      end else if (addr == A_FIRST) begin
        rdata[3:0] = 4'(lch.first);
        err = we;
      end else if (addr == A_TRIP_CNT) begin
        rdata[15:0] = 16'(lch.count);
        err = we;
      end else if (addr >= A_CH_CFG && addr < A_CH_CFG + 12'(4 * N_CH) && addr[1:0] == 2'b00) begin
        idx = (addr - A_CH_CFG) >> 2;
        rdata[CFG_EN] = cfg.en[idx];
        rdata[CFG_POL] = cfg.pol[idx];
        rdata[CFG_MODE] = cfg.mode[idx];
        rdata[CFG_FILT+:8] = 8'(cfg.filt[idx]);
        for (int w = 0; w < BLANK_N; w++) rdata[CFG_MASK+w] = cfg.mask[idx][w];
        err = we && lch.trip;
      end else if (addr >= A_BLANK_LEN && addr < A_BLANK_LEN + 12'(4 * BLANK_N) &&
                   addr[1:0] == 2'b00) begin
        idx = (addr - A_BLANK_LEN) >> 2;
        rdata[7:0] = 8'(cfg.len[idx]);
        err = we && lch.trip;
      end else begin
        err = 1'b1;
      end
      if (err) rdata = '0;
    endfunction

    bit cur_ext;  // i_ext of the clock being stepped (for LIVE and ACTIVE)

    // To the next clock with the inputs of this clock.
    function void step(input in_t in);
      bit strobe;
      bit req;
      bit err;
      logic [31:0] rdata;
      logic [11:0] addr;
      latch_in_t lin;
      logic [7:0] q;
      bit held_v[N_CH];
      int unsigned len[BLANK_N];
      cfg_t nxt;
      if (!in.rst_n) begin
        reset();
        return;
      end
      cur_ext = in.ext;
      strobe = in.cyc && in.stb;
      req = strobe && !(ack_r || err_r);
      addr = {in.adr, 2'b00};
      err = 1'b0;
      rdata = '0;
      if (req) decode(in.we, addr, err, rdata);
      last_req = req;
      last_we = in.we;
      last_addr = addr;
      last_err = err;
      last_rdata = rdata;
      q = q_vec();
      q_now = q;
      for (int c = 0; c < N_CH; c++) held_v[c] = held(c);
      // The trip.
      lin.qual = q;
      lin.mode = '0;
      for (int c = 0; c < N_CH; c++) lin.mode[c] = cfg.mode[c];
      lin.ext = in.ext;
      lin.ext_en = cfg.ext_en;
      lin.ext_mode = cfg.ext_mode;
      lin.frc = 1'b0;
      lin.clear = 1'b0;
      lin.cnt_clr = 1'b0;
      if (req && in.we && !err && addr == A_CMD && in.sel[0]) begin
        lin.clear = in.dat[CMD_CLEAR];
        lin.frc = in.dat[CMD_FORCE];
        lin.cnt_clr = in.dat[CMD_CNT_CLR];
      end
      lin.cycle = in.cycle;
      any_now = |ot_latch_model#(N_CH)::causes(lin);
      // Configuration of the next clock.
      nxt = cfg;
      if (req && in.we && !err) write(nxt, addr, in.sel, in.dat);
      // Units step with this clock's configuration.
      for (int c = 0; c < N_CH; c++)
      chan[c].step(in.cmp[c], cfg.en[c], cfg.pol[c], cfg.filt[c], held_v[c]);
      for (int w = 0; w < BLANK_N; w++) len[w] = cfg.len[w];
      blk.step(in.blank[BLANK_N-1:0], len);
      lch.step(lin);
      cfg = nxt;
      // Front end.
      ack_r = req && !err;
      err_r = req && err;
      rdata_r = (req && !err && !in.we) ? rdata : '0;
    endfunction

    // A register write into the next configuration, by byte lane.
    function void write(inout cfg_t nxt, input logic [11:0] addr, input logic [3:0] sel,
                        input logic [31:0] dat);
      int unsigned idx;
      if (addr == A_CTRL) begin
        if (sel[0]) begin
          nxt.ext_en   = dat[CTRL_EXT_EN];
          nxt.ext_mode = dat[CTRL_EXT_MODE];
        end
      end else if (addr == A_IRQ_EN) begin
        if (sel[0]) for (int c = 0; c < N_CH; c++) nxt.irq_en[c] = dat[c];
        if (sel[1]) nxt.irq_en[9:8] = dat[9:8];
      end else if (addr >= A_CH_CFG && addr < A_CH_CFG + 12'(4 * N_CH)) begin
        idx = (addr - A_CH_CFG) >> 2;
        if (sel[0]) begin
          nxt.en[idx]   = dat[CFG_EN];
          nxt.pol[idx]  = dat[CFG_POL];
          nxt.mode[idx] = dat[CFG_MODE];
        end
        if (sel[1]) nxt.filt[idx] = dat[CFG_FILT+:8];
        if (sel[2]) for (int w = 0; w < BLANK_N; w++) nxt.mask[idx][w] = dat[CFG_MASK+w];
      end else if (addr >= A_BLANK_LEN && addr < A_BLANK_LEN + 12'(4 * BLANK_N)) begin
        idx = (addr - A_BLANK_LEN) >> 2;
        if (sel[0]) nxt.len[idx] = dat[7:0];
      end
    endfunction
  endclass

endpackage
