# ============================================================================
# test.mk
# Unit tests of glj_ctrl
# ============================================================================

CTRL_DIR := dv/unit/ctrl

TESTS += ctrl ctrl_32 ctrl_acq0

ctrl_TOP := tb_ctrl
ctrl_FILES := $(CTRL_DIR)/files.f $(CTRL_DIR)/tb_ctrl.sv
ctrl_SEED := 51

# Full channel count, so the bank decode has no unmapped channels
ctrl_32_TOP := tb_ctrl
ctrl_32_FILES := $(CTRL_DIR)/files.f $(CTRL_DIR)/tb_ctrl.sv
ctrl_32_FLAGS := -GNUM_CHANNELS=32 -GRANDOM_RUNS=12
ctrl_32_SEED := 52

# Build without acquisition, START_ACQ refused
ctrl_acq0_TOP := tb_ctrl
ctrl_acq0_FILES := $(CTRL_DIR)/files.f $(CTRL_DIR)/tb_ctrl.sv
ctrl_acq0_FLAGS := -GACQ_EN=0 -GRANDOM_RUNS=4
ctrl_acq0_SEED := 53

# Record path alone, per-channel order across the source queues
TESTS += ctrl_rec
ctrl_rec_TOP := tb_ctrl_rec
ctrl_rec_FILES := $(CTRL_DIR)/files.f $(CTRL_DIR)/tb_ctrl_rec.sv
ctrl_rec_SEED := 54
