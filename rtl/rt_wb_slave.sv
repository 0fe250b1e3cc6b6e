// Wishbone B4 classic slave protocol: one registered ACK or ERR per request,
// in the clock after it is seen, gated by CYC and STB; no pipelining, no bursts.
module rt_wb_slave (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_wb_cyc,
    input  logic        i_wb_stb,
    input  logic        i_wb_we,
    input  logic [11:2] i_wb_adr,
    input  logic [ 3:0] i_wb_sel,
    input  logic [31:0] i_wb_dat,
    output logic [31:0] o_wb_dat,
    output logic        o_wb_ack,
    output logic        o_wb_err,
    output logic        o_req_valid,
    output logic        o_req_we,
    output logic [11:2] o_req_adr,
    input  logic        i_req_err,
    input  logic [31:0] i_req_rdata,
    output logic        o_wr_valid,
    output logic [11:2] o_wr_adr,
    output logic [ 3:0] o_wr_sel,
    output logic [31:0] o_wr_dat
);
  // BODY
endmodule
