# ============================================================================
# acquisition.mk
# Use case 3 acquisition trials and their theory figures
# ============================================================================

UC3_ROOT ?= build/vuc3
UC3_JOBS ?= 2
UC3_SEED ?= 1
UC3_CARRIER ?= 2000
UC3_LONG_ROOT ?= build/vuc3_long
UC3_LONG_JOBS ?= 4
UC3_LONG_TRIALS ?= 1000
# The noise of a trial depends on its position in a simulation, so the
# documented figures need chunks of 25 trials.
UC3_LONG_CHUNK ?= 25
UC3_LONG_SEED ?= 2
ACQ_MC_SEARCHES ?= 2000
ACQ_MC_JOBS ?= 4
ACQ_MC_ROOT ?= build/acq_mc
UC3_FILES := dv/acquisition/files.f
UC3_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERERROR -O3 \
  --x-assign fast --x-initial fast --timescale 1ns/1ps -j 4 -CFLAGS -O2 rtl/lint_waivers.vlt
UC3_SIM := $(UC3_ROOT)/obj/sim

.PHONY: uc3 uc3_long uc3-build acq_theory acq_mc

uc3-build:
	@mkdir -p $(UC3_ROOT)
	@verilator $(UC3_FLAGS) -f $(UC3_FILES) --top-module tb_acquisition \
	  --Mdir $(UC3_ROOT)/obj -o sim > $(UC3_ROOT)/build.log 2>&1 \
	  || { echo "FAIL uc3 build (log: $(UC3_ROOT)/build.log)"; exit 1; }

uc3: uc3-build
	@python3 dv/acquisition/acquisition.py --sim $(UC3_SIM) --out $(UC3_ROOT) \
	  --jobs $(UC3_JOBS) --seed $(UC3_SEED) --carrier $(UC3_CARRIER)

# Outside CI, about ten times the run of uc3
uc3_long: uc3-build
	@python3 dv/acquisition/acquisition.py --sim $(UC3_SIM) --out $(UC3_LONG_ROOT) \
	  --jobs $(UC3_LONG_JOBS) --seed $(UC3_LONG_SEED) --carrier $(UC3_CARRIER) \
	  --trials $(UC3_LONG_TRIALS) --chunk $(UC3_LONG_CHUNK) --name uc3_long --long

acq_theory:
	@python3 dv/theory/acq_theory.py

acq_mc:
	@python3 dv/theory/acq_theory.py --monte-carlo $(ACQ_MC_SEARCHES) --jobs $(ACQ_MC_JOBS) \
	  --carrier $(UC3_CARRIER) --save $(ACQ_MC_ROOT)/statistics.npz \
	  --compare $(wildcard $(UC3_ROOT) $(UC3_LONG_ROOT))
