// Unit bench of ot_latch against the trip model of ot_top_pkg (ot_trip
// specification, Trip, Clear, Sticky causes): causes in both modes, i_cycle,
// clears (accepted and refused), forces, count clears, saturation of the trip
// count, interrupt enables, resets in operation; every output is compared in
// every clock. Causes inside the unit: channels [N_CH-1:0], i_ext at N_CH, the
// force at N_CH + 1.
module tb_ot_latch
  import ot_top_pkg::*;
#(
    parameter int unsigned N_CH = 4
);
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 20;
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;

  logic            clk;
  logic            rst_n;
  logic [N_CH-1:0] qual;
  logic [N_CH-1:0] mode;
  logic            ext;
  logic            ext_en;
  logic            ext_mode;
  logic            frc;
  logic            clear;
  logic            cnt_clr;
  logic            cycle;
  logic [N_CH+1:0] irq_en;
  logic            trip;
  logic            lat;
  logic            cbc;
  logic [  N_CH:0] live;
  logic            clr_refused;
  logic [N_CH+1:0] cause;
  logic [     3:0] first;
  logic [    15:0] count;
  logic            irq;

  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  ot_latch #(
      .N_CH(N_CH)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_qual       (qual),
      .i_mode       (mode),
      .i_ext        (ext),
      .i_ext_en     (ext_en),
      .i_ext_mode   (ext_mode),
      .i_force      (frc),
      .i_clear      (clear),
      .i_cnt_clr    (cnt_clr),
      .i_cycle      (cycle),
      .i_irq_en     (irq_en),
      .o_trip       (trip),
      .o_lat        (lat),
      .o_cbc        (cbc),
      .o_live       (live),
      .o_clr_refused(clr_refused),
      .o_cause      (cause),
      .o_first      (first),
      .o_count      (count),
      .o_irq        (irq)
  );

  clocking cb_s @(posedge clk);
    default input #1step;
    input rst_n;
    input qual;
    input mode;
    input ext;
    input ext_en;
    input ext_mode;
    input frc;
    input clear;
    input cnt_clr;
    input cycle;
    input irq_en;
    input trip;
    input lat;
    input cbc;
    input live;
    input clr_refused;
    input cause;
    input first;
    input count;
    input irq;
  endclocking

  ot_latch_model #(N_CH) mdl;
  bit valid;
  bit exp_irq;
  int unsigned n_checks;
  int unsigned n_fail;
  int unsigned n_ok;
  int unsigned n_refused;
  int unsigned n_rises;
  longint unsigned clock;

  function automatic void fail(string what);
    n_fail++;
    $error("%s", what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: stopped after %0d mismatches", n_fail);
      $finish;
    end
  endfunction

  // Register order (model) to the unit's order.
  function automatic logic [N_CH+1:0] to_unit(input logic [9:0] v);
    logic [N_CH+1:0] u;
    for (int c = 0; c < int'(N_CH); c++) u[c] = v[c];
    u[N_CH]   = v[CB_EXT];
    u[N_CH+1] = v[CB_FORCE];
    return u;
  endfunction

  always @(cb_s) begin
    latch_in_t in;
    logic [N_CH:0] exp_live;
    string what;
    clock++;
    in.qual = '0;
    in.mode = '0;
    for (int c = 0; c < int'(N_CH); c++) begin
      in.qual[c] = cb_s.qual[c];
      in.mode[c] = cb_s.mode[c];
    end
    in.ext = cb_s.ext;
    in.ext_en = cb_s.ext_en;
    in.ext_mode = cb_s.ext_mode;
    in.frc = cb_s.frc;
    in.clear = cb_s.clear;
    in.cnt_clr = cb_s.cnt_clr;
    in.cycle = cb_s.cycle;
    if (valid) begin
      what = "";
      n_checks++;
      exp_live = {cb_s.ext && cb_s.ext_en, cb_s.qual};
      if (cb_s.trip !== mdl.trip || cb_s.lat !== mdl.lat || cb_s.cbc !== mdl.cbc)
        what = {
          what,
          $sformatf(
              " trip/lat/cbc=%b%b%b exp %b%b%b",
              cb_s.trip,
              cb_s.lat,
              cb_s.cbc,
              mdl.trip,
              mdl.lat,
              mdl.cbc
          )
        };
      if (cb_s.live !== exp_live) what = {what, $sformatf(" live=%b exp %b", cb_s.live, exp_live)};
      if (cb_s.clr_refused !== mdl.refused)
        what = {what, $sformatf(" clr_refused=%b exp %b", cb_s.clr_refused, mdl.refused)};
      if (cb_s.cause !== to_unit(mdl.cause))
        what = {what, $sformatf(" cause=%b exp %b", cb_s.cause, to_unit(mdl.cause))};
      if (cb_s.first !== 4'(mdl.first))
        what = {what, $sformatf(" first=%0d exp %0d", cb_s.first, mdl.first)};
      if (cb_s.count !== 16'(mdl.count))
        what = {what, $sformatf(" count=%0d exp %0d", cb_s.count, mdl.count)};
      if (cb_s.irq !== exp_irq) what = {what, $sformatf(" irq=%b exp %b", cb_s.irq, exp_irq)};
      if (what != "") fail($sformatf("clock %0d:%s", clock, what));
    end
    if (cb_s.rst_n !== 1'b1) begin
      mdl.reset();
      exp_irq = 1'b0;
      valid   = 1'b1;
    end else begin
      mdl.step(in);
      // o_irq follows the sticky causes and the enables of the next clock.
      exp_irq = |(to_unit(mdl.cause) & cb_s.irq_en);
      if (mdl.last_clr_ok) n_ok++;
      if (mdl.last_clr_refused) n_refused++;
      if (mdl.last_rise) n_rises++;
    end
  end

  task automatic next();
    @(posedge clk);
    #1;
  endtask

  // Random causes held for a few clocks, commands and i_cycle at rates.
  task automatic phase(input int unsigned clocks, input int unsigned cause_rate,
                       input int unsigned clear_rate);
    int unsigned hold_left;
    hold_left = 0;
    for (int i = 0; i < int'(clocks); i++) begin
      next();
      if (hold_left == 0) begin
        for (int c = 0; c < int'(N_CH); c++) qual[c] = (($urandom % 100) < cause_rate);
        ext = (($urandom % 100) < cause_rate);
        hold_left = 1 + $urandom % 6;
      end
      hold_left--;
      frc = ($urandom % 200 == 0);
      clear = (($urandom % 100) < clear_rate);
      cnt_clr = ($urandom % 150 == 0);
      cycle = ($urandom % 10 == 0);
      if ($urandom % 50 == 0) mode = N_CH'($urandom);
      if ($urandom % 50 == 0) {ext_mode, ext_en} = 2'($urandom);
      if ($urandom % 30 == 0) irq_en = (N_CH + 2)'($urandom);
      rst_n = ($urandom % 3000 != 0);
    end
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
  end

  initial begin
    int unsigned seed;
    seed = 1;
    n_checks = 0;
    n_fail = 0;
    n_ok = 0;
    n_refused = 0;
    n_rises = 0;
    clock = 0;
    valid = 1'b0;
    exp_irq = 1'b0;
    mdl = new();
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    $display("parameters: N_CH %0d, seed %0d", N_CH, seed);
    rst_n = 1'b0;
    qual = '0;
    mode = '0;
    ext = 1'b0;
    ext_en = 1'b0;
    ext_mode = 1'b0;
    frc = 1'b0;
    clear = 1'b0;
    cnt_clr = 1'b0;
    cycle = 1'b0;
    irq_en = '1;
    repeat (2) next();
    rst_n = 1'b1;
    phase(20000, 10, 20);
    phase(20000, 2, 40);
    phase(10000, 40, 10);
    // Saturation: an accepted clear, then cycle-by-cycle i_ext trips, one
    // every two clocks; then a count clear with a rise in the same clock.
    rst_n = 1'b1;
    qual = '0;
    ext = 1'b0;
    clear = 1'b0;
    cnt_clr = 1'b0;
    frc = 1'b0;
    cycle = 1'b0;
    next();
    clear = 1'b1;
    next();
    clear = 1'b0;
    ext_en = 1'b1;
    ext_mode = 1'b1;
    next();
    if (trip !== 1'b0) fail("the trip did not end before the saturation run");
    for (int i = 0; i < 2 * 65600; i++) begin
      next();
      ext   = !ext;
      cycle = !ext;
    end
    next();
    ext   = 1'b0;
    cycle = 1'b1;
    next();
    cycle = 1'b0;
    if (count !== 16'hFFFF) fail($sformatf("count %0d after 65600 rises, expected 65535", count));
    frc = 1'b1;
    cnt_clr = 1'b1;
    next();
    frc = 1'b0;
    cnt_clr = 1'b0;
    repeat (2) next();
    phase(5000, 10, 20);
    repeat (4) next();
    $display("checks: %0d clocks, %0d rises, %0d clears accepted, %0d refused", n_checks, n_rises,
             n_ok, n_refused);
    if (n_ok < 50 || n_refused < 50) fail("too few accepted or refused clears");
    if (n_fail == 0) $display("TEST PASSED: latch, %0d checks", n_checks);
    else $display("TEST FAILED: latch, %0d mismatch(es) in %0d checks", n_fail, n_checks);
    $finish;
  end

endmodule
