# rt_wb_slave: exactly one ACK or ERR per request, none outside a bus cycle
# (doc/spec.rst, Wishbone slave). No parameters. Run from build/formal
# (formal/formal.mk).
[tasks]
prove_kind
prove_pdr
cover

[options]
prove_kind: mode prove
prove_kind: depth 4
prove_pdr: mode prove
cover: mode cover
cover: depth 8

[engines]
prove_kind: smtbmc yices
prove_pdr: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top fv_wb_slave rt_wb_slave.sv fv_wb_slave.sv
prep -top fv_wb_slave

[files]
../../rtl/rt_wb_slave.sv
../../formal/fv_wb_slave.sv
