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

# ============================================================================
# Jump engine alone
# ============================================================================

# The X-start handshake bench on the glj_jump netlist of the synth step of
# make pnr-jump. JUMP_NETLIST may point at another synthesis of the unit.
JUMP_NETLIST ?= $(PNR_ROOT)/jump/results/asap7/glj_jump/base/1_2_yosys.v
JUMP_XSTART_DIR := build/gls/jump/xstart
JUMP_XSTART_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: xstart-netlist-jump
xstart-netlist-jump:
	@test -s $(JUMP_NETLIST) || { echo "FAIL xstart_netlist_jump: no netlist $(JUMP_NETLIST)," \
	  "run the synth step of make pnr-jump first"; exit 1; }
	@mkdir -p $(JUMP_XSTART_DIR)
	@iverilog -g2012 -o $(JUMP_XSTART_DIR)/sim.vvp -s tb_jump_xstart rtl/pkg/glj_pkg.sv \
	  dv/xstart/tb_jump_xstart.sv $(JUMP_NETLIST) $(JUMP_XSTART_CELLS) \
	  > $(JUMP_XSTART_DIR)/iverilog.log 2>&1 \
	  && awk '/sorry: ifnone with an edge-sensitive path/ { next } tolower($$0) ~ /error|sorry/ \
	  { found = 1 } END { exit found }' $(JUMP_XSTART_DIR)/iverilog.log \
	  || { echo "FAIL xstart_netlist_jump: Icarus compile failed" \
	  "(log: $(JUMP_XSTART_DIR)/iverilog.log)"; exit 1; }
	@vvp -n $(JUMP_XSTART_DIR)/sim.vvp +testname=xstart_netlist_jump \
	  > $(JUMP_XSTART_DIR)/run.log 2>&1 || true
	@grep -m1 '^ERROR' $(JUMP_XSTART_DIR)/run.log || true
	@result=$$(grep -E '^(PASS|FAIL) ' $(JUMP_XSTART_DIR)/run.log | tail -n 1); \
	  echo "$${result:-FAIL xstart_netlist_jump: no PASS/FAIL line (log: $(JUMP_XSTART_DIR)/run.log)}"; \
	  [[ $$result == "PASS xstart_netlist_jump" ]]
