# ============================================================================
# test.mk
# glj_acq unit tests
# ============================================================================

# Each test runs several searches from one build. acq_search covers windows,
# the period wrap, P = 127 and W = 1, acq_codes random and 2^25 - 1 codes,
# acq_control timeouts, STOP and the gain flag, acq_budget the full window
# through the macro models, and acq_timeout_range timeouts of 0, 0xFFFE and
# 0xFFFF against quiet gaps of up to 131,073 clocks.
ACQ_FILES := dv/unit/acq/files.f dv/unit/acq/tb_acq.sv

ACQ_TESTS := acq_search acq_codes acq_control acq_budget acq_timeout_range

TESTS += $(ACQ_TESTS)

$(foreach test,$(ACQ_TESTS),$(eval $(test)_TOP := tb_acq))
$(foreach test,$(ACQ_TESTS),$(eval $(test)_FILES := $(ACQ_FILES)))

acq_search_SEED := 61
acq_codes_SEED := 62
acq_control_SEED := 63
acq_budget_SEED := 64
acq_timeout_range_SEED := 65
acq_budget_FLAGS := -DGLJ_MACROS -f rtl/macros/macros.f
