// Wishbone B4 classic master for the benches: bus signals, a master clocking
// block and blocking write, read, back-to-back pair and abandon tasks. A task
// called just after a rising edge starts its request in the clock that edge
// begins (one called in the low half waits for the next edge); every task
// returns just after an edge. No ACK or ERR in RESP_TIMEOUT clocks stops the run.
interface rt_wb_if (
    input logic clk
);
  localparam int unsigned RESP_TIMEOUT = 16;

  logic                   cyc;
  logic                   stb;
  logic                   we;
  logic            [11:2] adr;
  logic            [ 3:0] sel;
  logic            [31:0] dat_w;
  logic            [31:0] dat_r;
  logic                   ack;
  logic                   err;

  // Rising edges since time zero; during the clock after edge k it reads k.
  longint unsigned        clk_count;
  // Clock number of the last response seen (the ACK or ERR clock), and of the
  // request clock that it answered.
  longint unsigned        last_resp_clk;
  longint unsigned        last_req_clk;
  // Extra idle clocks after every transfer; STB is always low for at least
  // the clock after the response clock (keep clear).
  int unsigned            idle_clocks;

  clocking cb_m @(posedge clk);
    default input #1step output #0;
    output cyc;
    output stb;
    output we;
    output adr;
    output sel;
    output dat_w;
    input dat_r;
    input ack;
    input err;
    input clk_count;
  endclocking

  initial begin
    clk_count = 0;
    last_resp_clk = 0;
    last_req_clk = 0;
    idle_clocks = 0;
  end

  always @(posedge clk) clk_count <= clk_count + 1;

  // The bus is idle from the first clock edge on, whatever the bench does first.
  initial wb_idle();

  // Drive an idle bus; call before reset is released.
  task automatic wb_idle();
    cb_m.cyc <= 1'b0;
    cb_m.stb <= 1'b0;
    cb_m.we <= 1'b0;
    cb_m.adr <= '0;
    cb_m.sel <= '0;
    cb_m.dat_w <= '0;
  endtask

  // Wait for a number of clocks on the master clocking block.
  task automatic wb_wait(input int unsigned clocks);
    repeat (clocks) @(cb_m);
  endtask

  // One classic transfer. With keep set, CYC and STB stay high after the
  // response, so the request of the next call (made at once) starts in the
  // clock after the response clock; the last call of such a run clears keep.
  task automatic wb_xfer(input logic write, input logic [11:0] addr_byte, input logic [31:0] data,
                         input logic [3:0] byte_sel, input logic keep, output logic [31:0] rdata,
                         output logic resp_err);
    int unsigned waited;
    if (clk !== 1'b1) @(cb_m);
    cb_m.cyc <= 1'b1;
    cb_m.stb <= 1'b1;
    cb_m.we <= write;
    cb_m.adr <= addr_byte[11:2];
    cb_m.sel <= byte_sel;
    cb_m.dat_w <= data;
    waited = 0;
    do begin
      @(cb_m);
      waited++;
      if (waited == 1) last_req_clk = cb_m.clk_count;
      if (waited > RESP_TIMEOUT) begin
        $fatal(1, "rt_wb_if: no ACK or ERR within %0d clocks for a %s at 0x%03h", RESP_TIMEOUT,
               write ? "write" : "read", addr_byte);
      end
    end while (!(cb_m.ack || cb_m.err));
    last_resp_clk = cb_m.clk_count;
    rdata = cb_m.dat_r;
    resp_err = cb_m.err;
    if (!keep) begin
      cb_m.cyc <= 1'b0;
      cb_m.stb <= 1'b0;
      cb_m.we  <= 1'b0;
      repeat (1 + idle_clocks) @(cb_m);
    end
  endtask

  // Two classic transfers back to back in one bus cycle: CYC and STB stay high
  // through the first response, and the second request is presented in the
  // clock right after the first response clock (B4 classic lets the master
  // start its next strobe right after ACK or ERR), the earliest clock this
  // slave can take a new request in. first_req_clk and first_resp_clk are the
  // first transfer's clocks; last_req_clk and last_resp_clk end as the second's.
  // The first request starts at the next clocking event of the master (not in
  // the clock of the call), so that its clock number is counted from the bus.
  task automatic wb_xfer_pair(
      input logic first_write, input logic [11:0] first_addr, input logic [31:0] first_data,
      input logic [3:0] first_sel, input logic second_write, input logic [11:0] second_addr,
      input logic [31:0] second_data, input logic [3:0] second_sel, output logic [31:0] first_rdata,
      output logic first_err, output logic [31:0] second_rdata, output logic second_err,
      output longint unsigned first_req_clk, output longint unsigned first_resp_clk);
    @(cb_m);
    wb_xfer(first_write, first_addr, first_data, first_sel, 1'b1, first_rdata, first_err);
    first_req_clk  = last_req_clk;
    first_resp_clk = last_resp_clk;
    wb_xfer(second_write, second_addr, second_data, second_sel, 1'b0, second_rdata, second_err);
  endtask

  task automatic wb_write(input logic [11:0] addr_byte, input logic [31:0] data,
                          input logic [3:0] byte_sel, output logic resp_err);
    logic [31:0] unused_rdata;
    wb_xfer(1'b1, addr_byte, data, byte_sel, 1'b0, unused_rdata, resp_err);
  endtask

  task automatic wb_read(input logic [11:0] addr_byte, output logic [31:0] data,
                         output logic resp_err);
    wb_xfer(1'b0, addr_byte, '0, 4'hF, 1'b0, data, resp_err);
  endtask

  // Raise STB for one clock and drop it in the clock the response is due, so
  // the slave must abandon the request. With drop_cyc clear only STB falls and
  // CYC stays high until the end. resp_seen reports any ACK or ERR in the
  // request clock or the two clocks after it.
  task automatic wb_abort(input logic write, input logic [11:0] addr_byte, input logic [31:0] data,
                          input logic [3:0] byte_sel, input logic drop_cyc, output logic resp_seen);
    if (clk !== 1'b1) @(cb_m);
    cb_m.cyc <= 1'b1;
    cb_m.stb <= 1'b1;
    cb_m.we <= write;
    cb_m.adr <= addr_byte[11:2];
    cb_m.sel <= byte_sel;
    cb_m.dat_w <= data;
    @(cb_m);
    last_req_clk = cb_m.clk_count;
    cb_m.stb <= 1'b0;
    if (drop_cyc) cb_m.cyc <= 1'b0;
    resp_seen = cb_m.ack || cb_m.err;
    repeat (2) begin
      @(cb_m);
      if (cb_m.ack || cb_m.err) resp_seen = 1'b1;
    end
    cb_m.cyc <= 1'b0;
    cb_m.we  <= 1'b0;
    repeat (idle_clocks) @(cb_m);
  endtask

endinterface
