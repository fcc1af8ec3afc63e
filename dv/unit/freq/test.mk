# ============================================================================
# test.mk
# glj_freq unit tests
# ============================================================================

FREQ_FILES := dv/unit/freq/files.f

TESTS += freq_cordic

freq_cordic_TOP := tb_cordic
freq_cordic_FILES := $(FREQ_FILES) dv/unit/freq/tb_cordic.sv
freq_cordic_SEED := 51

# ============================================================================
# Segment path and interval finalisation
# ============================================================================

TESTS += freq_exact freq_noise freq_short freq_stale freq_reset freq_wrap freq_fll_off freq_limits
TESTS += freq_macros

freq_exact_TOP := tb_freq
freq_exact_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq.sv
freq_exact_SEED := 52

freq_noise_TOP := tb_freq
freq_noise_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq.sv
freq_noise_SEED := 53

freq_short_TOP := tb_freq
freq_short_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq.sv
freq_short_FLAGS := -GNUM_CHANNELS=4
freq_short_SEED := 54

freq_stale_TOP := tb_freq
freq_stale_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq.sv
freq_stale_SEED := 55

freq_reset_TOP := tb_freq
freq_reset_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq.sv
freq_reset_FLAGS := -GNUM_CHANNELS=8
freq_reset_SEED := 57

freq_wrap_TOP := tb_freq
freq_wrap_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq.sv
freq_wrap_FLAGS := -GNUM_CHANNELS=2
freq_wrap_SEED := 58

freq_fll_off_TOP := tb_freq
freq_fll_off_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq.sv
freq_fll_off_FLAGS := -GFLL_EN=0
freq_fll_off_SEED := 56

# Interval limits of F_N and of the residual quotient in the saturation bit
freq_limits_TOP := tb_freq
freq_limits_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq.sv
freq_limits_FLAGS := -GNUM_CHANNELS=8
freq_limits_SEED := 65

# Every table, the segment FIFO and the snapshot queue on the register file
# models
freq_macros_TOP := tb_freq
freq_macros_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq.sv
freq_macros_FLAGS := -DGLJ_MACROS -f rtl/macros/macros.f
freq_macros_ARGS := +scenario=freq_stale
freq_macros_SEED := 59

# ============================================================================
# Channel tables
# ============================================================================

TESTS += freq_seg_state freq_seg_state_macros

freq_seg_state_TOP := tb_freq_seg_state
freq_seg_state_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq_seg_state.sv
freq_seg_state_SEED := 60

freq_seg_state_macros_TOP := tb_freq_seg_state
freq_seg_state_macros_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq_seg_state.sv
freq_seg_state_macros_FLAGS := -GNUM_CHANNELS=32 -DGLJ_MACROS -f rtl/macros/macros.f
freq_seg_state_macros_SEED := 61

TESTS += freq_fll

freq_fll_TOP := tb_fll
freq_fll_FILES := $(FREQ_FILES) dv/unit/freq/tb_fll.sv
freq_fll_SEED := 62

# Finaliser lock flags 0 to 3 clocks after a segment's row read
TESTS += freq_lock freq_lock_macros

freq_lock_TOP := tb_freq_lock
freq_lock_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq_lock.sv
freq_lock_SEED := 63

freq_lock_macros_TOP := tb_freq_lock
freq_lock_macros_FILES := $(FREQ_FILES) dv/unit/freq/tb_freq_lock.sv
freq_lock_macros_FLAGS := -GNUM_CHANNELS=32 -DGLJ_MACROS -f rtl/macros/macros.f
freq_lock_macros_SEED := 64

# Finaliser FLL error and lock flag at the rounding edges of F_N
TESTS += freq_finalise freq_finalise_fll_off

freq_finalise_TOP := tb_finalise
freq_finalise_FILES := $(FREQ_FILES) dv/unit/freq/tb_finalise.sv
freq_finalise_SEED := 66

freq_finalise_fll_off_TOP := tb_finalise
freq_finalise_fll_off_FILES := $(FREQ_FILES) dv/unit/freq/tb_finalise.sv
freq_finalise_fll_off_FLAGS := -GNUM_CHANNELS=8 -GFLL_EN=0
freq_finalise_fll_off_SEED := 67
