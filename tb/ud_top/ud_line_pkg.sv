// Types of the ud_port benches' line and bus models: one byte as the UART
// sender puts it on the line (with its faults), one byte as the receiver on
// o_tx measured it, and one Wishbone access as the memory model saw it.
package ud_line_pkg;

  // How a sent byte is shaped on the line.
  typedef enum int {
    SEND_NORMAL,   // start, eight data bits LSB first, stop
    SEND_GLITCH,   // a start bit only `len` clocks low, then idle
    SEND_FRAMING,  // the stop bit driven low for its whole bit time
    SEND_BREAK,    // the line low for `len` clocks, then high
    SEND_PIN       // each bit right only in clock `pin_at` of the bit, wrong elsewhere
  } send_kind_e;

  typedef struct {
    logic [7:0]  data;
    send_kind_e  kind;
    // Bit time in thousandths of a clock; 0 means CLK_DIV exactly.
    int unsigned bit_milli;
    // Idle (high) clocks before the start bit.
    int unsigned idle;
    // SEND_GLITCH and SEND_BREAK: clocks the line is low.
    int unsigned len;
    // SEND_PIN: the clock of every bit, counted from the start bit's first
    // low clock, that carries the right value.
    int unsigned pin_at;
  } send_byte_t;

  // One frame the receiver saw on o_tx.
  typedef struct {
    logic [7:0]      data;
    bit              stop_ok;
    longint unsigned start_clk;  // first clock of the start bit
    longint unsigned gap;        // idle clocks between the last stop bit and this start bit
    bit              first;      // no frame before it since the last clear
  } recv_byte_t;

  // Answers of the Wishbone memory model for one access.
  typedef enum int {
    ANS_ACK,
    ANS_ERR,
    ANS_NONE,  // no answer: the master drops the request
    ANS_BOTH   // ACK and ERR together (a faulty target)
  } answer_e;

  // A planned answer: its kind and the wait states before it (0: in the
  // request's first clock, combinationally).
  typedef struct {
    answer_e     kind;
    int unsigned waits;
  } plan_t;

  typedef struct {
    bit              we;
    logic [29:0]     adr;
    logic [3:0]      sel;
    logic [31:0]     dat_w;
    logic [31:0]     dat_r;
    answer_e         result;     // ANS_NONE: dropped by the master
    plan_t           plan;       // the answer the memory planned
    longint unsigned start_clk;  // first clock with CYC and STB
    longint unsigned end_clk;    // the answer clock, or the last clock before the drop
  } mem_access_t;

  // Bit edge k of a frame, in clocks from its first start-bit clock, at a bit
  // time of bit_milli thousandths of a clock (rounded to the nearest clock).
  function automatic int unsigned bit_edge(int unsigned k, int unsigned bit_milli);
    return int'((longint'(k) * bit_milli + 500) / 1000);
  endfunction

endpackage
