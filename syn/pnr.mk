# ============================================================================
# pnr.mk
# Layout of each unit in the OpenROAD flow
# ============================================================================
#
# The whole glj_top does not fit one ASAP7 layout run on a 24 GB machine, so
# each unit is laid out alone at its shipped parameters, through detailed
# route, with its macros placed. A unit too large for one run is laid out as
# its largest submodules (glj_acq, glj_interp, glj_freq, glj_ctrl), and a
# repeated array as one slice (the glj_acq correlator bank). The README
# gives the rest from synthesis. Included by the top Makefile.

PNR_ROOT := build/pnr
PNR_CORES ?= $(JOBS)

# Layout units: top module and parameter overrides. Unit defaults are the
# shipped values of the default build.
PNR_UNITS := head track agc jump nco \
  ctrl_rec ctrl_regs ctrl_acq ctrl_load \
  interp_halfband interp_farrow interp_dll \
  freq_input freq_segment freq_finalise freq_fll \
  acq_corr acq_energy acq_peaks acq_decide

PNR_TOP_head            := glj_head
PNR_TOP_track           := glj_track
PNR_TOP_agc             := glj_agc
PNR_TOP_jump            := glj_jump
PNR_TOP_nco             := glj_nco
PNR_TOP_ctrl_rec        := glj_ctrl_rec
PNR_TOP_ctrl_regs       := glj_ctrl_regs
PNR_TOP_ctrl_acq        := glj_ctrl_acq
PNR_TOP_ctrl_load       := glj_ctrl_load
PNR_TOP_interp_halfband := glj_interp_halfband
PNR_TOP_interp_farrow   := glj_interp_farrow
PNR_TOP_interp_dll      := glj_dll
PNR_TOP_freq_input      := glj_freq_input
PNR_TOP_freq_segment    := glj_freq_segment
PNR_TOP_freq_finalise   := glj_finalise
PNR_TOP_freq_fll        := glj_fll
PNR_TOP_acq_corr        := glj_acq_corr
PNR_TOP_acq_energy      := glj_acq_energy
PNR_TOP_acq_peaks       := glj_acq_peaks
PNR_TOP_acq_decide      := glj_acq_decide

# The early-point interpolator, one of three identical points
PNR_PARAMS_interp_farrow := FIRST=0
# One eighth of the 256-cell correlator bank
PNR_PARAMS_acq_corr := CELLS=32

# Core utilisation in percent, per unit (PNR_UTIL_<unit>), default that of
# syn/config.mk. The register block has 3,614 port bits, more than the die
# edge of its cells at 40 % can place at the pin pitch of the flow.
PNR_UTIL_ctrl_regs := 25

# Hold repair margin of the clock tree and global route steps in ps, per
# unit (PNR_HOLD_MARGIN_<unit>), default 0. A margin there applies to every
# endpoint at both corners, so misses that only show after extraction are
# left to the repair after detailed route (scripts/pnr_route_hold.tcl).

# ============================================================================
# Rules
# ============================================================================

define pnr_rules
PNR_FLOW_$(1) = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk FLOW_HOME=$(FLOW_HOME) \
  WORK_HOME=$(ROOT)/$(PNR_ROOT)/$(1) GLJ_TOP=$(PNR_TOP_$(1)) \
  GLJ_FLIST=$(ROOT)/$(TOP_FLIST) GLJ_PARAMS="$(PNR_PARAMS_$(1))" \
  NUM_CORES=$(PNR_CORES) $(if $(PNR_HOLD_MARGIN_$(1)),HOLD_SLACK_MARGIN=$(PNR_HOLD_MARGIN_$(1))) \
  $(if $(PNR_UTIL_$(1)),CORE_UTILIZATION=$(PNR_UTIL_$(1)))

.PHONY: pnr-$(1)
pnr-$(1):
	@mkdir -p $(PNR_ROOT)/$(1)
	@echo "pnr: $(1) ($(PNR_TOP_$(1)) $(PNR_PARAMS_$(1))), log $(PNR_ROOT)/$(1)/flow.log"
	@TMPDIR=/tmp $$(PNR_FLOW_$(1)) route > $(PNR_ROOT)/$(1)/flow.log 2>&1 \
	  || { tail -n 40 $(PNR_ROOT)/$(1)/flow.log; exit 1; }
	@scripts/clock_period_check.sh $(PNR_ROOT)/$(1)/results/asap7/$(PNR_TOP_$(1))/base/clock_period.txt
	@TMPDIR=/tmp $$(PNR_FLOW_$(1)) RUN_SCRIPT=$(ROOT)/scripts/pnr_metrics.tcl \
	  GLJ_REPORT=$(ROOT)/$(PNR_ROOT)/$(1)/metrics.txt run > $(PNR_ROOT)/$(1)/metrics.log 2>&1 \
	  || { tail -n 40 $(PNR_ROOT)/$(1)/metrics.log; exit 1; }
	@python3 scripts/pnr_report.py $(PNR_ROOT) $(1)
endef

$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_rules,$(unit))))

.PHONY: pnr pnr-report
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-report:
	@python3 scripts/pnr_report.py $(PNR_ROOT) $(PNR_UNITS)

# The reader's own cases: a good report and each kind of broken one
.PHONY: pnr-report-check
pnr-report-check:
	@python3 dv/tests/pnr_report_check.py
