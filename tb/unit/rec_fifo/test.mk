# rt_rec_fifo unit tests: random bursts up to the depth, and the worst-case
# legal load of the record sources with the level bound of 3.
TESTS += rec_fifo_burst rec_fifo_legal

rec_fifo_burst_TOP   := tb_rec_fifo
rec_fifo_burst_SRCS  := tb/unit/rec_fifo/tb_rec_fifo.sv
rec_fifo_burst_BUILD := rec_fifo
rec_fifo_burst_ARGS  := +mode=burst +verilator+error+limit+50
rec_fifo_burst_SEED  := 21
rec_fifo_burst_POST  := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

rec_fifo_legal_TOP   := tb_rec_fifo
rec_fifo_legal_SRCS  := tb/unit/rec_fifo/tb_rec_fifo.sv
rec_fifo_legal_BUILD := rec_fifo
rec_fifo_legal_ARGS  := +mode=legal +verilator+error+limit+50
rec_fifo_legal_SEED  := 22
rec_fifo_legal_POST  := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log
