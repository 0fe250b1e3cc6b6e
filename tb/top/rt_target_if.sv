// Target side of the host bus in the top-level bench: the ready driver (wait
// states at the start of each strobe, from the ready model) and the read-data
// driver; both watch the host's pins and change theirs after the host's.
interface rt_target_if (
    input logic       i_clk,
    input logic       i_cs_n,
    input logic       i_rd_n,
    input logic [3:0] i_wr_n
);
  import rt_top_pkg::*;

  // The host's pins change 2 units after the rising edge; ready follows at
  // 3 and the read data at 4, well before the falling edge where the
  // reference model reads the pins.
  localparam int unsigned RDY_DELAY = 3;
  localparam int unsigned DATA_DELAY = 1;

  logic               rdy_n;
  logic        [31:0] rdata;  // what the target puts on the data pins

  ready_model         rdy;
  int unsigned        lanes_n;  // write lanes of the build (DATA_W / 8)
  bit                 junk_en;  // random values on pins nobody samples
  // The cycle the host runs next or now: read data, its strobe length and
  // whether the data settles only in the last strobe clock.
  logic        [31:0] cyc_data;
  int unsigned        cyc_t_st;
  bit                 cyc_jitter;
  int unsigned        strobe_clocks;  // strobe clocks of this strobe before this clock
  int unsigned        read_ready;  // read strobe clocks with ready, before this clock
  bit                 last_clock;  // this clock ends the read strobe if ready stays low

  initial begin
    rdy = new();
    lanes_n = 2;
    junk_en = 1'b1;
    cyc_data = '0;
    cyc_t_st = 3;
    cyc_jitter = 1'b0;
    strobe_clocks = 0;
    read_ready = 0;
    rdy_n = 1'b0;
    rdata = '0;
  end

  function automatic logic [31:0] junk_data();
    return junk_en ? $urandom : '0;
  endfunction

  function automatic logic junk_bit();
    return junk_en ? 1'($urandom) : 1'b0;
  endfunction

  function automatic bit strobe_on();
    logic [3:0] lane_mask = (4'h1 << lanes_n) - 1;
    return i_rd_n === 1'b0 || ((~i_wr_n) & lane_mask) != 0;
  endfunction

  // Wait states and read data of the next cycle of the host.
  function automatic void set_cycle(int unsigned waits, logic [31:0] data, int unsigned t_st,
                                    bit jitter);
    rdy.set_cycle(waits);
    cyc_data   = data;
    cyc_t_st   = t_st;
    cyc_jitter = jitter;
  endfunction

  always @(posedge i_clk) begin
    // the clock that just ended, as the edge sampled it
    if (strobe_on()) strobe_clocks++;
    else strobe_clocks = 0;
    if (i_rd_n === 1'b0 && strobe_on()) begin
      if (rdy_n === 1'b0) read_ready++;
    end else begin
      read_ready = 0;
    end
    #(RDY_DELAY);
    rdy_n = strobe_on() ? rdy.rdy_n(strobe_clocks) : junk_bit();
    #(DATA_DELAY);
    if (i_rd_n === 1'b0) begin
      // the read data settles once ready is low; with jitter only in the
      // strobe clock that ends the read
      last_clock = rdy_n === 1'b0 && read_ready == cyc_t_st - 1;
      rdata = (rdy_n !== 1'b0 || (cyc_jitter && !last_clock)) ? junk_data() : cyc_data;
    end else begin
      rdata = junk_data();
    end
  end

endinterface
