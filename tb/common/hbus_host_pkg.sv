// Host-bus master model ported from the KS8695PX host-bus BFM (state machine
// ibcsm): the per-cycle descriptor with its four timing knobs, the idle gap,
// byte lanes and fault injections. Independent of any block's types; fields
// are at the widest pins the interface hbus_host_if carries.
package hbus_host_pkg;

  localparam int unsigned HB_ADDR_MAX = 32;
  localparam int unsigned HB_DATA_MAX = 32;
  localparam int unsigned HB_LANES_MAX = HB_DATA_MAX / 8;

  // One bus cycle as the BFM runs it: idle gap, address setup, chip-select
  // setup, strobe, hold, finish. The strobe lasts t_st ready clocks: a strobe
  // clock that ends with ready high (a wait state) does not count.
  class hbus_cycle;
    bit is_write;
    bit cs_only;  // chip select without any strobe
    logic [HB_ADDR_MAX-1:0] addr;
    logic [HB_DATA_MAX-1:0] data;  // write data
    logic [HB_LANES_MAX-1:0] lanes;  // write lanes that take part
    int unsigned gap;  // idle clocks before address setup (the BFM idle state)
    int unsigned t_as;  // address_setup_time; 0: address and chip select together
    int unsigned t_cs;  // chip_select_setup_time; 0: chip select and strobe together
    int unsigned t_st;  // oe_we_active_time, ready clocks only
    int unsigned t_hold;  // chip_select_hold_time
    bit chained;  // strobe right after the previous hold, chip select held
    bit data_jitter;  // write data settles only in the last strobe clock
    bit f_no_cs;  // strobe without chip select
    bit f_rw_both;  // read and write strobes together
    int f_cs_drop_at;  // strobe clock where chip select goes inactive, -1 none
    int unsigned f_cs_drop_len;  // clocks chip select stays inactive; 0: to the end
    int f_lane_short;  // write lane whose strobe ends early, -1 none
    int unsigned f_lane_cut;  // ready clocks that lane ends early
    bit skip_finish;  // the next cycle is chained onto this one
    // Filled in by the run.
    logic [HB_DATA_MAX-1:0] rdata;  // read: the data pins at the end of the strobe
    int unsigned waits_seen;  // strobe clocks that ended with ready high

    function new();
      is_write = 1'b0;
      cs_only = 1'b0;
      addr = '0;
      data = '0;
      lanes = '1;
      gap = 1;
      t_as = 1;
      t_cs = 1;
      t_st = 3;
      t_hold = 0;
      chained = 1'b0;
      data_jitter = 1'b0;
      f_no_cs = 1'b0;
      f_rw_both = 1'b0;
      f_cs_drop_at = -1;
      f_cs_drop_len = 0;
      f_lane_short = -1;
      f_lane_cut = 0;
      skip_finish = 1'b0;
      rdata = '0;
      waits_seen = 0;
    endfunction

    // The BFM's nominal read (7 clocks back to back) or write (8 clocks).
    function void nominal(bit write, logic [HB_ADDR_MAX-1:0] address,
                          logic [HB_DATA_MAX-1:0] value);
      is_write = write;
      addr = address;
      data = value;
      t_hold = write ? 1 : 0;
    endfunction

    virtual function string sprint();
      return $sformatf(
          "%s a=%h d=%h lanes=%h gap=%0d as=%0d cs=%0d st=%0d hold=%0d%s%s%s%s%s%s",
          cs_only ? "CS_ONLY" : (is_write ? "WRITE" : "READ"),
          addr,
          data,
          lanes,
          gap,
          t_as,
          t_cs,
          t_st,
          t_hold,
          chained ? " chained" : "",
          f_no_cs ? " no_cs" : "",
          f_rw_both ? " rw_both" : "",
          f_cs_drop_at >= 0 ? $sformatf(
              " cs_drop@%0d/%0d", f_cs_drop_at, f_cs_drop_len
          ) : "",
          f_lane_short >= 0 ? $sformatf(
              " lane%0d-%0d", f_lane_short, f_lane_cut
          ) : "",
          data_jitter ? " jitter" : ""
      );
    endfunction
  endclass

endpackage
