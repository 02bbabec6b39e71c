INTERLEAVE_JOBS := tx_rows rx_fc rx_rows dec_addr

# Every task of every job runs. A failed or undecided task fails its job, and
# the jobs run side by side when make has the slots.
.PHONY: formal-interleave
formal-interleave: $(addprefix formal-interleave-,$(INTERLEAVE_JOBS))

define INTERLEAVE_JOB
.PHONY: formal-interleave-$(1)
formal-interleave-$(1): formal-files-interleave
	@mkdir -p build/formal
	@( cd formal/interleave && TMPDIR=/tmp sby -f -j 4 --prefix $(CURDIR)/build/formal/$(1) $(1).sby ) \
	  > build/formal/$(1).log 2>&1; status=$$$$?; \
	  grep -E 'DONE \(' build/formal/$(1).log || { echo "$(1): no result"; status=1; }; exit $$$$status
endef

$(foreach job,$(INTERLEAVE_JOBS),$(eval $(call INTERLEAVE_JOB,$(job))))

# The same checkers in the simulator, with their properties as concurrent assertions
INTERLEAVE_F := rtl/common/common.f

# name, unit, .f file, rate, parity rows
define INTERLEAVE_ROWS_TEST
UNIT_TESTS += $(1)
$(1)_TOP   := nks_$(2)_rows_check
$(1)_F     := $(INTERLEAVE_F) $(3)
$(1)_CPP   := formal/interleave/$(2)_rows_tb.cpp
$(1)_FLAGS := formal/interleave/nks_$(2)_rows_check.sv -GRATE=$(4)
$(1)_RUNS  := "+seed=1 +parity_rows=$(5)" "+seed=2 +parity_rows=$(5) +valid_percent=100 +ready_percent=100"
endef

$(eval $(call INTERLEAVE_ROWS_TEST,interleave_tx_rows_1_2,tx,rtl/tx_bits/tx_bits.f,0,272))
$(eval $(call INTERLEAVE_ROWS_TEST,interleave_tx_rows_16_21,tx,rtl/tx_bits/tx_bits.f,1,85))
$(eval $(call INTERLEAVE_ROWS_TEST,interleave_tx_rows_8_9,tx,rtl/tx_bits/tx_bits.f,2,34))
$(eval $(call INTERLEAVE_ROWS_TEST,interleave_rx_rows_1_2,rx,rtl/demapper/demapper.f,0,272))
$(eval $(call INTERLEAVE_ROWS_TEST,interleave_rx_rows_16_21,rx,rtl/demapper/demapper.f,1,85))
$(eval $(call INTERLEAVE_ROWS_TEST,interleave_rx_rows_8_9,rx,rtl/demapper/demapper.f,2,34))

UNIT_TESTS += interleave_rx_fc
interleave_rx_fc_TOP   := nks_rx_fc_check
interleave_rx_fc_F     := $(INTERLEAVE_F) rtl/demapper/demapper.f
interleave_rx_fc_CPP   := formal/interleave/rx_fc_tb.cpp
interleave_rx_fc_FLAGS := formal/interleave/nks_rx_fc_check.sv
interleave_rx_fc_RUNS  := "+seed=1" "+seed=2 +ready_percent=100"

# name, size, symbols
define INTERLEAVE_DEC_TEST
UNIT_TESTS += $(1)
$(1)_TOP   := nks_dec_addr_check
$(1)_F     := $(INTERLEAVE_F) rtl/turbo_dec/turbo_dec.f
$(1)_CPP   := formal/interleave/dec_addr_tb.cpp
$(1)_FLAGS := formal/interleave/nks_dec_addr_props.sv formal/interleave/nks_dec_addr_check.sv -GSIZE=$(2)
$(1)_RUNS  := "+seed=1 +symbols=$(3)" "+seed=2 +symbols=$(3)"
endef

$(eval $(call INTERLEAVE_DEC_TEST,interleave_dec_fc,0,64))
$(eval $(call INTERLEAVE_DEC_TEST,interleave_dec_136,1,544))
$(eval $(call INTERLEAVE_DEC_TEST,interleave_dec_520,2,2080))

# The decoder's unit test with the same checks bound onto its read rotation
UNIT_TESTS += interleave_dec_bind
interleave_dec_bind_TOP   := nks_turbo_dec_tb_top
interleave_dec_bind_F     := $(INTERLEAVE_F) rtl/turbo_dec/turbo_dec.f dv/unit/turbo_dec/tb.f
interleave_dec_bind_CPP   := dv/unit/turbo_dec/turbo_dec_tb.cpp
interleave_dec_bind_MODEL := yes
interleave_dec_bind_FLAGS := formal/interleave/nks_dec_addr_props.sv formal/interleave/nks_dec_addr_bind.sv
interleave_dec_bind_RUNS  := "+mode=random +seed=1 +blocks=24" "+mode=noiseless +seed=1"
