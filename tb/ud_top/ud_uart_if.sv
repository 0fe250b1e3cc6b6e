// UART line model of the ud_port benches, 8N1 LSB first: a sender on rx with
// bit-time error, glitch, framing-error, break and single-clock knobs, and a
// receiver on tx that checks every bit of every frame is CLK_DIV clocks long
// and logs each byte with its start clock and the idle gap before it.
interface ud_uart_if
  import ud_line_pkg::*;
#(
    parameter int unsigned CLK_DIV = 139
) (
    input logic i_clk
);
  logic            rx;  // to the port's i_rx
  logic            tx;  // the port's o_tx

  // Rising edges since time zero; during the clock after edge k it reads k.
  longint unsigned clk_count;
  always @(posedge i_clk) clk_count <= clk_count + 1;

  // ------------------------------------------------------------ sender
  // The line changes 2 time units after a rising edge, so the value of clock
  // k (as clk_count reads it) is what the next edge samples.
  longint unsigned sent_start_clk;  // first start-bit clock of the last byte sent
  int unsigned     sent_count;
  bit              send_busy;

  initial begin
    rx = 1'b1;
    clk_count = 0;
    sent_start_clk = 0;
    sent_count = 0;
    send_busy = 1'b0;
  end

  // Wait for the next rising edge and 2 time units, where the line may change.
  task automatic to_slot();
    @(posedge i_clk);
    #2;
  endtask

  // Hold the line at `value` for `clocks` clocks; call at a slot.
  task automatic hold(input logic value, input int unsigned clocks);
    rx = value;
    repeat (clocks) to_slot();
  endtask

  task automatic idle(input int unsigned clocks);
    hold(1'b1, clocks);
  endtask

  // Send one byte as its descriptor shapes it; starts at the next slot unless
  // called at one (a caller that returns from here is at a slot).
  task automatic send(input send_byte_t b);
    int unsigned milli = (b.bit_milli == 0) ? CLK_DIV * 1000 : b.bit_milli;
    logic [9:0] bits = {1'b1, b.data, 1'b0};
    if (!send_busy) to_slot();
    send_busy = 1'b1;
    hold(1'b1, b.idle);
    sent_start_clk = clk_count;
    case (b.kind)
      SEND_GLITCH: begin
        // Low, then a bit time high: the receiver finds the line high at
        // the start bit's middle.
        hold(1'b0, b.len);
        hold(1'b1, CLK_DIV);
      end
      SEND_BREAK: begin
        hold(1'b0, b.len);
      end
      SEND_PIN: begin
        for (int i = 0; i < 10; i++) begin
          for (int c = 0; c < int'(CLK_DIV); c++) begin
            // The start bit's first clock is low (the start edge), and the
            // stop bit is high from its pin clock on, so that the line shows
            // no new start edge before the next byte.
            bit right = (c == int'(b.pin_at)) || (i == 0 && c == 0) ||
                (i == 9 && c > int'(b.pin_at));
            hold(right ? bits[i] : !bits[i], 1);
          end
        end
      end
      default: begin
        if (b.kind == SEND_FRAMING) bits[9] = 1'b0;
        for (int i = 0; i < 10; i++) begin
          hold(bits[i], bit_edge(i + 1, milli) - bit_edge(i, milli));
        end
        // A stop bit driven low is followed by a bit time high, so that the
        // receiver sees the line high again before a break.
        if (b.kind == SEND_FRAMING) hold(1'b1, CLK_DIV);
      end
    endcase
    rx = 1'b1;
    sent_count++;
  endtask

  // Send a string of bytes back to back, each at its own knobs.
  task automatic send_all(input send_byte_t q[$]);
    foreach (q[i]) send(q[i]);
  endtask

  // End a run of sends: the line is idle from here on.
  task automatic send_done();
    rx = 1'b1;
    send_busy = 1'b0;
  endtask

  // ------------------------------------------------------------ receiver
  // Sampled at the falling edge: the value o_tx holds in that clock.
  recv_byte_t            recv_q                                                    [$];
  int unsigned           bits_checked;
  int unsigned           bits_bad;
  int unsigned           bit_min;
  int unsigned           bit_max;
  int unsigned           frames_seen;
  int unsigned           frames_b2b;  // frames that started right after a stop bit
  int unsigned           tx_x_clocks;  // clocks with o_tx unknown after reset
  bit                    check_en;

  bit                    in_frame;
  int unsigned           bit_index;
  int unsigned           bit_pos;  // clocks of the current bit seen so far
  logic                  bit_val;
  logic            [9:0] frame_bits;
  bit                    bit_broken;
  longint unsigned       frame_start;
  longint unsigned       idle_run;
  bit                    seen_frame;

  function automatic void clear_recv();
    recv_q.delete();
    seen_frame = 1'b0;
    idle_run   = 0;
  endfunction

  initial begin
    bits_checked = 0;
    bits_bad = 0;
    bit_min = '1;
    bit_max = 0;
    frames_seen = 0;
    frames_b2b = 0;
    tx_x_clocks = 0;
    check_en = 1'b0;
    in_frame = 1'b0;
    bit_index = 0;
    bit_pos = 0;
    bit_val = 1'b1;
    frame_bits = '0;
    bit_broken = 1'b0;
    frame_start = 0;
    idle_run = 0;
    seen_frame = 1'b0;
  end

  // The length of one finished bit: CLK_DIV when the line held it through
  // its whole window, else the clocks it held before it changed.
  function automatic void bit_done(int unsigned length);
    bits_checked++;
    if (length != CLK_DIV) bits_bad++;
    if (length < bit_min) bit_min = length;
    if (length > bit_max) bit_max = length;
  endfunction

  always @(negedge i_clk) begin
    if (!check_en) begin
      in_frame   = 1'b0;
      idle_run   = 0;
      seen_frame = 1'b0;
    end else if ($isunknown(tx)) begin
      tx_x_clocks++;
    end else if (!in_frame) begin
      if (tx == 1'b0) begin
        in_frame = 1'b1;
        frame_start = clk_count;
        bit_index = 0;
        bit_pos = 1;
        bit_val = 1'b0;
        bit_broken = 1'b0;
      end else begin
        idle_run++;
      end
    end else begin
      if (bit_pos == CLK_DIV) begin
        // A new bit window begins in this clock.
        if (!bit_broken) bit_done(CLK_DIV);
        frame_bits[bit_index] = bit_val;
        bit_index++;
        bit_pos = 0;
        bit_broken = 1'b0;
        bit_val = tx;
      end
      if (bit_index == 10) begin
        recv_q.push_back('{frame_bits[8:1], frame_bits[9], frame_start, idle_run, !seen_frame});
        frames_seen++;
        if (seen_frame && idle_run == 0) frames_b2b++;
        seen_frame = 1'b1;
        in_frame   = 1'b0;
        idle_run   = 0;
        if (tx == 1'b0) begin
          // The next start bit, back to back.
          in_frame = 1'b1;
          frame_start = clk_count;
          bit_index = 0;
          bit_pos = 1;
          bit_val = 1'b0;
          bit_broken = 1'b0;
        end else begin
          idle_run = 1;
        end
      end else begin
        if (tx != bit_val && !bit_broken) begin
          // The line changed inside a bit: that bit was short.
          bit_done(bit_pos);
          bit_broken = 1'b1;
        end
        bit_pos++;
      end
    end
  end

  // ------------------------------------------------------------ PC receiver
  // A second receiver on tx as a PC's UART takes it: from the falling edge
  // of the start bit, each bit sampled once at (b + 1/2) bit times of
  // pc_milli thousandths of a clock; it looks for the next start edge from
  // the stop sample on. Off while pc_milli is 0.
  int unsigned           pc_milli;
  recv_byte_t            pc_q        [$];
  int unsigned           pc_glitches;
  bit                    pc_in;
  int unsigned           pc_bit;
  logic            [9:0] pc_bits;
  longint unsigned       pc_start;

  initial begin
    pc_milli = 0;
    pc_glitches = 0;
    pc_in = 1'b0;
    pc_bit = 0;
    pc_bits = '0;
    pc_start = 0;
  end

  always @(negedge i_clk) begin
    if (pc_milli == 0 || !check_en || $isunknown(tx)) begin
      pc_in = 1'b0;
    end else if (!pc_in) begin
      if (tx == 1'b0) begin
        pc_in = 1'b1;
        pc_start = clk_count;
        pc_bit = 0;
      end
    end else if (clk_count - pc_start ==
                 longint'((longint'(2 * pc_bit + 1) * pc_milli + 1000) / 2000)) begin
      pc_bits[pc_bit] = tx;
      if (pc_bit == 0 && tx == 1'b1) begin
        pc_glitches++;
        pc_in = 1'b0;
      end else if (pc_bit == 9) begin
        pc_q.push_back('{pc_bits[8:1], pc_bits[9], pc_start, 0, 1'b0});
        pc_in = 1'b0;
      end else begin
        pc_bit++;
      end
    end
  end

endinterface
