// SPI ADC slave model for the as_adc_seq benches: one converter on one chip
// select, any of the four SPI modes, per-channel values, plain (the frame
// returns the channel it commands) or pipelined (the conversion commanded by
// the frame before), and a MISO delay in clocks. Every frame is logged.
module as_adc_model
  import as_top_pkg::*;
#(
    parameter int unsigned CHANNELS  = 16,
    parameter int unsigned DELAY_MAX = 15
) (
    input  logic            i_clk,
    input  longint unsigned i_now,
    input  logic            i_cs_n,
    input  logic            i_sclk,
    input  logic            i_mosi,
    output logic            o_miso,
    output logic            o_drive
);
  localparam int unsigned CH_W = $clog2(CHANNELS);


  // ---------------------------------------------------------------- knobs
  // The mode the converter is wired for and the frame it expects.
  bit                   cpol;
  bit                   cpha;
  int unsigned          frame_bits;
  bit                   pipelined;
  // Clocks from the launching SCLK edge (or CS fall) to the new MISO level.
  int unsigned          miso_delay;
  // The channel field in the received frame word (bit positions, frame bit
  // frame_bits-1 first on the wire); the value goes out at data_shift, its
  // width data_w. Every other MISO bit is junk, new in every frame.
  int unsigned          chan_lsb;
  int unsigned          data_shift;
  int unsigned          data_w;
  logic          [31:0] values        [   CHANNELS];
  // A pipelined converter's answer before its first conversion.
  logic          [31:0] first_value;

  // ---------------------------------------------------------------- state
  as_frame_log_t        cur;
  as_frame_log_t        log_q         [          $];
  // Problems the bench reads: a data field the channel cannot precede.
  int unsigned          config_errors;
  int unsigned          cut_frames;
  int unsigned          frames_total;
  logic                 conv_valid;
  logic          [31:0] conv_value;
  logic                 cs_prev;
  logic                 sclk_prev;
  logic                 mosi_prev;
  logic                 level;
  logic                 selected;
  logic                 hist_level    [DELAY_MAX+1];
  logic                 hist_drive    [DELAY_MAX+1];
  logic          [31:0] junk;

  initial begin
    cpol = 1'b0;
    cpha = 1'b0;
    frame_bits = 16;
    pipelined = 1'b0;
    miso_delay = 0;
    chan_lsb = 12;
    data_shift = 0;
    data_w = 12;
    first_value = 32'h0;
    for (int i = 0; i < int'(CHANNELS); i++) values[i] = 32'h0;
    config_errors = 0;
    cut_frames = 0;
    frames_total = 0;
    conv_valid = 1'b0;
    conv_value = 32'h0;
    cs_prev = 1'b1;
    sclk_prev = 1'b0;
    mosi_prev = 1'b0;
    level = 1'b0;
    selected = 1'b0;
    for (int i = 0; i <= int'(DELAY_MAX); i++) begin
      hist_level[i] = 1'b0;
      hist_drive[i] = 1'b0;
    end
  end

  function automatic logic [31:0] field_mask(input int unsigned width);
    return (width >= 32) ? 32'hFFFF_FFFF : ((32'h1 << width) - 1);
  endfunction

  // The MISO word of a frame once its value is known: the value in its field,
  // junk around it.
  function automatic logic [31:0] frame_word(input logic [31:0] value);
    logic [31:0] mask = field_mask(data_w) << data_shift;
    return (junk & ~mask) | (((value & field_mask(data_w)) << data_shift) & mask);
  endfunction

  function automatic void start_frame();
    cur = '{default: 0};
    cur.start_clk = i_now;
    junk = $urandom;
    if (pipelined) begin
      cur.value = conv_valid ? conv_value : first_value;
      cur.value_valid = 1'b1;
      cur.miso_word = frame_word(cur.value);
    end else begin
      cur.miso_word = junk;
    end
  endfunction

  // Put the next frame bit on the line, MSB first; none past the frame.
  function automatic void launch();
    if (cur.bits_out < frame_bits) begin
      int unsigned pos = frame_bits - 1 - cur.bits_out;
      logic [31:0] data_mask = field_mask(data_w) << data_shift;
      // A plain converter knows its value only after the channel field.
      if (!pipelined && !cur.value_valid && data_mask[pos]) config_errors++;
      level = cur.miso_word[pos];
      cur.bits_out++;
    end
  endfunction

  function automatic void sample (input logic bit_in);
    cur.mosi_word = {cur.mosi_word[30:0], bit_in};
    cur.bits_in++;
    if (!pipelined && !cur.channel_known && frame_bits > chan_lsb &&
        cur.bits_in == frame_bits - chan_lsb) begin
      cur.channel = int'(cur.mosi_word[CH_W-1:0]) % CHANNELS;
      cur.channel_known = 1'b1;
      cur.value = values[cur.channel];
      cur.value_valid = 1'b1;
      // Bits already sent keep their junk.
      cur.miso_word = frame_word(cur.value);
    end
  endfunction

  function automatic void end_frame();
    int unsigned ch_pos;
    cur.end_clk = i_now;
    // A frame cut short (a reset of the master) is logged, not an error.
    if (cur.bits_in != frame_bits) cut_frames++;
    // The channel field as received, wherever the frame stopped.
    if (cur.bits_in == frame_bits) begin
      ch_pos = chan_lsb;
      cur.channel = int'((cur.mosi_word >> ch_pos) & field_mask(CH_W)) % CHANNELS;
      cur.channel_known = 1'b1;
    end
    if (pipelined && cur.channel_known) begin
      conv_value = values[cur.channel];
      conv_valid = 1'b1;
    end
    log_q.push_back(cur);
    frames_total++;
  endfunction

  // Evaluated in the middle of every clock on the levels of that clock; MOSI
  // is taken as it was in the clock before the sampling edge.
  always @(negedge i_clk) begin
    logic cs_now;
    logic sclk_now;
    bit   leading;
    // Block variables of an always are static: assigned, not initialized.
    cs_now   = i_cs_n;
    sclk_now = i_sclk;
    if (cs_prev === 1'b1 && cs_now === 1'b0) begin
      selected = 1'b1;
      start_frame();
      if (!cpha) launch();
      else level = junk[0];
    end else if (cs_now === 1'b0 && selected && sclk_now !== sclk_prev) begin
      leading = (sclk_now !== cpol);
      if (leading != cpha) sample (mosi_prev);
      else launch();
    end else if (cs_prev === 1'b0 && cs_now === 1'b1 && selected) begin
      selected = 1'b0;
      end_frame();
    end
    for (int i = int'(DELAY_MAX); i > 0; i--) begin
      hist_level[i] = hist_level[i-1];
      hist_drive[i] = hist_drive[i-1];
    end
    hist_level[0] = level;
    hist_drive[0] = selected;
    o_miso = hist_level[miso_delay];
    o_drive = hist_drive[miso_delay];
    cs_prev = cs_now;
    sclk_prev = sclk_now;
    mosi_prev = i_mosi;
  end

  // A converter forgets its conversion on power-up (the bench calls this on a
  // chip reset, never on the sequencer's).
  function automatic void power_up();
    conv_valid = 1'b0;
    log_q.delete();
  endfunction

endmodule
