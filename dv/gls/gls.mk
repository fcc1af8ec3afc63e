# ============================================================================
# gls.mk
# Simulation of the synthesized netlists
# ============================================================================

# Both need the netlist of make synth-<build> and fail without it. They stay
# outside make ci.
GLS_BUILD_TARGETS := $(addprefix gls-,$(BUILDS))
XSTART_NETLIST_TARGETS := $(addprefix xstart-netlist-,$(BUILDS))

.PHONY: gls xstart-netlist $(GLS_BUILD_TARGETS) $(XSTART_NETLIST_TARGETS)

# Top-level test on the netlist in Verilator, against the reference model
$(GLS_BUILD_TARGETS): gls-%:
	@scripts/gls.sh $*

gls:
	@status=0; for build in $(BUILDS); do scripts/gls.sh $$build || status=1; done; exit $$status

# The X-start bench on the netlist in Icarus
$(XSTART_NETLIST_TARGETS): xstart-netlist-%:
	@scripts/xstart_netlist.sh $*

xstart-netlist:
	@scripts/xstart_netlist.sh $(BUILDS)
