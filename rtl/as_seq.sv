// as_adc_seq sequencer and trigger unit: trigger select, prescale, software
// start, overrun, the delay count, frame issue from the table, the entry of
// each received frame (plain and pipelined) and the sequence end.
module as_seq
  import as_pkg::*;
#(
    parameter int unsigned SEQ_N = 8
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_trig_zero,
    input  logic                                    i_trig_peak,
    input  logic                                    i_sw_start,
    input  logic [              1:0]                i_trig_sel,
    input  logic [AS_PRESCALE_W-1:0]                i_prescale,
    input  logic                                    i_prescale_clr,
    input  logic [   AS_DELAY_W-1:0]                i_delay,
    input  logic [     AS_IDX_W-1:0]                i_len_m1,
    input  logic                                    i_pipe,
    input  logic [        SEQ_N-1:0][AS_WORD_W-1:0] i_tab_cmd,
    input  logic [        SEQ_N-1:0][  AS_CS_W-1:0] i_tab_cs,
    output logic                                    o_busy,
    output logic                                    o_accept,
    output logic                                    o_overrun,
    output logic                                    o_seq_end,
    output logic                                    o_start,
    output logic [      AS_CS_W-1:0]                o_start_cs,
    output logic [    AS_WORD_W-1:0]                o_start_cmd,
    input  logic                                    i_ready,
    input  logic                                    i_rx_valid,
    output logic                                    o_res_valid,
    output logic [     AS_IDX_W-1:0]                o_res_entry,
    input  logic                                    i_res_busy
);

  // Trigger inputs and the software start, registered once: every source
  // has the same fixed latency to the first CS edge.
  logic                              trig_zero_r;
  logic                              trig_peak_r;
  logic                              sw_start_r;
  logic          [AS_PRESCALE_W-1:0] pre_cnt_r;
  logic          [AS_PRESCALE_W-1:0] pre_cnt_nxt;
  as_seq_state_e                     state_r;
  as_seq_state_e                     state_nxt;
  logic          [   AS_DELAY_W-1:0] dly_r;
  logic          [   AS_DELAY_W-1:0] dly_nxt;
  // Frames started and frames received in this sequence, 0 to M.
  logic          [     AS_FRM_W-1:0] issued_r;
  logic          [     AS_FRM_W-1:0] issued_nxt;
  logic          [     AS_FRM_W-1:0] received_r;
  logic          [     AS_FRM_W-1:0] received_nxt;

  logic                              hw_event;
  logic                              hw_fire;
  logic                              trigger;
  logic          [     AS_FRM_W-1:0] frames;
  logic          [     AS_FRM_W-1:0] last_entry;
  logic          [     AS_IDX_W-1:0] issue_entry;
  logic                              frames_left;

  // The trigger, busy and accept terms depend on registers alone, in a block
  // of their own: the register file takes them for its lock and returns the
  // prescale clear, so sharing a block with the prescale count or the state
  // machine would look like a loop.
  always_comb begin
    hw_event  = (trig_zero_r && i_trig_sel[AS_TRIG_ZERO]) || (trig_peak_r && i_trig_sel[AS_TRIG_PEAK]);
    hw_fire = hw_event && (pre_cnt_r == i_prescale);
    trigger = hw_fire || sw_start_r;
    o_busy = (state_r != SEQ_IDLE);
    o_accept = trigger && !o_busy;
    o_overrun = trigger && o_busy;
  end

  always_comb begin
    pre_cnt_nxt = pre_cnt_r;
    // A CTRL write restarts the prescale; skipped events count in any state.
    if (i_prescale_clr) pre_cnt_nxt = '0;
    else if (hw_fire) pre_cnt_nxt = '0;
    else if (hw_event) pre_cnt_nxt = pre_cnt_r + 1'b1;
  end

  // The frame to issue depends on registers and the table alone, in a block
  // of its own, apart from the state machine that takes the SPI master's
  // ready, which itself takes the chip select chosen here.
  always_comb begin
    // M frames: LEN, plus the extra frame of a pipelined converter.
    last_entry  = AS_FRM_W'(i_len_m1);
    frames      = last_entry + 1'b1 + AS_FRM_W'(i_pipe);
    frames_left = (issued_r != frames);
    // The extra frame repeats the last entry.
    issue_entry = (issued_r > last_entry) ? i_len_m1 : issued_r[AS_IDX_W-1:0];
    o_start_cs  = i_tab_cs[issue_entry];
    o_start_cmd = i_tab_cmd[issue_entry];
  end

  always_comb begin
    state_nxt  = state_r;
    dly_nxt    = dly_r;
    issued_nxt = issued_r;
    o_start    = 1'b0;
    o_seq_end  = 1'b0;
    case (state_r)
      SEQ_IDLE: begin
        if (o_accept) begin
          state_nxt  = SEQ_DELAY;
          dly_nxt    = i_delay;
          issued_nxt = '0;
        end
      end
      SEQ_DELAY: begin
        if (dly_r == '0) begin
          o_start    = 1'b1;
          issued_nxt = issued_r + 1'b1;
          state_nxt  = SEQ_RUN;
        end else begin
          dly_nxt = dly_r - 1'b1;
        end
      end
      SEQ_RUN: begin
        if (i_ready && frames_left) begin
          o_start    = 1'b1;
          issued_nxt = issued_r + 1'b1;
        end else if (i_ready && (received_r == frames) && !i_res_busy) begin
          // The last result is written and the last quiet time is over.
          o_seq_end = 1'b1;
          state_nxt = SEQ_IDLE;
        end
      end
      default: state_nxt = SEQ_IDLE;
    endcase

    // Received frames are numbered from 0; a pipelined converter returns
    // the previous conversion, so frame k belongs to entry k-1 and frame 0
    // is dropped.
    received_nxt = received_r;
    if (o_accept) received_nxt = '0;
    else if (i_rx_valid && (state_r == SEQ_RUN)) received_nxt = received_r + 1'b1;
    o_res_valid = i_rx_valid && (state_r == SEQ_RUN) && !(i_pipe && (received_r == '0));
    o_res_entry = i_pipe ? AS_IDX_W'(received_r - 1'b1) : AS_IDX_W'(received_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_zero_r <= 1'b0;
      trig_peak_r <= 1'b0;
      sw_start_r  <= 1'b0;
      pre_cnt_r   <= '0;
      state_r     <= SEQ_IDLE;
      dly_r       <= '0;
      issued_r    <= '0;
      received_r  <= '0;
    end else begin
      trig_zero_r <= i_trig_zero;
      trig_peak_r <= i_trig_peak;
      sw_start_r  <= i_sw_start;
      pre_cnt_r   <= pre_cnt_nxt;
      state_r     <= state_nxt;
      dly_r       <= dly_nxt;
      issued_r    <= issued_nxt;
      received_r  <= received_nxt;
    end
  end

`ifndef SYNTHESIS
  // Sequences accepted minus sequences ended: 1 while busy, else 0.
  logic [31:0] accepted_cnt_r;
  logic [31:0] ended_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_cnt_r <= '0;
      ended_cnt_r    <= '0;
    end else begin
      accepted_cnt_r <= accepted_cnt_r + 32'(o_accept);
      ended_cnt_r    <= ended_cnt_r + 32'(o_seq_end);
    end
  end

  // A sequence never starts while one runs.
  a_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |-> (state_r == SEQ_IDLE));
  a_one_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (accepted_cnt_r - ended_cnt_r) == 32'(o_busy));
  a_delay_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == SEQ_DELAY) && $past(
      i_rst_n
  ) |-> $past(
      state_r == SEQ_DELAY
  ) || $past(
      o_accept
  ));
  // Frames start only inside a sequence, to a ready master, M per sequence.
  a_start_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> i_ready && o_busy);
  a_issued_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> (issued_r <= frames));
  a_received_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) received_r <= issued_r);
  a_end_all_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seq_end |-> (issued_r == frames) && (received_r == frames));
  a_trigger_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_accept && o_overrun));
  a_res_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_res_valid |-> (o_res_entry <= i_len_m1) && (32'(o_res_entry) < SEQ_N));
  a_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_len_m1) < SEQ_N);
`endif

endmodule
