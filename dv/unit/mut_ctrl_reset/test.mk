# ============================================================================
# test.mk
# glj_ctrl idle outputs around reset
# ============================================================================

MUT_CTRL_RESET_DIR := dv/unit/mut_ctrl_reset

TESTS += mut_ctrl_reset

mut_ctrl_reset_TOP := tb_mut_ctrl_reset
mut_ctrl_reset_FILES := rtl/pkg/glj_pkg.sv rtl/pkg/glj_reg_pkg.sv rtl/common.f \
  rtl/ctrl/glj_ctrl_pkg.sv rtl/ctrl/glj_ctrl_load.sv rtl/ctrl/glj_ctrl_regs.sv \
  rtl/ctrl/glj_ctrl_rec.sv rtl/ctrl/glj_ctrl_acq.sv rtl/ctrl/glj_ctrl.sv \
  dv/unit/common/glj_tb_pkg.sv $(MUT_CTRL_RESET_DIR)/tb_mut_ctrl_reset.sv
mut_ctrl_reset_SEED := 61
