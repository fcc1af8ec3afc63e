# ============================================================================
# test.mk
# Unit tests of glj_interp and glj_dll
# ============================================================================

INTERP_DIR := dv/unit/interp
INTERP_FILES := $(INTERP_DIR)/files.f $(INTERP_DIR)/tb_interp.sv

TESTS += interp_random interp_runs interp_tables interp_track interp_interval_n interp_bias
TESTS += interp_bias_narrow
TESTS += interp_nofll interp_macros interp_small interp_dll interp_dll_macros
TESTS += interp_loop_sat

# ============================================================================
# Default build
# ============================================================================

interp_random_TOP := tb_interp
interp_random_FILES := $(INTERP_FILES)
interp_random_SEED := 101
interp_random_ARGS := +scenario=random

interp_runs_TOP := tb_interp
interp_runs_FILES := $(INTERP_FILES)
interp_runs_SEED := 102
interp_runs_ARGS := +scenario=runs

interp_tables_TOP := tb_interp
interp_tables_FILES := $(INTERP_FILES)
interp_tables_SEED := 103
interp_tables_ARGS := +scenario=tables

interp_track_TOP := tb_interp
interp_track_FILES := $(INTERP_FILES)
interp_track_SEED := 104
interp_track_ARGS := +scenario=track

# INTERVAL_N rewritten under running channels, each run with its own value
interp_interval_n_TOP := tb_interp
interp_interval_n_FILES := $(INTERP_FILES)
interp_interval_n_SEED := 112
interp_interval_n_ARGS := +scenario=interval_n

# Loop clamp marks from the FLL entries and from the DLL driven into its clamp
interp_loop_sat_TOP := tb_interp
interp_loop_sat_FILES := $(INTERP_FILES)
interp_loop_sat_SEED := 113
interp_loop_sat_ARGS := +scenario=loop_sat

# ============================================================================
# Early-late bias on a noise-free pilot
# ============================================================================

interp_bias_TOP := tb_interp
interp_bias_FILES := $(INTERP_FILES)
interp_bias_SEED := 105
interp_bias_ARGS := +scenario=bias

interp_bias_narrow_TOP := tb_interp
interp_bias_narrow_FILES := $(INTERP_FILES)
interp_bias_narrow_SEED := 106
interp_bias_narrow_ARGS := +scenario=bias_narrow

# ============================================================================
# Other builds
# ============================================================================

interp_nofll_TOP := tb_interp
interp_nofll_FILES := $(INTERP_FILES)
interp_nofll_FLAGS := -GFLL_EN=0
interp_nofll_SEED := 107
interp_nofll_ARGS := +scenario=random

interp_macros_TOP := tb_interp
interp_macros_FILES := $(INTERP_FILES) rtl/macros/macros.f
interp_macros_FLAGS := -DGLJ_MACROS
interp_macros_SEED := 108
interp_macros_ARGS := +scenario=runs

interp_small_TOP := tb_interp
interp_small_FILES := $(INTERP_FILES)
interp_small_FLAGS := -GNUM_CHANNELS=3
interp_small_SEED := 109
interp_small_ARGS := +scenario=track

# ============================================================================
# DLL integrator table
# ============================================================================

interp_dll_TOP := tb_dll
interp_dll_FILES := $(INTERP_DIR)/files.f $(INTERP_DIR)/tb_dll.sv
interp_dll_SEED := 110

interp_dll_macros_TOP := tb_dll
interp_dll_macros_FILES := $(INTERP_DIR)/files.f $(INTERP_DIR)/tb_dll.sv rtl/macros/macros.f
interp_dll_macros_FLAGS := -DGLJ_MACROS
interp_dll_macros_SEED := 111
