# ============================================================================
# test.mk
# glj_ctrl_acq in a build with fewer channels
# ============================================================================

MUT_CTRL_ACQ_DIR := dv/unit/mut_ctrl_acq

TESTS += mut_ctrl_acq_range

mut_ctrl_acq_range_TOP := tb_mut_ctrl_acq
mut_ctrl_acq_range_FILES := rtl/pkg/glj_pkg.sv rtl/pkg/glj_reg_pkg.sv rtl/common.f \
  rtl/ctrl/glj_ctrl_pkg.sv rtl/ctrl/glj_ctrl_acq.sv dv/unit/common/glj_tb_pkg.sv \
  $(MUT_CTRL_ACQ_DIR)/tb_mut_ctrl_acq.sv
mut_ctrl_acq_range_FLAGS := -GNUM_CHANNELS=8
mut_ctrl_acq_range_SEED := 62
