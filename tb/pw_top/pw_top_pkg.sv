// Clock-exact reference model of pw_pwm, written from doc/pw_pwm.rst: the
// register file behind the Wishbone front end, time base, compares, dead-time
// generators and output stage. Offsets, fields and reset values are typed
// here from the specification's register table, not taken from pw_pkg.
package pw_top_pkg;

  localparam int unsigned PHASES = 3;

  // Register byte offsets (Registers).
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_OUTEN = 12'h008;
  localparam logic [11:0] A_CFG = 12'h00C;
  localparam logic [11:0] A_POL = 12'h010;
  localparam logic [11:0] A_STATUS = 12'h014;
  localparam logic [11:0] A_IRQ_EN = 12'h018;
  localparam logic [11:0] A_CNT = 12'h01C;
  localparam logic [11:0] A_PHASE = 12'h020;
  localparam logic [11:0] A_PSC = 12'h040;
  localparam logic [11:0] A_PERIOD = 12'h044;
  localparam logic [11:0] A_CMP_U = 12'h048;
  localparam logic [11:0] A_CMP_V = 12'h04C;
  localparam logic [11:0] A_CMP_W = 12'h050;
  localparam logic [11:0] A_DT_RISE = 12'h054;
  localparam logic [11:0] A_DT_FALL = 12'h058;
  localparam logic [11:0] A_FORCE = 12'h05C;
  localparam logic [11:0] A_REP = 12'h060;
  localparam logic [11:0] A_PSC_ACT = 12'h080;
  localparam logic [11:0] A_PERIOD_ACT = 12'h084;
  localparam logic [11:0] A_CMP_U_ACT = 12'h088;
  localparam logic [11:0] A_CMP_V_ACT = 12'h08C;
  localparam logic [11:0] A_CMP_W_ACT = 12'h090;
  localparam logic [11:0] A_DT_RISE_ACT = 12'h094;
  localparam logic [11:0] A_DT_FALL_ACT = 12'h098;
  localparam logic [11:0] A_FORCE_ACT = 12'h09C;
  localparam logic [11:0] A_REP_CNT = 12'h0A0;
  localparam logic [31:0] ID_VALUE = 32'h5057_0100;

  // Every mapped offset, for the random drivers.
  localparam logic [11:0] MAPPED[27] = '{
      A_ID,
      A_CTRL,
      A_OUTEN,
      A_CFG,
      A_POL,
      A_STATUS,
      A_IRQ_EN,
      A_CNT,
      A_PHASE,
      A_PSC,
      A_PERIOD,
      A_CMP_U,
      A_CMP_V,
      A_CMP_W,
      A_DT_RISE,
      A_DT_FALL,
      A_FORCE,
      A_REP,
      A_PSC_ACT,
      A_PERIOD_ACT,
      A_CMP_U_ACT,
      A_CMP_V_ACT,
      A_CMP_W_ACT,
      A_DT_RISE_ACT,
      A_DT_FALL_ACT,
      A_FORCE_ACT,
      A_REP_CNT
  };

  // Status causes.
  localparam int unsigned S_UPD = 0;
  localparam int unsigned S_KILL = 1;
  localparam int unsigned S_REFUSED = 2;

  // Demand of a phase (Unit interfaces, pw_dem_e) and force values.
  localparam int unsigned DEM_OFF = 0;
  localparam int unsigned DEM_HIGH = 1;
  localparam int unsigned DEM_LOW = 2;
  localparam int unsigned F_NORMAL = 0;
  localparam int unsigned F_OFF = 1;
  localparam int unsigned F_HIGH = 2;
  localparam int unsigned F_LOW = 3;

  // Inputs of one clock (their values sampled at the edge that ends it).
  typedef struct {
    bit          rst_n;
    bit          cyc;
    bit          stb;
    bit          we;
    logic [11:0] adr;
    logic [3:0]  sel;
    logic [31:0] dat;
    bit          kill;
    bit          sync_in;
  } in_t;

  // What the step of one clock decided, for the benches' figures.
  typedef struct {
    bit req;
    bit err;
    bit tick;
    bit zero_step;
    bit peak_step;
    bit upd_event;
    bit load;
    bit sync_load;
    bit refused;
  } ev_t;

  class pw_model #(
      int unsigned CNT_W = 16,
      int unsigned DT_W  = 10
  );
    localparam int unsigned CNT_MAX = (1 << CNT_W) - 1;
    localparam int unsigned CMP_MASK = (1 << (CNT_W + 1)) - 1;
    localparam int unsigned DT_MASK = (1 << DT_W) - 1;

    longint unsigned clk;  // clock number of the state below
    bit valid;  // a reset clock has been seen

    // Registers in this clock.
    bit run;
    bit moe;
    bit mode_ud;
    int unsigned upd_sel;
    bit sync_en;
    bit [2:0] pol_h;
    bit [2:0] pol_l;
    bit [2:0] status;
    bit [2:0] irq_en;
    int unsigned phase_val;
    bit phase_dir;
    int unsigned rep;
    // Shadows and active copies: PSC, PERIOD, CMP U V W, DT_RISE, DT_FALL, FORCE.
    int unsigned psc_sh;
    int unsigned period_sh;
    int unsigned cmp_sh[PHASES];
    int unsigned dtr_sh;
    int unsigned dtf_sh;
    int unsigned force_sh;
    int unsigned psc;
    int unsigned period;
    int unsigned cmp[PHASES];
    int unsigned dtr;
    int unsigned dtf;
    int unsigned force_act;
    // Time base.
    int unsigned cnt;
    bit dir;  // 1 down
    int unsigned psc_cnt;
    int unsigned rep_cnt;
    // Compare, dead time, outputs.
    int unsigned dem[PHASES];
    int unsigned run_level[PHASES];  // effective demand of the previous clock
    longint unsigned run_start[PHASES];  // first clock of that run
    int unsigned run_d[PHASES];  // its delay
    bit run_fresh[PHASES];  // the previous clock was a reset clock
    bit on_h[PHASES];  // generator sides in this clock
    bit on_l[PHASES];
    bit act_h[PHASES];  // outputs active in this clock
    bit act_l[PHASES];
    bit [2:0] pwm_h;
    bit [2:0] pwm_l;
    bit [2:0] edge_out;
    bit sync_zero;
    bit sync_peak;
    bit irq;
    // Wishbone front end.
    bit ack;
    bit err;
    logic [31:0] rdata;
    bit rdata_valid;  // a read was answered with ACK in this clock
    // The effective demand of this clock, as the monitor sees it.
    int unsigned eff[PHASES];
    ev_t ev;  // what the step into this clock decided

    function new();
      clk   = 0;
      valid = 1'b0;
      do_reset();
    endfunction

    function void do_reset();
      run = 1'b0;
      moe = 1'b0;
      mode_ud = 1'b0;
      upd_sel = 0;
      sync_en = 1'b0;
      pol_h = '0;
      pol_l = '0;
      status = '0;
      irq_en = '0;
      phase_val = 0;
      phase_dir = 1'b0;
      rep = 0;
      psc_sh = 0;
      period_sh = CNT_MAX;
      dtr_sh = 0;
      dtf_sh = 0;
      force_sh = 0;
      psc = 0;
      period = CNT_MAX;
      dtr = 0;
      dtf = 0;
      force_act = 0;
      cnt = 0;
      dir = 1'b0;
      psc_cnt = 0;
      rep_cnt = 0;
      for (int ph = 0; ph < PHASES; ph++) begin
        cmp_sh[ph] = 0;
        cmp[ph] = 0;
        dem[ph] = DEM_OFF;
        run_level[ph] = DEM_OFF;
        run_start[ph] = 0;
        run_d[ph] = 0;
        run_fresh[ph] = 1'b1;
        on_h[ph] = 1'b0;
        on_l[ph] = 1'b0;
        act_h[ph] = 1'b0;
        act_l[ph] = 1'b0;
        eff[ph] = DEM_OFF;
      end
      pwm_h = '0;
      pwm_l = '0;
      edge_out = '0;
      sync_zero = 1'b0;
      sync_peak = 1'b0;
      irq = 1'b0;
      ack = 1'b0;
      err = 1'b0;
      rdata = '0;
      rdata_valid = 1'b0;
      ev = '{default: 0};
    endfunction

    function int unsigned force_of(int ph);
      return (force_act >> (4 * ph)) & 3;
    endfunction

    // Register read value in this clock (offset known to be mapped).
    function logic [31:0] read_value(logic [11:0] adr, bit kill_now);
      logic [31:0] value;
      value = '0;
      case (adr)
        A_ID: value = ID_VALUE;
        A_CTRL: value[0] = run;
        A_OUTEN: value[0] = moe;
        A_CFG: value = 32'(mode_ud) | (32'(upd_sel) << 1) | (32'(sync_en) << 4);
        A_POL: value = 32'(pol_h) | (32'(pol_l) << 4);
        A_STATUS: value = 32'(status) | (32'(kill_now) << 8);
        A_IRQ_EN: value = 32'(irq_en);
        A_CNT: value = 32'(cnt) | (32'(dir) << 31);
        A_PHASE: value = 32'(phase_val) | (32'(phase_dir) << 31);
        A_PSC: value = 32'(psc_sh);
        A_PERIOD: value = 32'(period_sh);
        A_CMP_U: value = 32'(cmp_sh[0]);
        A_CMP_V: value = 32'(cmp_sh[1]);
        A_CMP_W: value = 32'(cmp_sh[2]);
        A_DT_RISE: value = 32'(dtr_sh);
        A_DT_FALL: value = 32'(dtf_sh);
        A_FORCE: value = 32'(force_sh);
        A_REP: value = 32'(rep);
        A_PSC_ACT: value = 32'(psc);
        A_PERIOD_ACT: value = 32'(period);
        A_CMP_U_ACT: value = 32'(cmp[0]);
        A_CMP_V_ACT: value = 32'(cmp[1]);
        A_CMP_W_ACT: value = 32'(cmp[2]);
        A_DT_RISE_ACT: value = 32'(dtr);
        A_DT_FALL_ACT: value = 32'(dtf);
        A_FORCE_ACT: value = 32'(force_act);
        A_REP_CNT: value = 32'(rep_cnt);
        default: value = '0;
      endcase
      return value;
    endfunction

    static function bit is_mapped(logic [11:0] adr);
      foreach (MAPPED[k]) if (MAPPED[k] == adr) return 1'b1;
      return 1'b0;
    endfunction

    static function bit is_read_only(logic [11:0] adr);
      return (adr == A_ID) || (adr >= A_PSC_ACT && adr <= A_REP_CNT);
    endfunction

    // Would a write of these lanes to this offset be ERR in this clock?
    function bit write_err(logic [11:0] adr, logic [31:0] dat, logic [3:0] sel, bit kill_now);
      logic [31:0] merged = merge(adr, dat, sel, kill_now);
      if (!is_mapped(adr) || is_read_only(adr)) return 1'b1;
      if ((adr == A_CFG || adr == A_CNT) && run) return 1'b1;
      if (adr == A_CFG && merged[2:1] == 2'd3) return 1'b1;
      if (adr == A_POL && moe) return 1'b1;
      if (adr == A_PERIOD && (merged & CNT_MAX) == 0) return 1'b1;
      return 1'b0;
    endfunction

    // The written value after the byte-lane merge with the register's value.
    function logic [31:0] merge(logic [11:0] adr, logic [31:0] dat, logic [3:0] sel, bit kill_now);
      logic [31:0] cur = read_value(adr, kill_now);
      logic [31:0] value;
      for (int lane = 0; lane < 4; lane++)
      value[8*lane+:8] = sel[lane] ? dat[8*lane+:8] : cur[8*lane+:8];
      return value;
    endfunction

    // The model of one clock: in holds the inputs of clock clk; afterwards
    // the state is that of clock clk + 1.
    function void step(in_t in);
      bit                 req;
      bit                 req_err;
      bit                 wr;
      logic        [31:0] merged;
      logic        [31:0] rd_value;
      bit                 en_nxt;
      bit                 refused;
      bit                 tick;
      bit                 zero_step;
      bit                 peak_step;
      bit                 candidate;
      bit                 upd_event;
      bit                 load;
      bit                 sync_load;
      int unsigned        p_next;
      int unsigned        cnt_nxt;
      bit                 dir_nxt;
      int unsigned        psc_cnt_nxt;
      int unsigned        rep_cnt_nxt;
      int unsigned        dem_nxt     [PHASES];
      bit                 on_h_nxt    [PHASES];
      bit                 on_l_nxt    [PHASES];
      bit                 act_h_nxt   [PHASES];
      bit                 act_l_nxt   [PHASES];
      bit          [ 2:0] status_set;
      bit          [ 2:0] status_clr;
      bit                 refl;
      int unsigned        e;
      bit                 cnt_wr;

      clk++;
      if (!in.rst_n) begin
        do_reset();
        valid = 1'b1;
        return;
      end

      // Wishbone request of this clock (cm_wb_regif: the response clock is
      // never a request).
      req = in.cyc && in.stb && !(ack || err);
      wr = 1'b0;
      req_err = 1'b0;
      rd_value = '0;
      merged = '0;
      if (req) begin
        if (in.we) begin
          req_err = write_err(in.adr, in.dat, in.sel, in.kill);
          wr = !req_err;
          merged = merge(in.adr, in.dat, in.sel, in.kill);
        end else begin
          req_err = !is_mapped(in.adr);
          if (!req_err) rd_value = read_value(in.adr, in.kill);
        end
      end
      cnt_wr  = wr && in.adr == A_CNT;

      // Main enable of the next clock.
      refused = 1'b0;
      en_nxt  = moe;
      if (in.kill) en_nxt = 1'b0;
      else if (wr && in.adr == A_OUTEN && in.sel[0] && in.dat[0]) en_nxt = 1'b1;
      if (wr && in.adr == A_OUTEN && in.sel[0] && !in.dat[0]) en_nxt = 1'b0;
      if (wr && in.adr == A_OUTEN && in.sel[0] && in.dat[0] && in.kill) refused = 1'b1;

      // Time base.
      tick = run && (psc_cnt == psc);
      sync_load = sync_en && in.sync_in;
      zero_step = 1'b0;
      peak_step = 1'b0;
      cnt_nxt = cnt;
      dir_nxt = dir;
      if (tick && !sync_load) begin
        if (!mode_ud) begin
          if (cnt >= period) zero_step = 1'b1;
          else if (cnt + 1 == period) peak_step = 1'b1;
        end else begin
          if (!dir && cnt + 1 >= period) peak_step = 1'b1;
          else if (dir && cnt <= 1) zero_step = 1'b1;
        end
      end
      if (!mode_ud) candidate = zero_step;
      else
        candidate = (upd_sel == 0 && zero_step) || (upd_sel == 1 && peak_step) ||
            (upd_sel == 2 && (zero_step || peak_step));
      upd_event = candidate && (rep_cnt == 0);
      load = upd_event || !run;
      p_next = upd_event ? period_sh : period;
      if (tick && !sync_load) begin
        if (!mode_ud) begin
          dir_nxt = 1'b0;
          if (zero_step) cnt_nxt = 0;
          else if (peak_step) cnt_nxt = period;
          else cnt_nxt = cnt + 1;
        end else begin
          if (peak_step) begin
            cnt_nxt = p_next;
            dir_nxt = 1'b1;
          end else if (zero_step) begin
            cnt_nxt = 0;
            dir_nxt = 1'b0;
          end else if (!dir) begin
            cnt_nxt = cnt + 1;
          end else begin
            cnt_nxt = cnt - 1;
          end
        end
      end
      if (sync_load) begin
        cnt_nxt = phase_val;
        dir_nxt = phase_dir;
      end
      if (cnt_wr) begin
        cnt_nxt = merged & CNT_MAX;
        dir_nxt = merged[31];
      end
      if (!run || sync_load) psc_cnt_nxt = 0;
      else psc_cnt_nxt = tick ? 0 : psc_cnt + 1;
      if (!run) rep_cnt_nxt = rep;
      else if (candidate) rep_cnt_nxt = (rep_cnt == 0) ? rep : rep_cnt - 1;
      else rep_cnt_nxt = rep_cnt;

      // Compare: demand of the next clock from this clock's counter.
      for (int ph = 0; ph < PHASES; ph++) begin
        // Counting down: c <= C, and a compare of 0 is never high.
        if (mode_ud && dir) refl = (cnt <= cmp[ph]) && (cmp[ph] != 0);
        else refl = (cnt < cmp[ph]);
        case (force_of(
            ph
        ))
          F_NORMAL: dem_nxt[ph] = refl ? DEM_HIGH : DEM_LOW;
          F_OFF: dem_nxt[ph] = DEM_OFF;
          F_HIGH: dem_nxt[ph] = DEM_HIGH;
          default: dem_nxt[ph] = DEM_LOW;
        endcase
      end

      // Dead-time generators: effective demand of this clock, runs, sides of
      // the next clock.
      for (int ph = 0; ph < PHASES; ph++) begin
        e = en_nxt ? dem[ph] : DEM_OFF;
        eff[ph] = e;
        if (run_fresh[ph] || e != run_level[ph]) begin
          run_start[ph] = clk - 1;  // this clock's number
          run_d[ph] = (e == DEM_HIGH) ? dtr : ((e == DEM_LOW) ? dtf : 0);
        end
        run_level[ph] = e;
        run_fresh[ph] = 1'b0;
        on_h_nxt[ph]  = (e == DEM_HIGH) && ((clk - 1) - run_start[ph] >= longint'(run_d[ph]));
        on_l_nxt[ph]  = (e == DEM_LOW) && ((clk - 1) - run_start[ph] >= longint'(run_d[ph]));
        act_h_nxt[ph] = on_h_nxt[ph] && en_nxt;
        act_l_nxt[ph] = on_l_nxt[ph] && en_nxt;
      end

      // Status of the next clock.
      status_set = '0;
      status_set[S_UPD] = upd_event;
      status_set[S_KILL] = in.kill;
      status_set[S_REFUSED] = refused;
      status_clr = (wr && in.adr == A_STATUS && in.sel[0]) ? in.dat[2:0] : 3'b000;

      // ---- commit: registers of the next clock.
      ev.req = req;
      ev.err = req_err;
      ev.tick = tick;
      ev.zero_step = zero_step;
      ev.peak_step = peak_step;
      ev.upd_event = upd_event;
      ev.load = load;
      ev.sync_load = sync_load;
      ev.refused = refused;

      if (load) begin
        psc = psc_sh;
        period = period_sh;
        for (int ph = 0; ph < PHASES; ph++) cmp[ph] = cmp_sh[ph];
        dtr = dtr_sh;
        dtf = dtf_sh;
        force_act = force_sh;
      end
      status = (status & ~status_clr) | status_set;
      if (wr) begin
        case (in.adr)
          A_CTRL: run = merged[0];
          A_CFG: begin
            mode_ud = merged[0];
            upd_sel = merged[2:1];
            sync_en = merged[4];
          end
          A_POL: begin
            pol_h = merged[2:0];
            pol_l = merged[6:4];
          end
          A_IRQ_EN: irq_en = merged[2:0];
          A_PHASE: begin
            phase_val = merged & CNT_MAX;
            phase_dir = merged[31];
          end
          A_PSC: psc_sh = merged[7:0];
          A_PERIOD: period_sh = merged & CNT_MAX;
          A_CMP_U: cmp_sh[0] = merged & CMP_MASK;
          A_CMP_V: cmp_sh[1] = merged & CMP_MASK;
          A_CMP_W: cmp_sh[2] = merged & CMP_MASK;
          A_DT_RISE: dtr_sh = merged & DT_MASK;
          A_DT_FALL: dtf_sh = merged & DT_MASK;
          A_FORCE: force_sh = merged & 32'h0000_0333;
          A_REP: rep = merged[7:0];
          default: ;
        endcase
      end
      moe = en_nxt;
      cnt = cnt_nxt;
      dir = dir_nxt;
      psc_cnt = psc_cnt_nxt;
      rep_cnt = rep_cnt_nxt;
      sync_zero = zero_step;
      sync_peak = peak_step;
      for (int ph = 0; ph < PHASES; ph++) begin
        dem[ph] = dem_nxt[ph];
        edge_out[ph] = (act_h_nxt[ph] && !act_h[ph]) || (act_l_nxt[ph] && !act_l[ph]);
        on_h[ph] = on_h_nxt[ph];
        on_l[ph] = on_l_nxt[ph];
        act_h[ph] = act_h_nxt[ph];
        act_l[ph] = act_l_nxt[ph];
        pwm_h[ph] = act_h_nxt[ph] ^ pol_h[ph];
        pwm_l[ph] = act_l_nxt[ph] ^ pol_l[ph];
      end
      irq = |(status & irq_en);
      ack = req && !req_err;
      err = req && req_err;
      rdata = rd_value;
      rdata_valid = req && !req_err && !in.we;
    endfunction

    // This clock is an update event, if no sync load replaces its step.
    function bit upd_now();
      bit tick = run && (psc_cnt == psc);
      bit zero_step = 1'b0;
      bit peak_step = 1'b0;
      if (tick && !mode_ud) begin
        zero_step = (cnt >= period);
        peak_step = !zero_step && (cnt + 1 == period);
      end else if (tick) begin
        peak_step = !dir && (cnt + 1 >= period);
        zero_step = dir && (cnt <= 1);
      end
      if (!mode_ud) return zero_step && (rep_cnt == 0);
      return ((upd_sel == 0 && zero_step) || (upd_sel == 1 && peak_step) ||
              (upd_sel == 2 && (zero_step || peak_step))) && (rep_cnt == 0);
    endfunction

  endclass

endpackage
