// Overcurrent input driver of the top-level bench: i_trip pulses of whole
// clocks or shorter, with edges placed between a rising and the next falling
// clock edge, where the reference model reads the pin.
interface rt_trip_if (
    input logic i_clk
);
  localparam int unsigned PERIOD = 20;  // the bench clock period
  logic trip;
  // Rising edge that first samples the last pulse (p of doc/spec.rst).
  longint unsigned last_first_edge;
  longint unsigned edges;

  initial begin
    trip = 1'b0;
    edges = 0;
    last_first_edge = 0;
  end

  always @(posedge i_clk) edges <= edges + 1;

  // Every task is called right after a rising edge.
  // A pulse of `clocks` periods rising `offset` units after this edge
  // (offset 1 to 8), so the next edge is the first to sample it.
  task automatic pulse(input int unsigned clocks, input int unsigned offset);
    #(offset);
    last_first_edge = edges + 1;
    trip = 1'b1;
    #(clocks * PERIOD);
    trip = 1'b0;
  endtask

  // A glitch of `len` units that starts and ends between a rising edge and
  // the falling edge after it: no edge samples it.
  task automatic glitch(input int unsigned offset, input int unsigned len);
    #(offset);
    trip = 1'b1;
    #(len);
    trip = 1'b0;
  endtask

  // A pulse shorter than a period that still spans one rising edge: high
  // from 8 units after this edge to 3 units after the next one.
  task automatic short_across_edge();
    #8;
    last_first_edge = edges + 1;
    trip = 1'b1;
    #(PERIOD - 5);
    trip = 1'b0;
  endtask

endinterface
