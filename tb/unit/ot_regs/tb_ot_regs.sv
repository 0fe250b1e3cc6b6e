// Unit bench of ot_regs against a register model typed from the ot_trip
// specification (Register map, Unit ports): random reads and writes of every
// offset with random byte lanes, unmapped and read-only accesses, writes while
// tripped, abandoned requests and resets in operation, with the status inputs
// random in every clock; every configuration output, command pulse and
// answer is compared in every clock.
module tb_ot_regs
  import ot_top_pkg::*;
#(
    parameter int unsigned N_CH    = 4,
    parameter int unsigned BLANK_N = 3
);
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 20;
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;

  logic                            clk;
  logic                            rst_n;
  logic                            st_trip;
  logic                            st_lat;
  logic                            st_cbc;
  logic [     N_CH:0]              st_live;
  logic                            st_refused;
  logic [   N_CH+1:0]              st_cause;
  logic [        3:0]              st_first;
  logic [       15:0]              st_count;
  logic [BLANK_N-1:0]              st_hold;
  logic [   N_CH-1:0]              ch_en;
  logic [   N_CH-1:0]              ch_pol;
  logic [   N_CH-1:0]              ch_mode;
  logic [   N_CH-1:0][        7:0] ch_filt;
  logic [   N_CH-1:0][BLANK_N-1:0] ch_mask;
  logic [BLANK_N-1:0][        7:0] blank_len;
  logic                            ext_en;
  logic                            ext_mode;
  logic [   N_CH+1:0]              irq_en;
  logic                            clear;
  logic                            frc;
  logic                            cnt_clr;

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  rt_wb_if wb (.clk(clk));

  ot_regs #(
      .N_CH   (N_CH),
      .BLANK_N(BLANK_N)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_wb_cyc     (wb.cyc),
      .i_wb_stb     (wb.stb),
      .i_wb_we      (wb.we),
      .i_wb_adr     (wb.adr),
      .i_wb_sel     (wb.sel),
      .i_wb_dat     (wb.dat_w),
      .o_wb_dat     (wb.dat_r),
      .o_wb_ack     (wb.ack),
      .o_wb_err     (wb.err),
      .i_trip       (st_trip),
      .i_lat        (st_lat),
      .i_cbc        (st_cbc),
      .i_live       (st_live),
      .i_clr_refused(st_refused),
      .i_cause      (st_cause),
      .i_first      (st_first),
      .i_count      (st_count),
      .i_hold       (st_hold),
      .o_ch_en      (ch_en),
      .o_ch_pol     (ch_pol),
      .o_ch_mode    (ch_mode),
      .o_ch_filt    (ch_filt),
      .o_ch_mask    (ch_mask),
      .o_blank_len  (blank_len),
      .o_ext_en     (ext_en),
      .o_ext_mode   (ext_mode),
      .o_irq_en     (irq_en),
      .o_clear      (clear),
      .o_force      (frc),
      .o_cnt_clr    (cnt_clr)
  );

  rt_wb_checker u_wb_chk (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cyc  (wb.cyc),
      .i_stb  (wb.stb),
      .i_we   (wb.we),
      .i_adr  (wb.adr),
      .i_sel  (wb.sel),
      .i_dat_w(wb.dat_w),
      .i_dat_r(wb.dat_r),
      .i_ack  (wb.ack),
      .i_err  (wb.err)
  );

  clocking cb_s @(posedge clk);
    default input #1step;
    input rst_n;
    input cyc = wb.cyc;
    input stb = wb.stb;
    input we = wb.we;
    input adr = wb.adr;
    input sel = wb.sel;
    input dat_w = wb.dat_w;
    input dat_r = wb.dat_r;
    input ack = wb.ack;
    input err = wb.err;
    input st_trip;
    input st_lat;
    input st_cbc;
    input st_live;
    input st_refused;
    input st_cause;
    input st_first;
    input st_count;
    input st_hold;
    input ch_en;
    input ch_pol;
    input ch_mode;
    input ch_filt;
    input ch_mask;
    input blank_len;
    input ext_en;
    input ext_mode;
    input irq_en;
    input clear;
    input frc;
    input cnt_clr;
  endclocking

  // The model: configuration, the answer register of the front end.
  cfg_t cfg;
  bit ack_r;
  bit err_r;
  bit read_r;
  logic [31:0] rdata_r;
  bit valid;
  int unsigned n_checks;
  int unsigned n_fail;
  int unsigned n_err;
  int unsigned n_cmd;
  longint unsigned clock;

  function automatic void fail(string what);
    n_fail++;
    $error("%s", what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: stopped after %0d mismatches", n_fail);
      $finish;
    end
  endfunction

  function automatic void cfg_reset();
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
  endfunction

  // Register order (bits 0-7 channels, 8 i_ext, 9 force) from the unit's.
  function automatic logic [9:0] to_reg(input logic [N_CH+1:0] v);
    logic [9:0] r;
    r = '0;
    for (int c = 0; c < int'(N_CH); c++) r[c] = v[c];
    r[CB_EXT]   = v[N_CH];
    r[CB_FORCE] = v[N_CH+1];
    return r;
  endfunction

  function automatic bit is_ch(input logic [11:0] a, output int unsigned idx);
    idx = (a - A_CH_CFG) >> 2;
    return a >= A_CH_CFG && a < A_CH_CFG + 12'(4 * N_CH);
  endfunction

  function automatic bit is_len(input logic [11:0] a, output int unsigned idx);
    idx = (a - A_BLANK_LEN) >> 2;
    return a >= A_BLANK_LEN && a < A_BLANK_LEN + 12'(4 * BLANK_N);
  endfunction

  // Answer and read data of a request in this clock.
  function automatic void decode(input bit we, input logic [11:0] a, output bit err,
                                 output logic [31:0] rd);
    int unsigned idx;
    logic [9:0] live;
    err  = 1'b0;
    rd   = '0;
    live = to_reg({1'b0, cb_s.st_live});
    if (a == A_ID) begin
      rd  = ID_VALUE;
      err = we;
    end else if (a == A_CTRL) begin
      rd  = {30'd0, cfg.ext_mode, cfg.ext_en};
      err = we && cb_s.st_trip;
    end else if (a == A_IRQ_EN) begin
      rd = 32'(cfg.irq_en);
    end else if (a == A_CMD) begin
      rd = '0;
    end else if (a == A_STATUS) begin
      rd[ST_TRIP] = cb_s.st_trip;
      rd[ST_LATCHED] = cb_s.st_lat;
      rd[ST_CBC] = cb_s.st_cbc;
      rd[ST_ACTIVE] = |cb_s.st_live;
      rd[ST_CLR_REFUSED] = cb_s.st_refused;
      rd[ST_OPEN+:8] = 8'(cb_s.st_hold);
      err = we;
    end else if (a == A_CAUSE) begin
      rd  = 32'(to_reg(cb_s.st_cause));
      err = we;
    end else if (a == A_LIVE) begin
      rd  = {23'd0, live[8:0]};
      err = we;
    end else if (a == A_FIRST) begin
      rd  = 32'(cb_s.st_first);
      err = we;
    end else if (a == A_TRIP_CNT) begin
      rd  = 32'(cb_s.st_count);
      err = we;
    end else if (is_ch(a, idx)) begin
      rd[CFG_EN] = cfg.en[idx];
      rd[CFG_POL] = cfg.pol[idx];
      rd[CFG_MODE] = cfg.mode[idx];
      rd[CFG_FILT+:8] = 8'(cfg.filt[idx]);
      rd[CFG_MASK+:8] = cfg.mask[idx] & 8'((1 << BLANK_N) - 1);
      err = we && cb_s.st_trip;
    end else if (is_len(a, idx)) begin
      rd  = 32'(cfg.len[idx]);
      err = we && cb_s.st_trip;
    end else begin
      err = 1'b1;
    end
    if (err) rd = '0;
  endfunction

  always @(cb_s) begin
    bit strobe;
    bit req;
    bit err;
    logic [31:0] rd;
    logic [11:0] a;
    cfg_t nxt;
    logic [N_CH+1:0] irq_nxt;
    bit exp_clear;
    bit exp_force;
    bit exp_cnt_clr;
    string what;
    int unsigned idx;
    clock++;
    strobe = cb_s.cyc && cb_s.stb;
    a = {cb_s.adr, 2'b00};
    err = 1'b0;
    rd = '0;
    req = strobe && !(ack_r || err_r);
    if (req) decode(cb_s.we, a, err, rd);
    nxt = cfg;
    exp_clear = 1'b0;
    exp_force = 1'b0;
    exp_cnt_clr = 1'b0;
    if (req && cb_s.we && !err) begin
      if (a == A_CTRL && cb_s.sel[0]) begin
        nxt.ext_en   = cb_s.dat_w[CTRL_EXT_EN];
        nxt.ext_mode = cb_s.dat_w[CTRL_EXT_MODE];
      end
      if (a == A_IRQ_EN) begin
        if (cb_s.sel[0]) for (int c = 0; c < int'(N_CH); c++) nxt.irq_en[c] = cb_s.dat_w[c];
        if (cb_s.sel[1]) nxt.irq_en[9:8] = cb_s.dat_w[9:8];
      end
      if (a == A_CMD && cb_s.sel[0]) begin
        exp_clear   = cb_s.dat_w[CMD_CLEAR];
        exp_force   = cb_s.dat_w[CMD_FORCE];
        exp_cnt_clr = cb_s.dat_w[CMD_CNT_CLR];
      end
      if (is_ch(a, idx)) begin
        if (cb_s.sel[0]) begin
          nxt.en[idx]   = cb_s.dat_w[CFG_EN];
          nxt.pol[idx]  = cb_s.dat_w[CFG_POL];
          nxt.mode[idx] = cb_s.dat_w[CFG_MODE];
        end
        if (cb_s.sel[1]) nxt.filt[idx] = cb_s.dat_w[CFG_FILT+:8];
        if (cb_s.sel[2]) nxt.mask[idx] = cb_s.dat_w[CFG_MASK+:8] & 8'((1 << BLANK_N) - 1);
      end
      if (is_len(a, idx) && cb_s.sel[0]) nxt.len[idx] = cb_s.dat_w[7:0];
    end
    for (int c = 0; c < int'(N_CH); c++) irq_nxt[c] = nxt.irq_en[c];
    irq_nxt[N_CH]   = nxt.irq_en[CB_EXT];
    irq_nxt[N_CH+1] = nxt.irq_en[CB_FORCE];
    if (valid && cb_s.rst_n === 1'b1) begin
      what = "";
      n_checks++;
      if (cb_s.ack !== (ack_r && strobe) || cb_s.err !== (err_r && strobe))
        what = {
          what,
          $sformatf(
              " ack=%b err=%b exp %b %b", cb_s.ack, cb_s.err, ack_r && strobe, err_r && strobe
          )
        };
      if (ack_r && strobe && read_r && cb_s.dat_r !== rdata_r)
        what = {what, $sformatf(" read %h exp %h", cb_s.dat_r, rdata_r)};
      for (int c = 0; c < int'(N_CH); c++) begin
        if (cb_s.ch_en[c] !== cfg.en[c] || cb_s.ch_pol[c] !== cfg.pol[c] ||
            cb_s.ch_mode[c] !== cfg.mode[c] || cb_s.ch_filt[c] !== 8'(cfg.filt[c]) ||
            cb_s.ch_mask[c] !== BLANK_N'(cfg.mask[c]))
          what = {what, $sformatf(" CH_CFG[%0d] outputs", c)};
      end
      for (int w = 0; w < int'(BLANK_N); w++)
      if (cb_s.blank_len[w] !== 8'(cfg.len[w])) what = {what, $sformatf(" BLANK_LEN[%0d]", w)};
      if (cb_s.ext_en !== cfg.ext_en || cb_s.ext_mode !== cfg.ext_mode)
        what = {what, " CTRL outputs"};
      if (cb_s.irq_en !== irq_nxt)
        what = {what, $sformatf(" o_irq_en=%b exp %b", cb_s.irq_en, irq_nxt)};
      if (cb_s.clear !== exp_clear || cb_s.frc !== exp_force || cb_s.cnt_clr !== exp_cnt_clr)
        what = {
          what,
          $sformatf(
              " commands %b%b%b exp %b%b%b",
              cb_s.clear,
              cb_s.frc,
              cb_s.cnt_clr,
              exp_clear,
              exp_force,
              exp_cnt_clr
          )
        };
      if (what != "") fail($sformatf("clock %0d:%s", clock, what));
      if (exp_clear || exp_force || exp_cnt_clr) n_cmd++;
      if (req && err) n_err++;
    end
    if (cb_s.rst_n !== 1'b1) begin
      cfg_reset();
      ack_r = 1'b0;
      err_r = 1'b0;
      valid = 1'b1;
    end else begin
      cfg = nxt;
      ack_r = req && !err;
      err_r = req && err;
      read_r = req && !cb_s.we;
      rdata_r = rd;
    end
  end

  // Status inputs change at random one time unit after every edge.
  bit stim_on;
  always @(posedge clk) begin
    if (stim_on) begin
      #1;
      st_trip = ($urandom % 3 == 0);
      st_lat = 1'($urandom);
      st_cbc = 1'($urandom);
      st_live = (N_CH + 1)'($urandom);
      st_refused = 1'($urandom);
      st_cause = (N_CH + 2)'($urandom);
      st_first = 4'($urandom);
      st_count = 16'($urandom);
      st_hold = BLANK_N'($urandom);
    end
  end

  function automatic logic [11:0] rnd_addr();
    int unsigned r;
    r = $urandom % 100;
    if (r < 30) return A_CH_CFG + 12'(4 * ($urandom % 8));
    if (r < 45) return A_BLANK_LEN + 12'(4 * ($urandom % 8));
    if (r < 90) return 12'(4 * ($urandom % 10));
    return 12'(4 * ($urandom % 1024));
  endfunction

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
  end

  initial begin
    int unsigned seed;
    int unsigned ops;
    int unsigned problems;
    logic [31:0] v;
    logic e;
    bit seen;
    seed = 1;
    ops = 20000;
    n_checks = 0;
    n_fail = 0;
    n_err = 0;
    n_cmd = 0;
    clock = 0;
    valid = 1'b0;
    stim_on = 1'b0;
    cfg_reset();
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    void'($value$plusargs("ops=%d", ops));
    $display("parameters: N_CH %0d BLANK_N %0d, seed %0d", N_CH, BLANK_N, seed);
    rst_n = 1'b0;
    st_trip = 1'b0;
    st_lat = 1'b0;
    st_cbc = 1'b0;
    st_live = '0;
    st_refused = 1'b0;
    st_cause = '0;
    st_first = '0;
    st_count = '0;
    st_hold = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    stim_on = 1'b1;
    #2;
    for (int i = 0; i < int'(ops); i++) begin
      logic [11:0] a;
      logic [31:0] d;
      int unsigned r;
      a = rnd_addr();
      d = $urandom;
      r = $urandom % 100;
      if (r < 40) wb.wb_read(a, v, e);
      else if (r < 96) wb.wb_write(a, d, ($urandom % 3 == 0) ? 4'($urandom) : 4'hF, e);
      else wb.wb_abort(1'($urandom), a, d, 4'($urandom), 1'($urandom), seen);
      wb.idle_clocks = $urandom % 2;
      if ($urandom % 1000 == 0) begin
        @(posedge clk);
        #1 rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
      end
    end
    wb.idle_clocks = 0;
    repeat (10) @(posedge clk);
    problems = u_wb_chk.report();
    if (problems != 0) fail("Wishbone protocol checker found problems");
    $display("checks: %0d clocks, %0d ERR, %0d command writes", n_checks, n_err, n_cmd);
    if (n_err < 100 || n_cmd < 100) fail("too few ERR answers or command writes");
    if (n_fail == 0) $display("TEST PASSED: regs, %0d checks", n_checks);
    else $display("TEST FAILED: regs, %0d mismatch(es) in %0d checks", n_fail, n_checks);
    $finish;
  end

endmodule
