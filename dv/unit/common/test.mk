# ============================================================================
# test.mk
# Unit tests of the common cells
# ============================================================================

COMMON_DIR := dv/unit/common
COMMON_FILES := $(COMMON_DIR)/files.f
COMMON_MACRO_FLAGS := -DGLJ_MACROS -f rtl/macros/macros.f

# ============================================================================
# One-read one-write RAM
# ============================================================================

TESTS += common_ram_1r1w common_ram_1r1w_wide common_ram_1r1w_rf32 common_ram_1r1w_rf128

common_ram_1r1w_TOP := tb_ram_1r1w
common_ram_1r1w_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_ram_1r1w.sv
common_ram_1r1w_SEED := 11

common_ram_1r1w_wide_TOP := tb_ram_1r1w
common_ram_1r1w_wide_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_ram_1r1w.sv
common_ram_1r1w_wide_FLAGS := -GDEPTH=32 -GWIDTH=200
common_ram_1r1w_wide_SEED := 12

# Macro tiling against the same model: three padded 46-bit columns, and a
# partly used 128-entry tile pair
common_ram_1r1w_rf32_TOP := tb_ram_1r1w
common_ram_1r1w_rf32_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_ram_1r1w.sv
common_ram_1r1w_rf32_FLAGS := $(COMMON_MACRO_FLAGS) -GDEPTH=32 -GWIDTH=130
common_ram_1r1w_rf32_SEED := 13

common_ram_1r1w_rf128_TOP := tb_ram_1r1w
common_ram_1r1w_rf128_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_ram_1r1w.sv
common_ram_1r1w_rf128_FLAGS := $(COMMON_MACRO_FLAGS) -GDEPTH=96 -GWIDTH=70
common_ram_1r1w_rf128_SEED := 14

# ============================================================================
# Single-port RAM
# ============================================================================

TESTS += common_ram_1p common_ram_1p_2k

common_ram_1p_TOP := tb_ram_1p
common_ram_1p_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_ram_1p.sv
common_ram_1p_SEED := 21

common_ram_1p_2k_TOP := tb_ram_1p
common_ram_1p_2k_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_ram_1p.sv
common_ram_1p_2k_FLAGS := $(COMMON_MACRO_FLAGS) -GDEPTH=2048 -GWIDTH=32
common_ram_1p_2k_SEED := 22

# ============================================================================
# FIFO
# ============================================================================

TESTS += common_fifo common_fifo_odd common_fifo_ram common_fifo_ram_macros

common_fifo_TOP := tb_fifo
common_fifo_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_fifo.sv
common_fifo_SEED := 31

common_fifo_odd_TOP := tb_fifo
common_fifo_odd_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_fifo.sv
common_fifo_odd_FLAGS := -GWIDTH=9 -GDEPTH=5
common_fifo_odd_SEED := 32

common_fifo_ram_TOP := tb_fifo
common_fifo_ram_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_fifo.sv
common_fifo_ram_FLAGS := -GWIDTH=200 -GDEPTH=32
common_fifo_ram_SEED := 33

common_fifo_ram_macros_TOP := tb_fifo
common_fifo_ram_macros_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_fifo.sv
common_fifo_ram_macros_FLAGS := $(COMMON_MACRO_FLAGS) -GWIDTH=100 -GDEPTH=48
common_fifo_ram_macros_SEED := 34

# ============================================================================
# Multiplier
# ============================================================================

TESTS += common_mult common_mult_unsigned common_mult_wide

common_mult_TOP := tb_mult
common_mult_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_mult.sv
common_mult_SEED := 41

common_mult_unsigned_TOP := tb_mult
common_mult_unsigned_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_mult.sv
common_mult_unsigned_FLAGS := -GA_W=18 -GB_W=12 -GSIGNED=0
common_mult_unsigned_SEED := 42

common_mult_wide_TOP := tb_mult
common_mult_wide_FILES := $(COMMON_FILES) $(COMMON_DIR)/tb_mult.sv
common_mult_wide_FLAGS := -GA_W=32 -GB_W=32 -GSIGNED=1
common_mult_wide_SEED := 43
