# ============================================================================
# test.mk
# Software register header against package and interface
# ============================================================================

# Sources under comparison, overridable to try the test on edited copies
REGS_PACKAGE ?= rtl/pkg/glj_reg_pkg.sv
REGS_HEADER ?= sw/glj_regs.h
REGS_DOC ?= doc/interface.rst

REGS_DIR := dv/unit/regs
REGS_GEN_DIR = $(TEST_ROOT)/regs/gen
REGS_CFLAGS := -std=c99 -Wall -Wextra -Werror -pedantic -Wconversion -Wsign-conversion \
  -Wshadow -Wstrict-prototypes -Wmissing-prototypes

TESTS += regs

regs_TOP := tb_regs
regs_FILES := $(REGS_PACKAGE) $(REGS_DIR)/files.f $(REGS_DIR)/tb_regs.sv
regs_FLAGS = +incdir+$(REGS_GEN_DIR) $(abspath $(REGS_GEN_DIR)/glj_regs_dpi.o)

# ============================================================================
# Generated lists and the DPI-C object
# ============================================================================

# Lists and object are rebuilt before every run. No step may stop make, so
# a generator or compile failure is written into the lists or into a stub
# object, and the test reports it as FAIL.
.PHONY: regs-generate
regs-generate:
	@mkdir -p $(REGS_GEN_DIR)
	@rm -f $(REGS_GEN_DIR)/glj_regs_*
	@python3 scripts/regs_list.py --package $(REGS_PACKAGE) --header $(REGS_HEADER) \
	  --doc $(REGS_DOC) --out-dir $(REGS_GEN_DIR) > $(REGS_GEN_DIR)/regs_list.log 2>&1 \
	  || echo 'generation_error("scripts/regs_list.py failed, see regs_list.log");' \
	  >> $(REGS_GEN_DIR)/glj_regs_list.svh
	@gcc $(REGS_CFLAGS) -I $(dir $(REGS_HEADER)) -I $(REGS_GEN_DIR) -c $(REGS_DIR)/glj_regs_dpi.c \
	  -o $(REGS_GEN_DIR)/glj_regs_dpi.o > $(REGS_GEN_DIR)/gcc.log 2>&1 \
	  || gcc $(REGS_CFLAGS) -DGLJ_REGS_STUB -c $(REGS_DIR)/glj_regs_dpi.c \
	  -o $(REGS_GEN_DIR)/glj_regs_dpi.o >> $(REGS_GEN_DIR)/gcc.log 2>&1 || true

# Prerequisite only, the recipes stay those of the Makefile's test rules
test-regs test-result-regs: regs-generate
