// Clock-level signals of the top-level bench besides the buses: reset and
// the two DUT outputs that are not Wishbone.
interface rt_ctl_if (
    input logic clk
);
  logic rst_n;
  logic irq;
  logic trig;
endinterface
