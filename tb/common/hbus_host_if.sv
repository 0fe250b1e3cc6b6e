// Host-bus master ported from the KS8695PX host-bus BFM (state machine ibcsm):
// idle, address setup, chip-select setup, strobe, hold, finish, each phase a
// knob per cycle (hbus_host_pkg::hbus_cycle). Ready and the data pins are
// inputs: the strobe counts only clocks that end with ready low.
interface hbus_host_if #(
    parameter int unsigned ADDR_W = 16,
    parameter int unsigned DATA_W = 32
) (
    input logic              i_clk,
    input logic              i_rdy_n,  // from the target; high is a wait state
    input logic [DATA_W-1:0] i_data    // the data pins as the bus shows them
);
  import hbus_host_pkg::*;

  localparam int unsigned LANES = DATA_W / 8;

  logic              cs_n;
  logic              rd_n;
  logic [ LANES-1:0] wr_n;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] data;  // driven onto the data pins while data_oe is high
  logic              data_oe;

  // Pins change 2 time units after the rising edge, so they are stable at
  // the next edge.
  clocking cb @(posedge i_clk);
    default output #2;
    output cs_n;
    output rd_n;
    output wr_n;
    output addr;
    output data;
    output data_oe;
  endclocking

  int unsigned                  lanes_n;  // write lanes in use (LANES unless narrowed)
  logic            [ADDR_W-1:0] held_addr;  // the BFM keeps its address between cycles
  longint unsigned              cycles_done;
  bit                           junk_en;  // random write data in the clocks data_jitter spoils
  bit                           busy;
  int unsigned                  max_waits;  // wait states in one strobe before giving up; 0: none
  logic                         last_rdy_n;  // ready as the last edge sampled it
  logic            [DATA_W-1:0] last_data;  // the data pins as the last edge sampled them
  logic            [DATA_W-1:0] last_rdata;  // read data of the last read cycle

  initial begin
    cycles_done = 0;
    junk_en = 1'b1;
    busy = 1'b0;
    held_addr = '0;
    lanes_n = LANES;
    max_waits = 0;
    last_rdy_n = 1'b0;
    last_data = '0;
    last_rdata = '0;
  end

  // Idle pins from the first clock on, while the target is in reset.
  task automatic park();
    cb.cs_n <= 1'b1;
    cb.rd_n <= 1'b1;
    cb.wr_n <= '1;
    cb.addr <= '0;
    cb.data <= '0;
    cb.data_oe <= 1'b0;
  endtask

  function automatic logic [DATA_W-1:0] junk_data();
    logic [DATA_W-1:0] value = '0;
    if (junk_en) for (int i = 0; i < DATA_W; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  // One clock of pins, sampled at the next rising edge. Returns on that edge
  // (the edge itself, not the clocking event, so that every caller that
  // waits on the edge stays in step) with ready and the data pins as they
  // were before it, in last_rdy_n and last_data: whatever drives them must
  // change them after the edge (a nonblocking update or a delay).
  task automatic drive(input logic cs_nv, input logic rd_nv, input logic [LANES-1:0] wr_nv,
                       input logic [ADDR_W-1:0] addr_v, input logic [DATA_W-1:0] data_v,
                       input logic oe_v);
    cb.cs_n <= cs_nv;
    cb.rd_n <= rd_nv;
    cb.wr_n <= wr_nv;
    cb.addr <= addr_v;
    cb.data <= data_v;
    cb.data_oe <= oe_v;
    @(posedge i_clk);
    last_rdy_n = i_rdy_n;
    last_data  = i_data;
  endtask

  // The BFM idle state: chip select and strobes inactive, address kept, data
  // pins released.
  task automatic idle(input int unsigned clocks);
    repeat (clocks) drive(1'b1, 1'b1, '1, held_addr, data, 1'b0);
  endtask

  // Clocks a cycle takes from the call to its finish sample, with `waits`
  // wait states in its strobe.
  function automatic int unsigned cycle_len(hbus_cycle c, int unsigned waits = 0);
    int unsigned len = c.chained ? 0 : (c.gap + c.t_as + c.t_cs);
    if (!c.cs_only && c.t_st > 0) len += waits + c.t_st;
    return len + c.t_hold + (c.skip_finish ? 0 : 1);
  endfunction

  task automatic run_cycle(input hbus_cycle c);
    logic [ADDR_W-1:0] cyc_addr = c.addr[ADDR_W-1:0];
    logic [DATA_W-1:0] cyc_data = c.data[DATA_W-1:0];
    // the host drives the data pins for a write and a chip-select-only cycle;
    // for a read the target drives them
    bit drive_data = c.is_write || c.cs_only;
    bit cs_to_end = c.f_cs_drop_at >= 0 && c.f_cs_drop_len == 0;
    busy = 1'b1;
    c.waits_seen = 0;
    if (!c.chained) begin
      idle(c.gap);
      held_addr = cyc_addr;
      // address_setup: address (and write data) out, chip select inactive
      repeat (c.t_as) drive(1'b1, 1'b1, '1, cyc_addr, cyc_data, drive_data);
      // cs_setup: chip select active, no strobe
      repeat (c.t_cs) drive(c.f_no_cs, 1'b1, '1, cyc_addr, cyc_data, drive_data);
    end
    held_addr = cyc_addr;
    if (!c.cs_only && c.t_st > 0) begin
      int unsigned n = 0;
      int unsigned ready_clocks = 0;
      // stall_1..stall_N: the strobe; a clock that ends with ready high does
      // not count toward its length
      while (ready_clocks < c.t_st) begin
        bit cs_act = !c.f_no_cs && !(c.f_cs_drop_at >= 0 && n >= c.f_cs_drop_at &&
                                     (c.f_cs_drop_len == 0 || n < c.f_cs_drop_at + c.f_cs_drop_len));
        logic [LANES-1:0] wr_v = '1;
        logic [DATA_W-1:0] data_v = cyc_data;
        if (c.is_write || c.f_rw_both) begin
          for (int l = 0; l < int'(lanes_n) && l < int'(LANES); l++) begin
            bit act = c.lanes[l] && !(l == c.f_lane_short && ready_clocks + c.f_lane_cut >= c.t_st);
            wr_v[l] = !act;
          end
        end
        if (c.is_write && c.data_jitter && ready_clocks != c.t_st - 1) data_v = junk_data();
        drive(!cs_act, c.is_write ? !c.f_rw_both : 1'b0, wr_v, cyc_addr, data_v, c.is_write);
        n++;
        if (last_rdy_n === 1'b0) begin
          ready_clocks++;
          if (ready_clocks == c.t_st && !c.is_write) begin
            c.rdata = last_data;
            last_rdata = last_data;
          end
        end else begin
          c.waits_seen++;
          if (max_waits != 0 && c.waits_seen >= max_waits) begin
            $error("hbus_host_if: no ready after %0d wait states at address 0x%h", c.waits_seen,
                   cyc_addr);
            break;
          end
        end
      end
    end
    // hold: chip select still active, strobes inactive, write data kept
    repeat (c.t_hold) drive(c.f_no_cs || cs_to_end, 1'b1, '1, cyc_addr, cyc_data, drive_data);
    // finish: chip select inactive, data pins released
    if (!c.skip_finish) drive(1'b1, 1'b1, '1, cyc_addr, cyc_data, 1'b0);
    cycles_done++;
    busy = 1'b0;
  endtask

endinterface
