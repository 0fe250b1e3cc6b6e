# as_spi_master: frames in every mode at DIV 0, 1, 7, 255 and random, CS
# setup, hold and quiet at 0 and 255, the receive word and its clock, o_ready,
# resets in a frame, and the specification's MISO delay table, against the SPI
# ADC models and timing monitor of tb/as_top; at CS_N 4 and 1.
AS_SPI_SRCS := tb/as_top/as_top_pkg.sv tb/as_top/as_adc_model.sv tb/as_top/as_spi_mon.sv \
               tb/unit/as_spi_master/tb_as_spi_master.sv
AS_SPI_POST := grep -qE "^TEST PASSED: .* [1-9][0-9]* checks" sim.log

# name, build, parameters, arguments, seed
define as_spi_test
TESTS += $(1)
$(1)_TOP    := tb_as_spi_master
$(1)_SRCS   := $(AS_SPI_SRCS)
$(1)_BUILD  := $(2)
$(1)_PARAMS := $(3)
$(1)_FLIST  := rtl/as_adc_seq.f
$(1)_ARGS   := $(4) +verilator+error+limit+20
$(1)_SEED   := $(5)
$(1)_POST   := $(AS_SPI_POST)
endef

$(eval $(call as_spi_test,as_spi_master_directed,as_spi_c4,-GCS_N=4,+test=directed,1))
$(eval $(call as_spi_test,as_spi_master_random,as_spi_c4,-GCS_N=4,+test=random +rounds=80,2))
$(eval $(call as_spi_test,as_spi_master_random_c1,as_spi_c1,-GCS_N=1,+test=random +rounds=60,3))
