# Drive-loop test: pw_pwm and ot_trip wired as the drive wires them (o_edge to
# i_blank, o_sync_zero to i_cycle, o_trip to i_kill): the kill latency from
# the comparator pin at F = 0, 1, 2 and 255, pulses inside the turn-on
# windows, the cycle-by-cycle and latched recoveries.
TESTS += drive_loop
drive_loop_TOP   := tb_drive_loop
drive_loop_SRCS  := tb/common/rt_wb_if.sv tb/common/rt_wb_checker.sv tb/ot_top/ot_cmp_if.sv \
                    tb/drive_loop/tb_drive_loop.sv
drive_loop_BUILD := drive_loop
drive_loop_FLIST := rtl/ot_trip.f rtl/pw_pwm.f
drive_loop_ARGS  := +verilator+error+limit+20
drive_loop_SEED  := 1
drive_loop_POST  := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log
