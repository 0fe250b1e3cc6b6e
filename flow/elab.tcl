# Elaboration checks on the design read by read_slang: no latch, no
# combinational loop, no undriven or multiply driven net.
yosys hierarchy -check -top $::env(ELAB_TOP)
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*}
yosys check -assert -noinit
yosys stat
