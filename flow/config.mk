# OpenROAD flow settings on sky130hd (make pnr): PNR_BLOCK ribbon_trace (the
# default), hb_bridge, pw_pwm, ot_trip, ud_port or as_adc_seq.
RT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

PNR_BLOCK ?= ribbon_trace
export DESIGN_NAME     = $(PNR_BLOCK)
export DESIGN_NICKNAME = $(PNR_BLOCK)
export PLATFORM        = sky130hd

export VERILOG_FILES = $(addprefix $(RT_ROOT)/,$(shell cat $(RT_ROOT)/rtl/$(PNR_BLOCK).f))
export SDC_FILE      = $(RT_ROOT)/flow/constraint.sdc

# Parameter set: PNR_SET=default or max (the widest set of the lint and elab
# targets). Each set is its own flow variant, so both layouts can coexist.
PNR_SET ?= default
export FLOW_VARIANT = $(PNR_SET)
ifeq ($(PNR_SET)_$(PNR_BLOCK),max_ribbon_trace)
export VERILOG_TOP_PARAMS = DATA_W 32 ADDR_W 16 DEPTH 128 TS_W 24 TCNT_W 12
endif
ifeq ($(PNR_SET)_$(PNR_BLOCK),max_hb_bridge)
export VERILOG_TOP_PARAMS = DATA_W 32 ADDR_W 16 WBUF_DEPTH 8
endif
ifeq ($(PNR_SET)_$(PNR_BLOCK),max_ud_port)
export VERILOG_TOP_PARAMS = CLK_DIV 65535 WR_WORDS 32 RX_DEPTH 256 TX_DEPTH 64 WB_TIMEOUT 65535 GAP_BITS 65535
endif
ifeq ($(PNR_SET)_$(PNR_BLOCK),max_ot_trip)
export VERILOG_TOP_PARAMS = N_CH 8 BLANK_N 8
endif
ifeq ($(PNR_SET)_$(PNR_BLOCK),max_pw_pwm)
export VERILOG_TOP_PARAMS = CNT_W 16 DT_W 16
endif
ifeq ($(PNR_SET)_$(PNR_BLOCK),max_as_adc_seq)
export VERILOG_TOP_PARAMS = SEQ_N 16 CS_N 4
endif

export SYNTH_HDL_FRONTEND = slang
# Without -noabc the adders map to slow ripple chains on sky130hd.
export SYNTH_ARGS = -noabc
# The capture buffer is flops by requirement; DEPTH 128 x 89 bits is the widest.
export SYNTH_MEMORY_MAX_BITS = 12288

# Sign-off corners: slow (ss, 100 C, 1.60 V) and fast (ff, -40 C, 1.95 V).
export CORNERS        = slow fast
export SLOW_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ff_n40C_1v95.lib

# The widest set's buffer read multiplexer (128 x 89 bits) congests metal 2
# at 35 %: its first detailed route left about 20,000 shorts after the first
# iteration, so that set gets more room.
ifeq ($(PNR_SET)_$(PNR_BLOCK),max_ribbon_trace)
export CORE_UTILIZATION  = 25
else
export CORE_UTILIZATION  = 35
endif
# At the default set the die's last VSS strap (metal 4, with its via pads on
# metal 3) falls on the core's right edge, 0.3 um from the metal-3 pins there:
# the router left 15 spacing violations it could not clear. A wider margin
# between core and die gives the pins room.
ifeq ($(PNR_SET)_$(PNR_BLOCK),default_ribbon_trace)
export CORE_MARGIN       = 4
endif
export PLACE_DENSITY     = 0.60
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 0.15
