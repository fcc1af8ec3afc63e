# ============================================================================
# test.mk
# Reference model self-test and top-level tests
# ============================================================================

TOP_TB_FILES := dv/top/files.f

TESTS += model
model_TOP := tb_model
model_FILES := dv/model/files.f dv/model/tb_model.sv
model_TIMEOUT := 300

# Functional tests against the model, default build
TOP_TESTS := one_channel all_channels same_channel period_wrap agc_run backpressure reset_mid \
  reprogram reset_all start_arm restarts apb_reads gain_backpressure rec_overflow irq agc_handoff \
  restarts_acq rec_order start_acq_next gen_alias dll_gains full_load gain_rr apb_reset_held

define top_test
TESTS += top_$(1)
top_$(1)_TOP := tb_top
top_$(1)_FILES := $$(TOP_TB_FILES)
top_$(1)_ARGS := +test=$(1)
top_$(1)_TIMEOUT := 900
endef

$(foreach test,$(TOP_TESTS),$(eval $(call top_test,$(test))))

# Acquisition against the model, default build
ACQ_TESTS := acq_one acq_wrap acq_short acq_traffic acq_capture_stop acq_agc_step acq_all acq_retry \
  acq_timeout_short acq_abort_h0 acq_timeout_max acq_timeout_none

$(foreach test,$(ACQ_TESTS),$(eval $(call top_test,$(test))))

# Pull-in limit against the model, default build
PULLIN_TESTS := pullin_limit pullin_limit_zero

$(foreach test,$(PULLIN_TESTS),$(eval $(call top_test,$(test))))

TESTS += top_pullin_limit_open
top_pullin_limit_open_TOP := tb_top
top_pullin_limit_open_FILES := $(TOP_TB_FILES)
top_pullin_limit_open_FLAGS := -GACQ_EN=0 -GFLL_EN=0
top_pullin_limit_open_ARGS := +test=pullin_limit

# Open-loop build without acquisition
TESTS += top_one_channel_open top_all_channels_open top_full_load_open
top_one_channel_open_TOP := tb_top
top_one_channel_open_FILES := $(TOP_TB_FILES)
top_one_channel_open_FLAGS := -GACQ_EN=0 -GFLL_EN=0
top_one_channel_open_ARGS := +test=one_channel
top_all_channels_open_TOP := tb_top
top_all_channels_open_FILES := $(TOP_TB_FILES)
top_all_channels_open_FLAGS := -GACQ_EN=0 -GFLL_EN=0
top_all_channels_open_ARGS := +test=all_channels
top_full_load_open_TOP := tb_top
top_full_load_open_FILES := $(TOP_TB_FILES)
top_full_load_open_FLAGS := -GACQ_EN=0 -GFLL_EN=0
top_full_load_open_ARGS := +test=full_load

# START_ACQ in the build without acquisition
TESTS += top_start_acq_refused
top_start_acq_refused_TOP := tb_top
top_start_acq_refused_FILES := $(TOP_TB_FILES)
top_start_acq_refused_FLAGS := -GACQ_EN=0 -GFLL_EN=0
top_start_acq_refused_ARGS := +test=start_acq_refused

# Command timing, report races and STOP after an acquisition start
CMD_TESTS := cmd_wait_states cmd_report_race stop_after_started

define cmd_test
TESTS += top_$(1)
top_$(1)_TOP := tb_top
top_$(1)_FILES := $$(TOP_TB_FILES)
top_$(1)_ARGS := +test=$(1) +cycles=4000000
top_$(1)_TIMEOUT := 3600
endef

$(foreach test,$(CMD_TESTS),$(eval $(call cmd_test,$(test))))

# The same without acquisition and FLL
CMD_OPEN_TESTS := cmd_wait_states cmd_report_race

define cmd_open_test
TESTS += top_$(1)_open
top_$(1)_open_TOP := tb_top
top_$(1)_open_FILES := $$(TOP_TB_FILES)
top_$(1)_open_FLAGS := -GACQ_EN=0 -GFLL_EN=0
top_$(1)_open_ARGS := +test=$(1) +cycles=4000000
top_$(1)_open_TIMEOUT := 3600
endef

$(foreach test,$(CMD_OPEN_TESTS),$(eval $(call cmd_open_test,$(test))))

# Interval length, finalisation deadline and coherent residual, default build
FREQ_TESTS := interval_n_live interval_n_zero fin_burst rho_precision

define freq_test
$(call top_test,$(1))
top_$(1)_SEED := 1
endef

$(foreach test,$(FREQ_TESTS),$(eval $(call freq_test,$(test))))

# Interval records ahead of a loss after a burst, without acquisition and FLL
TESTS += top_fin_burst_lost_open
top_fin_burst_lost_open_TOP := tb_top
top_fin_burst_lost_open_FILES := $(TOP_TB_FILES)
top_fin_burst_lost_open_FLAGS := -GACQ_EN=0 -GFLL_EN=0
top_fin_burst_lost_open_ARGS := +test=fin_burst_lost
top_fin_burst_lost_open_SEED := 1

# FLL lock flag at small thresholds with the correction at zero, both builds
TESTS += top_freq_lock_exact top_freq_lock_exact_open
top_freq_lock_exact_TOP := tb_top
top_freq_lock_exact_FILES := $(TOP_TB_FILES)
top_freq_lock_exact_ARGS := +test=freq_lock_exact +cycles=6000000
top_freq_lock_exact_SEED := 1
top_freq_lock_exact_TIMEOUT := 1800
top_freq_lock_exact_open_TOP := tb_top
top_freq_lock_exact_open_FILES := $(TOP_TB_FILES)
top_freq_lock_exact_open_FLAGS := -GACQ_EN=0 -GFLL_EN=0
top_freq_lock_exact_open_ARGS := +test=freq_lock_exact +cycles=6000000
top_freq_lock_exact_open_SEED := 1
top_freq_lock_exact_open_TIMEOUT := 1800

# Both with the register file and SRAM models (GLJ_MACROS). Built with
# coverage, glj_top with these models takes the compiler over 20 minutes,
# so they run without it.
TESTS += top_freq_lock_exact_macros top_acq_timeout_max_macros
NO_COVERAGE_TESTS += top_freq_lock_exact_macros top_acq_timeout_max_macros
top_freq_lock_exact_macros_TOP := tb_top
top_freq_lock_exact_macros_FILES := $(TOP_TB_FILES)
top_freq_lock_exact_macros_FLAGS := -DGLJ_MACROS -f rtl/macros/macros.f
top_freq_lock_exact_macros_ARGS := +test=freq_lock_exact +cycles=6000000
top_freq_lock_exact_macros_SEED := 1
top_freq_lock_exact_macros_TIMEOUT := 1800
top_acq_timeout_max_macros_TOP := tb_top
top_acq_timeout_max_macros_FILES := $(TOP_TB_FILES)
top_acq_timeout_max_macros_FLAGS := -DGLJ_MACROS -f rtl/macros/macros.f
top_acq_timeout_max_macros_ARGS := +test=acq_timeout_max

# Saturation flags of records and of the AGC, default build
SAT_TESTS := agc_integrator_sat rho_limit dll_clamp fn_limit

define sat_test
$(call top_test,$(1))
top_$(1)_SEED := 1
top_$(1)_TIMEOUT := 1800
endef

$(foreach test,$(SAT_TESTS),$(eval $(call sat_test,$(test))))

# Run clamp of lock-lost and stopped events, default build
CLAMP_TESTS := loop_clamp_lost loop_clamp_stop loop_clamp_track

$(foreach test,$(CLAMP_TESTS),$(eval $(call sat_test,$(test))))

# The DLL part without acquisition and FLL
TESTS += top_loop_clamp_lost_open
top_loop_clamp_lost_open_TOP := tb_top
top_loop_clamp_lost_open_FILES := $(TOP_TB_FILES)
top_loop_clamp_lost_open_FLAGS := -GACQ_EN=0 -GFLL_EN=0
top_loop_clamp_lost_open_ARGS := +test=loop_clamp_lost
top_loop_clamp_lost_open_SEED := 1
top_loop_clamp_lost_open_TIMEOUT := 1800
