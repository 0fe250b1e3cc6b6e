// Unit bench of as_result: bit selection, the three-stage result path, the
// window compare, the working and CPU-visible result sets (the double
// buffer), the per-entry limit flags and o_limit, against a clock-by-clock
// model of the as_adc_seq specification (Results and limits, Latencies, Unit
// ports). The inputs are driven as the sequencer and the register file drive
// them: a kept frame's word with its entry tag in clock F, FORMAT and LEN_M1
// held while a result is in the path (the register lock), WINDOW and the
// LIMIT_FLAGS clears in any clock, the sequence end only with the path empty
// and after a full sequence wrote its entries. +test=NAME: select, window,
// buffer, reset, random or all.
module tb_as_result #(
    parameter int unsigned SEQ_N = 8
);
  /* verilator lint_off BLKSEQ */
  localparam int unsigned HALF = 10;
  localparam int unsigned ERROR_STOP = 30;
  localparam int unsigned IDX_MAX = 16;

  logic clk;
  initial clk = 1'b0;
  always #(HALF) clk = ~clk;

  // Clock number: during the clock after rising edge k it reads k.
  longint unsigned now;
  initial now = 0;
  always @(posedge clk) now <= now + 1;

  logic                   rst_n;
  logic                   res_valid;
  logic [      3:0]       res_entry;
  logic [     31:0]       rx_data;
  logic [      4:0]       shift;
  logic [      3:0]       width_m1;
  logic [SEQ_N-1:0][31:0] win;
  logic                   seq_end;
  logic [      3:0]       len_m1;
  logic [SEQ_N-1:0]       limit_clr;
  logic                   busy;
  logic [SEQ_N-1:0][15:0] result;
  logic [SEQ_N-1:0]       limit_flags;
  logic                   limit;

  as_result #(
      .SEQ_N(SEQ_N)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_res_valid  (res_valid),
      .i_res_entry  (res_entry),
      .i_rx_data    (rx_data),
      .i_shift      (shift),
      .i_width_m1   (width_m1),
      .i_win        (win),
      .i_seq_end    (seq_end),
      .i_len_m1     (len_m1),
      .i_limit_clr  (limit_clr),
      .o_busy       (busy),
      .o_result     (result),
      .o_limit_flags(limit_flags),
      .o_limit      (limit)
  );

  // Every value of a clock, sampled just before the edge that ends it.
  clocking cb @(posedge clk);
    default input #1step;
    input rst_n;
    input res_valid;
    input res_entry;
    input rx_data;
    input shift;
    input width_m1;
    input win;
    input seq_end;
    input len_m1;
    input limit_clr;
    input busy;
    input result;
    input limit_flags;
    input limit;
  endclocking

  // ---------------------------------------------------------------- model
  // Bit selection (Results and limits, Bit selection): the word shifted right
  // by SHIFT, masked to WIDTH = WIDTH_M1 + 1 bits, 16 bits unsigned.
  function automatic logic [15:0] select_bits(input logic [31:0] w, input int unsigned sh,
                                              input int unsigned width);
    longint unsigned v;
    longint unsigned mask;
    v = longint'(w) >> sh;
    mask = (64'd1 << width) - 64'd1;
    return 16'(v & mask);
  endfunction

  // Window compare: out when below LO (bits 15:0) or above HI (bits 31:16).
  function automatic bit out_of_window(input logic [15:0] v, input logic [31:0] w);
    return (v < w[15:0]) || (v > w[31:16]);
  endfunction

  // Result path: stage A is the clock F+1 content, stage B the clock F+2 one.
  bit                                  m_valid;
  bit                                  a_v;
  int unsigned                         a_e;
  logic            [       15:0]       a_val;
  bit                                  b_v;
  int unsigned                         b_e;
  logic            [       15:0]       b_val;
  bit                                  b_out;
  logic            [       15:0]       work            [IDX_MAX];
  bit                                  work_known      [IDX_MAX];
  logic            [       15:0]       vis             [IDX_MAX];
  logic            [IDX_MAX-1:0]       flags;
  // Counters of what the run exercised.
  int unsigned                         n_checks;
  longint unsigned                     n_clock_checks;
  int unsigned                         n_fail;
  longint unsigned                     n_results;
  longint unsigned                     n_out;
  longint unsigned                     n_seq_end;
  longint unsigned                     n_clear_events;
  longint unsigned                     n_clear_wins;
  longint unsigned                     n_limit_rise;
  longint unsigned                     n_limit_fall;
  longint unsigned                     n_resets;
  longint unsigned                     n_vis_changes;
  longint unsigned                     n_ignored_words;
  bit                                  prev_seq_end;
  logic            [  SEQ_N-1:0][15:0] prev_result;
  bit                                  prev_limit;
  bit                                  prev_known;
  string                               test_name;

  function automatic void fail(string what);
    n_fail++;
    $error("clock %0d: %s", now, what);
    if (n_fail >= ERROR_STOP) begin
      $display("TEST FAILED: %s, stopped after %0d mismatches", test_name, n_fail);
      $finish;
    end
  endfunction

  function automatic void chk(bit ok, string what);
    n_checks++;
    if (!ok) fail(what);
  endfunction

  function automatic void model_reset();
    a_v   = 1'b0;
    b_v   = 1'b0;
    flags = '0;
    for (int k = 0; k < int'(IDX_MAX); k++) begin
      vis[k] = '0;
      work_known[k] = 1'b0;
    end
  endfunction

  // The expected busy output of this clock (a result in clock F+1 or F+2).
  function automatic bit m_busy();
    return a_v || b_v;
  endfunction

  always @(cb) begin
    if (m_valid && cb.rst_n === 1'b1) begin
      string what;
      logic [IDX_MAX-1:0] set;
      logic [IDX_MAX-1:0] clr;
      logic [15:0] work_old[IDX_MAX];
      // This clock's outputs against the model.
      what = "";
      n_clock_checks++;
      if (cb.busy !== m_busy()) what = {what, $sformatf(" o_busy %b exp %b", cb.busy, m_busy())};
      for (int k = 0; k < int'(SEQ_N); k++) begin
        if (cb.result[k] !== vis[k])
          what = {what, $sformatf(" o_result[%0d] %h exp %h", k, cb.result[k], vis[k])};
      end
      if (cb.limit_flags !== SEQ_N'(flags))
        what = {what, $sformatf(" o_limit_flags %b exp %b", cb.limit_flags, SEQ_N'(flags))};
      if (cb.limit !== (|flags)) what = {what, $sformatf(" o_limit %b exp %b", cb.limit, |flags)};
      if (what != "") fail(what);
      // The CPU-visible set changes only in the clock after a sequence end
      // (checked on the outputs alone, apart from the model).
      if (prev_known) begin
        n_checks++;
        if (cb.result !== prev_result) begin
          n_vis_changes++;
          if (!prev_seq_end) fail("o_result changed in a clock not after a sequence end");
        end
        if (cb.limit && !prev_limit) n_limit_rise++;
        if (!cb.limit && prev_limit) n_limit_fall++;
      end
      prev_result  = cb.result;
      prev_limit   = cb.limit;
      prev_seq_end = cb.seq_end;
      prev_known   = 1'b1;
      // Interface rules the bench keeps (the sequencer's and the lock's).
      if (cb.seq_end && (m_busy() || cb.res_valid))
        fail("bench: sequence end with a result in the path");
      if (cb.res_valid && int'(cb.res_entry) >= int'(SEQ_N)) fail("bench: entry out of range");
      // The edge: write of stage B, copy of a sequence end, flags, stages.
      for (int k = 0; k < int'(IDX_MAX); k++) work_old[k] = work[k];
      set = '0;
      if (b_v) begin
        work[b_e] = b_val;
        work_known[b_e] = 1'b1;
        if (b_out) set[b_e] = 1'b1;
      end
      if (cb.seq_end) begin
        n_seq_end++;
        for (int k = 0; k < int'(SEQ_N); k++) begin
          if (k <= int'(cb.len_m1)) begin
            if (!work_known[k])
              fail($sformatf("bench: sequence end copies unwritten entry %0d", k));
            vis[k] = work_old[k];
          end
        end
      end
      clr = IDX_MAX'(cb.limit_clr);
      if ((set & clr & flags) != '0) n_clear_wins++;
      if ((clr & flags) != '0) n_clear_events++;
      flags = (flags & ~clr) | set;
      b_v   = a_v;
      b_e   = a_e;
      b_val = a_val;
      if (a_v) b_out = out_of_window(a_val, cb.win[a_e]);
      else b_out = 1'b0;
      if (b_v && b_out) n_out++;
      a_v   = cb.res_valid;
      a_e   = int'(cb.res_entry);
      a_val = select_bits(cb.rx_data, int'(cb.shift), int'(cb.width_m1) + 1);
      if (cb.res_valid) n_results++;
    end else if (cb.rst_n !== 1'b1) begin
      if (m_valid && prev_known) n_resets++;
      m_valid = 1'b1;
      prev_known = 1'b0;
      model_reset();
    end
  end

  // ---------------------------------------------------------------- stimulus
  // Inputs change 2 time units after an edge; tick() ends a clock.
  int unsigned frame_bits;  // N of the words the master returns
  int unsigned win_rate;  // 1 in win_rate clocks a random window write (0: none)
  int unsigned clr_rate;  // 1 in clr_rate clocks a random clear (0: none)
  int unsigned out_bias;  // percent of random windows that catch the results

  int unsigned reset_in;  // clocks to a reset in operation (0: none planned)
  bit          aborted;  // a planned reset cut the running sequence

  task automatic tick();
    @(posedge clk);
    #2;
    if (reset_in > 0) begin
      reset_in--;
      if (reset_in == 0) begin
        res_valid = 1'b0;
        seq_end   = 1'b0;
        limit_clr = '0;
        rst_n     = 1'b0;
        repeat (1 + $urandom_range(2)) @(posedge clk);
        #2 rst_n = 1'b1;
        aborted = 1'b1;
      end
    end
    res_valid = 1'b0;
    seq_end   = 1'b0;
    limit_clr = '0;
    // Between kept words the data and tag are left at random values.
    rx_data   = $urandom;
    res_entry = 4'($urandom);
    if (win_rate != 0 && $urandom_range(win_rate - 1) == 0)
      rnd_window(int'($urandom_range(SEQ_N - 1)));
    if (clr_rate != 0 && $urandom_range(clr_rate - 1) == 0) limit_clr = SEQ_N'($urandom);
  endtask

  task automatic ticks(input int unsigned n);
    repeat (n) tick();
  endtask

  // A word as the master returns it: N bits, zero-extended.
  function automatic logic [31:0] frame_word(input logic [31:0] raw, input int unsigned n);
    if (n >= 32) return raw;
    return raw & ((32'd1 << n) - 32'd1);
  endfunction

  function automatic logic [31:0] rnd_win();
    logic [15:0] lo;
    logic [15:0] hi;
    int unsigned r;
    r = $urandom_range(99);
    if (r < int'(out_bias)) begin
      // A narrow window somewhere, or LO > HI.
      lo = 16'($urandom);
      hi = ($urandom_range(3) == 0) ? lo - 16'($urandom_range(1, 100)) :
          lo + 16'($urandom_range(200));
    end else begin
      lo = 16'd0;
      hi = 16'hFFFF;
    end
    return {hi, lo};
  endfunction

  task automatic rnd_window(input int k);
    win[k] = rnd_win();
  endtask

  // A kept frame's word in this clock (clock F); ends the clock.
  task automatic send(input int unsigned entry, input logic [31:0] word);
    res_valid = 1'b1;
    res_entry = 4'(entry);
    rx_data   = word;
    tick();
  endtask

  // A frame word that is not kept (frame 0 of a pipelined sequence): on the
  // data input with the valid low; ends the clock.
  task automatic send_discarded(input logic [31:0] word);
    res_valid = 1'b0;
    rx_data   = word;
    res_entry = 4'($urandom_range(SEQ_N - 1));
    n_ignored_words++;
    tick();
  endtask

  // Waits for the path to empty (the sequence end needs it), then holds the
  // end back a further `extra` clocks.
  task automatic drain(input int unsigned extra);
    ticks(2 + extra);
  endtask

  task automatic end_sequence();
    seq_end = 1'b1;
    tick();
  endtask

  // FORMAT and LEN_M1 change only with the path empty (the register lock);
  // the caller has drained.
  task automatic set_format(input int unsigned sh, input int unsigned wm1);
    shift = 5'(sh);
    width_m1 = 4'(wm1);
  endtask

  // One sequence of `len` results tagged 0 to len-1 in order; pipelined: a
  // discarded word first. Gaps of 0 to gap_max clocks between words; the
  // sequence end `extra` clocks after the earliest clock it may come (F+3 of
  // the last word).
  task automatic run_seq(input int unsigned len, input bit pipe, input int unsigned gap_max,
                         input int unsigned extra);
    len_m1 = 4'(len - 1);
    if (pipe) begin
      send_discarded(frame_word($urandom, frame_bits));
      ticks($urandom_range(gap_max));
    end
    for (int unsigned e = 0; e < len; e++) begin
      if (aborted) return;
      send(e, frame_word($urandom, frame_bits));
      if (e + 1 < len) ticks($urandom_range(gap_max));
    end
    drain(extra);
    if (aborted) return;
    end_sequence();
  endtask

  // Fills the working set (all entries), so that later sequences of any
  // length copy written entries only.
  task automatic fill_all();
    run_seq(SEQ_N, 1'b0, 0, 0);
  endtask

  task automatic do_reset(input int unsigned clocks_low);
    rst_n = 1'b0;
    ticks(clocks_low);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------- directed tests
  // Every SHIFT and WIDTH over frames of 8 to 32 bits: all-ones, random and
  // single-bit words, results back to back.
  task automatic t_select();
    int unsigned sizes[8] = '{8, 9, 12, 16, 17, 24, 31, 32};
    win_rate = 0;
    clr_rate = 0;
    foreach (sizes[i]) begin
      frame_bits = sizes[i];
      for (int unsigned sh = 0; sh < 32; sh++) begin
        for (int unsigned wm1 = 0; wm1 < 16; wm1++) begin
          logic [31:0] words[4];
          int unsigned n_words;
          int unsigned done_words;
          words[0] = frame_word(32'hFFFF_FFFF, frame_bits);
          words[1] = frame_word($urandom, frame_bits);
          words[2] = 32'd1 << ((sh + wm1) % frame_bits);
          words[3] = frame_word(32'd1 << sh, frame_bits);
          set_format(sh, wm1);
          n_words = 4;
          done_words = 0;
          while (done_words < n_words) begin
            int unsigned len;
            len = (n_words - done_words < SEQ_N) ? n_words - done_words : SEQ_N;
            len_m1 = 4'(len - 1);
            for (int unsigned e = 0; e < len; e++) send(e, words[done_words+e]);
            drain(0);
            end_sequence();
            for (int unsigned e = 0; e < len; e++) begin
              chk(result[e] === select_bits(words[done_words+e], sh, wm1 + 1), $sformatf(
                  "N %0d SHIFT %0d WIDTH %0d word %h: RESULT[%0d] %h exp %h",
                  frame_bits,
                  sh,
                  wm1 + 1,
                  words[done_words+e],
                  e,
                  result[e],
                  select_bits(
                      words[done_words+e], sh, wm1 + 1
                  )
                  ));
            end
            done_words += len;
          end
        end
      end
    end
    set_format(0, 15);
    frame_bits = 16;
  endtask

  // Window edges, LO > HI, the window of clock F+1, clears and the event
  // winning over a clear in its clock, o_limit rising and falling.
  task automatic t_window();
    int unsigned k;
    logic [15:0] v;
    win_rate = 0;
    clr_rate = 0;
    set_format(0, 15);
    frame_bits = 16;
    for (int unsigned j = 0; j < SEQ_N; j++) win[j] = 32'hFFFF_0000;
    fill_all();
    for (int rep = 0; rep < 4 * int'(SEQ_N); rep++) begin
      k = $urandom_range(SEQ_N - 1);
      v = (rep % 4 == 0) ? 16'h0000 : (rep % 4 == 1) ? 16'hFFFF : 16'($urandom_range(1, 16'hFFFE));
      len_m1 = 4'(SEQ_N - 1);
      // Inside at both edges of LO = HI = v: no flag.
      win[k] = {v, v};
      send(k, 32'(v));
      drain(0);
      chk(limit_flags[k] === 1'b0, $sformatf("entry %0d: result at LO = HI = %h flagged", k, v));
      // One below LO and one above HI (where they exist): flagged in F+3.
      if (v != 16'h0000) begin
        send(k, 32'(v - 16'd1));
        tick();
        chk(limit_flags[k] === 1'b0, "flag before clock F+3");
        tick();
        chk(limit_flags[k] === 1'b1 && limit === 1'b1, $sformatf(
            "entry %0d: result %h below LO %h not flagged in F+3", k, v - 16'd1, v));
        // Clear it: o_limit low in the clock after the clear.
        limit_clr = SEQ_N'(1) << k;
        tick();
        chk(limit_flags[k] === 1'b0 && limit === 1'b0, "W1C of the last flag: o_limit still high");
      end
      if (v != 16'hFFFF) begin
        send(k, 32'(v + 16'd1));
        ticks(2);
        chk(limit_flags[k] === 1'b1, $sformatf("entry %0d: result above HI %h not flagged", k, v));
        // A clear in the clock of a new out-of-window result (clock F+2 of
        // the second one): the flag stays set.
        send(k, 32'(v + 16'd1));
        tick();
        limit_clr = SEQ_N'(1) << k;
        tick();
        chk(limit_flags[k] === 1'b1 && limit === 1'b1, "a clear in the clock of a new event won");
        limit_clr = SEQ_N'(1) << k;
        tick();
        chk(limit_flags[k] === 1'b0, "flag not cleared");
      end
      // LO > HI: every result out, also one equal to LO or HI.
      win[k] = (v == 16'h0000) ? {16'h0000, 16'h0001} : {v - 16'd1, v};
      send(k, 32'(v));
      ticks(2);
      chk(limit_flags[k] === 1'b1, "LO > HI: result not flagged");
      limit_clr = '1;
      tick();
      win[k] = 32'hFFFF_0000;
      // The window of clock F+1 decides: all-out only in F+1 flags ...
      send(k, 32'(v));
      win[k] = 32'h0000_FFFF;
      tick();
      win[k] = 32'hFFFF_0000;
      tick();
      chk(limit_flags[k] === 1'b1, "window of clock F+1 not used (LO > HI in F+1 only)");
      limit_clr = '1;
      tick();
      // ... and all-out in F and F+2 but inside in F+1 does not.
      win[k] = 32'h0000_FFFF;
      send(k, 32'(v));
      win[k] = 32'hFFFF_0000;
      tick();
      win[k] = 32'h0000_FFFF;
      tick();
      win[k] = 32'hFFFF_0000;
      chk(limit_flags[k] === 1'b0, "window of clock F or F+2 used");
      // Another entry's window does not count.
      if (SEQ_N > 1) begin
        int unsigned o;
        o = (k + 1) % SEQ_N;
        send(k, 32'(v));
        win[o] = 32'h0000_FFFF;
        tick();
        win[o] = 32'hFFFF_0000;
        tick();
        chk(limit_flags === '0, "another entry's window used");
        // Two flags: clearing one keeps o_limit high.
        win[o] = 32'h0000_FFFF;
        win[k] = 32'h0000_FFFF;
        send(k, 32'(v));
        send(o, 32'(v));
        ticks(2);
        limit_clr = SEQ_N'(1) << k;
        tick();
        chk(limit_flags[k] === 1'b0 && limit_flags[o] === 1'b1 && limit === 1'b1,
            "clear of one of two flags");
        // A clear of a flag that is not set changes nothing.
        limit_clr = SEQ_N'(1) << k;
        tick();
        chk(limit_flags[o] === 1'b1 && limit === 1'b1, "clear of another entry's flag");
        limit_clr = SEQ_N'(1) << o;
        tick();
        chk(limit === 1'b0, "o_limit not low after the last clear");
        win[o] = 32'hFFFF_0000;
        win[k] = 32'hFFFF_0000;
      end
      win[k] = 32'hFFFF_0000;
      drain(0);
      end_sequence();
    end
    // A word on the data input without its valid does nothing, even out of
    // every window.
    for (int unsigned j = 0; j < SEQ_N; j++) win[j] = 32'h0000_FFFF;
    for (int i = 0; i < 20; i++) send_discarded($urandom);
    ticks(3);
    chk(limit_flags === '0 && limit === 1'b0, "a word without valid set a flag");
    for (int unsigned j = 0; j < SEQ_N; j++) win[j] = 32'hFFFF_0000;
  endtask

  // The double buffer: sequences of every length, plain and pipelined, the
  // end at its earliest clock and later, entries past LEN keeping their
  // visible values, the visible set unchanged while a sequence runs.
  task automatic t_buffer();
    logic [15:0] vis_before[IDX_MAX];
    win_rate = 0;
    clr_rate = 0;
    set_format(0, 15);
    frame_bits = 16;
    fill_all();
    for (int rep = 0; rep < 3; rep++) begin
      for (int unsigned len = 1; len <= SEQ_N; len++) begin
        for (int unsigned k = 0; k < SEQ_N; k++) vis_before[k] = result[k];
        len_m1 = 4'(len - 1);
        if (rep == 1) send_discarded($urandom);
        for (int unsigned e = 0; e < len; e++) begin
          send(e, $urandom & 32'hFFFF);
          ticks(rep);
          for (int unsigned k = 0; k < SEQ_N; k++)
          chk(result[k] === vis_before[k], "visible result changed inside a sequence");
        end
        drain(rep == 2 ? 5 : 0);
        end_sequence();
        for (int unsigned k = len; k < SEQ_N; k++)
        chk(result[k] === vis_before[k], $sformatf("entry %0d past LEN %0d changed", k, len));
        ticks(rep);
      end
    end
    // Back-to-back sequences: the next words from the clock after the end.
    for (int rep = 0; rep < 8; rep++) run_seq($urandom_range(1, SEQ_N), 1'($urandom), 0, 0);
  endtask

  // Resets in operation: with results in each stage of the path, in a
  // sequence, at the sequence end, and with flags set.
  task automatic t_reset();
    win_rate = 0;
    clr_rate = 0;
    set_format(0, 15);
    frame_bits = 16;
    for (int unsigned pos = 0; pos < 5; pos++) begin
      for (int unsigned j = 0; j < SEQ_N; j++) win[j] = 32'hFFFF_0000;
      fill_all();
      for (int unsigned j = 0; j < SEQ_N; j++) win[j] = 32'h0000_FFFF;
      // A flag set, then a result entering the path `pos` clocks before the
      // reset edge.
      len_m1 = 4'(SEQ_N - 1);
      send(0, $urandom);
      ticks(3);
      chk(limit === 1'b1, "flag not set before the reset");
      if (pos == 0) begin
        // The result in the clock the reset is low in.
        res_valid = 1'b1;
        res_entry = 4'(SEQ_N - 1);
        rx_data   = $urandom;
      end else begin
        send(SEQ_N - 1, $urandom);
        if (pos > 1) ticks(pos - 1);
        // In clock F+4: a sequence end with the reset.
        if (pos == 4) seq_end = 1'b1;
      end
      do_reset(1 + $urandom_range(2));
      chk(limit === 1'b0 && limit_flags === '0 && busy === 1'b0,
          "limit flags, o_limit or o_busy not reset");
      for (int unsigned k = 0; k < SEQ_N; k++)
      chk(result[k] === 16'd0, $sformatf("RESULT[%0d] not reset to 0", k));
      ticks(4);
      chk(limit === 1'b0 && limit_flags === '0, "a result cut by the reset set a flag");
      for (int unsigned j = 0; j < SEQ_N; j++) win[j] = 32'hFFFF_0000;
      // Normal operation afterwards.
      fill_all();
    end
  endtask

  // Random sequences: lengths, tagging, frame sizes and FORMAT between
  // sequences, gaps, windows and clears in any clock, resets at random.
  task automatic t_random();
    int unsigned rounds = 400;
    void'($value$plusargs("rounds=%d", rounds));
    win_rate   = 0;
    clr_rate   = 0;
    frame_bits = 16;
    set_format(0, 15);
    fill_all();
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned gap;
      frame_bits = $urandom_range(8, 32);
      set_format($urandom_range(31), $urandom_range(15));
      if ($urandom_range(3) == 0) set_format($urandom_range(frame_bits - 1), $urandom_range(15));
      out_bias = $urandom_range(60);
      win_rate = ($urandom_range(2) == 0) ? 0 : $urandom_range(1, 8);
      clr_rate = ($urandom_range(2) == 0) ? 0 : $urandom_range(1, 30);
      gap = ($urandom_range(3) == 0) ? 0 : $urandom_range(40);
      if ($urandom_range(30) == 0) begin
        // A reset somewhere in a sequence (or just after it), then a full one.
        aborted  = 1'b0;
        reset_in = 1 + $urandom_range(SEQ_N * (gap + 1) + 4);
        run_seq(SEQ_N, 1'($urandom), gap, $urandom_range(3));
        while (!aborted) tick();
        aborted = 1'b0;
        fill_all();
      end else begin
        run_seq($urandom_range(1, SEQ_N), 1'($urandom), gap, ($urandom_range(2
                ) == 0) ? 0 : $urandom_range(20));
      end
      if ($urandom_range(3) == 0) ticks($urandom_range(30));
    end
    win_rate = 0;
    clr_rate = 0;
  endtask

  // ---------------------------------------------------------------- run
  initial begin
    longint unsigned limit_clocks = 1_000_000;
    void'($value$plusargs("max_clocks=%d", limit_clocks));
    repeat (limit_clocks) @(posedge clk);
    $display("TEST FAILED: watchdog, no end after %0d clocks", limit_clocks);
    $fatal(1, "watchdog: no end after %0d clocks", limit_clocks);
  end

  initial begin
    int unsigned seed = 1;
    n_checks = 0;
    n_clock_checks = 0;
    n_fail = 0;
    n_results = 0;
    n_out = 0;
    n_seq_end = 0;
    n_clear_events = 0;
    n_clear_wins = 0;
    n_limit_rise = 0;
    n_limit_fall = 0;
    n_resets = 0;
    n_vis_changes = 0;
    n_ignored_words = 0;
    prev_known = 1'b0;
    prev_seq_end = 1'b0;
    m_valid = 1'b0;
    win_rate = 0;
    clr_rate = 0;
    reset_in = 0;
    aborted = 1'b0;
    out_bias = 30;
    frame_bits = 16;
    test_name = "all";
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    $display("parameters: SEQ_N %0d, test %s, seed %0d", SEQ_N, test_name, seed);
    rst_n = 1'b0;
    res_valid = 1'b0;
    res_entry = '0;
    rx_data = '0;
    shift = '0;
    width_m1 = 4'd15;
    seq_end = 1'b0;
    len_m1 = '0;
    limit_clr = '0;
    for (int unsigned j = 0; j < SEQ_N; j++) win[j] = 32'hFFFF_0000;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    tick();
    if (test_name == "select" || test_name == "all") t_select();
    if (test_name == "window" || test_name == "all") t_window();
    if (test_name == "buffer" || test_name == "all") t_buffer();
    if (test_name == "reset" || test_name == "all") t_reset();
    if (test_name == "random" || test_name == "all") t_random();
    if (!(test_name inside {"select", "window", "buffer", "reset", "random", "all"}))
      fail($sformatf("unknown test %s", test_name));
    ticks(10);
    $display(
        "checks: %0d clocks, %0d results, %0d out of window, %0d sequence ends, %0d visible-set changes",
        n_clock_checks, n_results, n_out, n_seq_end, n_vis_changes);
    $display(
        "        %0d clears of set flags, %0d clears lost to a new event, o_limit %0d rises %0d falls, %0d words without valid, %0d resets",
        n_clear_events, n_clear_wins, n_limit_rise, n_limit_fall, n_ignored_words, n_resets);
    chk(n_clock_checks > 1000 && n_results > 100 && n_seq_end > 20, "too little traffic");
    if (test_name == "window" || test_name == "random" || test_name == "all")
      chk(n_out > 10 && n_clear_events > 10 && n_clear_wins > 0 && n_limit_fall > 5,
          "too few out-of-window results, clears or o_limit falls");
    if (test_name == "reset" || test_name == "random" || test_name == "all")
      chk(n_resets > 0, "no reset in operation");
    if (n_fail == 0 && n_checks + n_clock_checks > 0)
      $display("TEST PASSED: %s, %0d checks", test_name, n_checks + n_clock_checks);
    else
      $display(
          "TEST FAILED: %s, %0d mismatch(es) in %0d checks",
          test_name,
          n_fail,
          n_checks + n_clock_checks
      );
    $finish;
  end

endmodule
