// Bus pins for the sigrok second opinion: the lane-0 write strobe and one
// 1-bit port per data bit (sigrok's VCD input takes single-bit channels);
// the bench ties the bits above DATA_W low. Only this module is traced.
module rt_pin_probe (
    input logic sg_wr0_n,
    input logic sg_d0,
    input logic sg_d1,
    input logic sg_d2,
    input logic sg_d3,
    input logic sg_d4,
    input logic sg_d5,
    input logic sg_d6,
    input logic sg_d7,
    input logic sg_d8,
    input logic sg_d9,
    input logic sg_d10,
    input logic sg_d11,
    input logic sg_d12,
    input logic sg_d13,
    input logic sg_d14,
    input logic sg_d15,
    input logic sg_d16,
    input logic sg_d17,
    input logic sg_d18,
    input logic sg_d19,
    input logic sg_d20,
    input logic sg_d21,
    input logic sg_d22,
    input logic sg_d23,
    input logic sg_d24,
    input logic sg_d25,
    input logic sg_d26,
    input logic sg_d27,
    input logic sg_d28,
    input logic sg_d29,
    input logic sg_d30,
    input logic sg_d31
);
endmodule
