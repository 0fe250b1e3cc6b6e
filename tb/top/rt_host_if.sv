// Host-bus master of the top-level bench, ported from the KS8695PX host-bus
// BFM (state machine ibcsm): idle, address setup, chip-select setup, strobe,
// hold, finish, each phase a knob per cycle, with the ready model and faults.
// Pins are at the widest parameter set; the bench connects the low bits.
interface rt_host_if (
    input logic i_clk
);
  import rt_top_pkg::*;

  logic        cs_n;
  logic        rd_n;
  logic [ 3:0] wr_n;
  logic        rdy_n;
  logic [15:0] addr;
  logic [31:0] data;

  // Pins change 2 time units after the rising edge, so they are stable at
  // the next edge and at the falling edge where the reference model reads
  // them.
  clocking cb @(posedge i_clk);
    default input #1step output #2;
    output cs_n;
    output rd_n;
    output wr_n;
    output rdy_n;
    output addr;
    output data;
  endclocking

  ready_model             rdy;
  int unsigned            lanes_n;  // write lanes of the build (DATA_W / 8)
  logic            [15:0] held_addr;  // the BFM keeps its address between cycles
  longint unsigned        cycles_done;
  bit                     junk_en;  // random values on pins nobody samples
  bit                     busy;

  initial begin
    rdy = new();
    cycles_done = 0;
    junk_en = 1'b1;
    busy = 1'b0;
    held_addr = '0;
    lanes_n = 2;
  end

  // Idle pins from the first clock on, while the block is in reset.
  task automatic park();
    cb.cs_n  <= 1'b1;
    cb.rd_n  <= 1'b1;
    cb.wr_n  <= '1;
    cb.rdy_n <= 1'b0;
    cb.addr  <= '0;
    cb.data  <= '0;
  endtask

  function automatic logic [31:0] junk_data();
    return junk_en ? $urandom : '0;
  endfunction

  function automatic logic junk_bit();
    return junk_en ? 1'($urandom) : 1'b0;
  endfunction

  // One clock of pins, sampled at the next rising edge. Callers resume on
  // the rising edge; waiting on the edge itself rather than the clocking
  // event keeps every caller of the bench in step, whichever of the two
  // the simulator wakes first.
  task automatic drive(input logic cs_nv, input logic rd_nv, input logic [3:0] wr_nv,
                       input logic rdy_nv, input logic [15:0] addr_v, input logic [31:0] data_v);
    cb.cs_n  <= cs_nv;
    cb.rd_n  <= rd_nv;
    cb.wr_n  <= wr_nv;
    cb.rdy_n <= rdy_nv;
    cb.addr  <= addr_v;
    cb.data  <= data_v;
    @(posedge i_clk);
  endtask

  // The BFM idle state: chip select and strobes inactive, address kept.
  task automatic idle(input int unsigned clocks);
    repeat (clocks) drive(1'b1, 1'b1, '1, junk_bit(), held_addr, junk_data());
  endtask

  // Clocks a cycle takes from the call to its finish sample.
  function automatic int unsigned cycle_len(host_cycle c);
    int unsigned len = c.chained ? 0 : (c.gap + c.t_as + c.t_cs);
    if (!c.cs_only && c.t_st > 0) len += c.wait_w + c.t_st;
    return len + c.t_hold + (c.skip_finish ? 0 : 1);
  endfunction

  task automatic run_cycle(input host_cycle c);
    logic [15:0] cyc_addr = c.addr;
    logic [31:0] cyc_data = c.data;
    logic [3:0] lanes = c.lanes;
    bit drive_data = c.is_write || c.cs_only;
    bit cs_to_end = c.f_cs_drop_at >= 0 && c.f_cs_drop_len == 0;
    int unsigned total = c.wait_w + c.t_st;
    busy = 1'b1;
    if (!c.chained) begin
      idle(c.gap);
      held_addr = cyc_addr;
      // address_setup: address (and write data) out, chip select inactive
      repeat (c.t_as)
      drive(1'b1, 1'b1, '1, junk_bit(), cyc_addr, drive_data ? cyc_data : junk_data());
      // cs_setup: chip select active, no strobe
      repeat (c.t_cs)
      drive(c.f_no_cs, 1'b1, '1, junk_bit(), cyc_addr, drive_data ? cyc_data : junk_data());
    end
    held_addr = cyc_addr;
    if (!c.cs_only && c.t_st > 0) begin
      int unsigned n = 0;
      int unsigned ready_clocks = 0;
      rdy.set_cycle(c.wait_w);
      // stall_1..stall_N: the strobe; a clock with ready high does not count
      while (ready_clocks < c.t_st) begin
        bit wait_state = rdy.rdy_n(n);
        bit last = !wait_state && ready_clocks == c.t_st - 1;
        bit cs_act = !c.f_no_cs && !(c.f_cs_drop_at >= 0 && n >= c.f_cs_drop_at &&
                                     (c.f_cs_drop_len == 0 || n < c.f_cs_drop_at + c.f_cs_drop_len));
        logic [3:0] wr_v = '1;
        logic [31:0] data_v;
        if (c.is_write || c.f_rw_both) begin
          for (int l = 0; l < lanes_n; l++) begin
            bit act = lanes[l] && !(l == c.f_lane_short && n + c.f_lane_cut >= total);
            wr_v[l] = !act;
          end
        end
        if (c.is_write) data_v = (c.data_jitter && !last) ? junk_data() : cyc_data;
        else data_v = (wait_state || (c.data_jitter && !last)) ? junk_data() : cyc_data;
        drive(!cs_act, c.is_write ? !c.f_rw_both : 1'b0, wr_v, wait_state, cyc_addr, data_v);
        n++;
        if (!wait_state) ready_clocks++;
      end
    end
    // hold: chip select still active, strobes inactive, write data kept
    repeat (c.t_hold)
      drive(c.f_no_cs || cs_to_end, 1'b1, '1, junk_bit(), cyc_addr,
            drive_data ? cyc_data : junk_data());
    // finish: chip select inactive
    if (!c.skip_finish) drive(1'b1, 1'b1, '1, junk_bit(), cyc_addr, junk_data());
    cycles_done++;
    busy = 1'b0;
  endtask

endinterface
