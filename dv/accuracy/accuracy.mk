# ============================================================================
# accuracy.mk
# Accuracy runs against the requirements, outside make test
# ============================================================================

ACC_ROOT ?= build/accuracy
ACC_JOBS ?= 4
ACC_SEED ?= 1
ACC_FILES := dv/accuracy/files.f
ACC_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERERROR -O3 \
  --x-assign fast --x-initial fast --timescale 1ns/1ps -j 0 -CFLAGS -O2 rtl/lint_waivers.vlt

# Simulators of the two shipped builds
ACC_SIM_default := $(ACC_ROOT)/obj_default/sim
ACC_SIM_open := $(ACC_ROOT)/obj_open/sim
ACC_PARAMS_default :=
ACC_PARAMS_open := -GACQ_EN=0 -GFLL_EN=0

# Plusargs for every run, for example ACC_PLUSARGS="+dll_kp=1024 +dll_ki=4096"
ACC_PLUSARGS ?=

ACC_RUN = python3 dv/accuracy/accuracy.py $(1) --sim-default $(ACC_SIM_default) \
  --sim-open $(ACC_SIM_open) --out $(ACC_ROOT) --jobs $(ACC_JOBS) --seed $(ACC_SEED) \
  $(foreach plusarg,$(ACC_PLUSARGS),--plusarg $(plusarg))

.PHONY: uc1 uc1_open uc2 uc4 corners check_model accuracy acc-build-default acc-build-open

# Verilator skips an unchanged build, so the simulators are always remade
define acc_build
acc-build-$(1):
	@mkdir -p $(ACC_ROOT)
	@verilator $(ACC_FLAGS) -f $(ACC_FILES) $(ACC_PARAMS_$(1)) --top-module tb_accuracy \
	  --Mdir $(ACC_ROOT)/obj_$(1) -o sim > $(ACC_ROOT)/build_$(1).log 2>&1 \
	  || { echo "FAIL accuracy build $(1) (log: $(ACC_ROOT)/build_$(1).log)"; exit 1; }
endef

$(eval $(call acc_build,default))
$(eval $(call acc_build,open))

# ============================================================================
# Use cases and corners
# ============================================================================

uc1 uc2 uc4: acc-build-default
	@$(call ACC_RUN,$@)

uc1_open: acc-build-open
	@$(call ACC_RUN,$@)

corners: acc-build-default acc-build-open
	@$(call ACC_RUN,$@)

check_model:
	@python3 dv/theory/check_model.py --logs $(ACC_ROOT)

accuracy: acc-build-default acc-build-open
	@status=0; \
	for target in uc1 uc1_open uc2 uc4 corners; do \
	  $(call ACC_RUN,$$target) || status=1; \
	done; \
	python3 dv/theory/check_model.py --logs $(ACC_ROOT) || status=1; \
	cat $(ACC_ROOT)/results.txt; \
	exit $$status
