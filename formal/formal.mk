# ============================================================================
# formal.mk
# Formal proofs, their simulation runs and the X-start run
# ============================================================================

FORMAL_MAKEFILE := $(lastword $(MAKEFILE_LIST))
FORMAL_TOP_MAKEFILE := $(firstword $(MAKEFILE_LIST))
FORMAL_REPO := $(abspath $(dir $(FORMAL_MAKEFILE))..)
FORMAL_BUILD := $(FORMAL_REPO)/build/formal
FORMAL_RESULTS := $(FORMAL_BUILD)/results
FORMAL_JOBS ?= 4
FORMAL_SEED ?= 1
FORMAL_TIMEOUT ?= 600

FORMAL_PROOFS := fifo head jump_arb ctrl_rec

FORMAL_TASKS_ctrl_rec := prove_framing prove_order prove_entry prove_grant prove_hold \
  prove_channel_order cover_live cover_channel

.PHONY: formal xstart

# ============================================================================
# Simulation runs of the proof wrappers
# ============================================================================

FORMAL_VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique \
  --x-initial unique --timescale 1ns/1ps -j 0 rtl/lint_waivers.vlt
FORMAL_TB_PKG := dv/unit/common/glj_tb_pkg.sv
FORMAL_FIFO_FILES := rtl/common/glj_ram_1r1w.sv rtl/common/glj_fifo.sv $(FORMAL_TB_PKG) \
  formal/fifo/glj_fifo_formal.sv formal/fifo/tb_fifo_formal.sv
FORMAL_HEAD_FILES := rtl/pkg/glj_pkg.sv rtl/common/glj_ram_1r1w.sv rtl/head/glj_head.sv \
  $(FORMAL_TB_PKG) \
  formal/head/glj_head_formal.sv formal/head/tb_head_formal.sv
FORMAL_ARB_FILES := rtl/pkg/glj_pkg.sv rtl/top/glj_jump_arb.sv $(FORMAL_TB_PKG) \
  formal/jump_arb/glj_jump_arb_formal.sv formal/jump_arb/tb_jump_arb_formal.sv
FORMAL_REC_FILES := rtl/pkg/glj_pkg.sv rtl/pkg/glj_reg_pkg.sv rtl/ctrl/glj_ctrl_pkg.sv \
  rtl/common/glj_ram_1r1w.sv rtl/common/glj_fifo.sv rtl/ctrl/glj_ctrl_rec.sv $(FORMAL_TB_PKG) \
  formal/ctrl_rec/glj_ctrl_rec_formal.sv formal/ctrl_rec/tb_ctrl_rec_formal.sv

# Name, top module, files and Verilator options of each run
FORMAL_SIMS := formal_fifo formal_fifo_depth5 formal_fifo_ram formal_head formal_jump_arb \
  formal_ctrl_rec formal_ctrl_rec_any

formal_fifo_TOP := tb_fifo_formal
formal_fifo_FILES := $(FORMAL_FIFO_FILES)
formal_fifo_FLAGS := -GDEPTH=4

formal_fifo_depth5_TOP := tb_fifo_formal
formal_fifo_depth5_FILES := $(FORMAL_FIFO_FILES)
formal_fifo_depth5_FLAGS := -GDEPTH=5

formal_fifo_ram_TOP := tb_fifo_formal
formal_fifo_ram_FILES := $(FORMAL_FIFO_FILES)
formal_fifo_ram_FLAGS := -GDEPTH=5 -GWIDTH=820

formal_head_TOP := tb_head_formal
formal_head_FILES := $(FORMAL_HEAD_FILES)
formal_head_FLAGS := -GNUM_CHANNELS=4

formal_jump_arb_TOP := tb_jump_arb_formal
formal_jump_arb_FILES := $(FORMAL_ARB_FILES)
formal_jump_arb_FLAGS :=

formal_ctrl_rec_TOP := tb_ctrl_rec_formal
formal_ctrl_rec_FILES := $(FORMAL_REC_FILES)
formal_ctrl_rec_FLAGS := -GLIVE_ONLY=1

formal_ctrl_rec_any_TOP := tb_ctrl_rec_formal
formal_ctrl_rec_any_FILES := $(FORMAL_REC_FILES)
formal_ctrl_rec_any_FLAGS := -GLIVE_ONLY=0

.PHONY: $(addprefix formal-sim-,$(FORMAL_SIMS))
$(addprefix formal-sim-,$(FORMAL_SIMS)): formal-sim-%:
	@mkdir -p $(FORMAL_RESULTS)
	@cd $(FORMAL_REPO) && scripts/run_test.sh $* $($*_TOP) $(FORMAL_SEED) $(FORMAL_TIMEOUT) \
	  build/formal/sim/$* -- $(FORMAL_VERILATOR_FLAGS) $($*_FILES) $($*_FLAGS) -- \
	  > $(FORMAL_RESULTS)/sim_$*.txt

# ============================================================================
# Proofs
# ============================================================================

.PHONY: $(addprefix formal-proof-,$(FORMAL_PROOFS))
$(addprefix formal-proof-,$(FORMAL_PROOFS)): formal-proof-%:
	@mkdir -p $(FORMAL_RESULTS)
	@$(FORMAL_REPO)/formal/run_proof.sh $* $(FORMAL_BUILD) $(FORMAL_RESULTS)/proof_$*.txt \
	  $(FORMAL_TASKS_$*) > /dev/null

.PHONY: formal-channel-order
formal-channel-order:
	@mkdir -p $(FORMAL_RESULTS)
	@$(FORMAL_REPO)/formal/run_proof.sh ctrl_rec $(FORMAL_BUILD)/channel_order \
	  $(FORMAL_BUILD)/channel_order.txt prove_channel_order > /dev/null
	@cat $(FORMAL_BUILD)/channel_order.txt
	@grep -q '^PASS ' $(FORMAL_BUILD)/channel_order.txt

# Every proof and run in parallel, then one line per result and a count
formal:
	@rm -rf $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -f $(FORMAL_TOP_MAKEFILE) -j$(FORMAL_JOBS) \
	  $(addprefix formal-proof-,$(FORMAL_PROOFS)) $(addprefix formal-sim-,$(FORMAL_SIMS))
	@cat $(FORMAL_RESULTS)/*.txt | tee $(FORMAL_BUILD)/summary.txt
	@passed=$$(grep -c '^PASS ' $(FORMAL_BUILD)/summary.txt || true); \
	failed=$$(grep -c -v '^PASS ' $(FORMAL_BUILD)/summary.txt || true); \
	echo "formal: $$passed passed, $$failed failed" | tee -a $(FORMAL_BUILD)/summary.txt; \
	test "$$failed" -eq 0

# ============================================================================
# X-start run
# ============================================================================

xstart:
	@cd $(FORMAL_REPO) && scripts/xstart.sh
