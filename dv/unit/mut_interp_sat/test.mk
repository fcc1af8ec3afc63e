# ============================================================================
# test.mk
# glj_interp clamp and saturation flag
# ============================================================================

MUT_INTERP_SAT_DIR := dv/unit/mut_interp_sat

TESTS += mut_interp_sat

mut_interp_sat_TOP := tb_mut_interp_sat
mut_interp_sat_FILES := rtl/pkg/glj_pkg.sv rtl/common.f rtl/interp.f dv/unit/common/glj_tb_pkg.sv \
  $(MUT_INTERP_SAT_DIR)/tb_mut_interp_sat.sv
mut_interp_sat_SEED := 63
