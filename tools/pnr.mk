# Place and route of the reduced build with laypnr under the OpenROAD flow
# scripts, included by the top Makefile after synth.mk

LAYPNR    ?= laypnr
PNR_CORES ?= $(JOBS)
PNR_DIR    = build/pnr/$(BUILD_NAME)
PNR_FLOW   = $(PNR_DIR)/flow
PNR_CONFIG := syn/layout/config.mk
PNR_SDC    := syn/layout/cla_top.sdc
PNR_REPORTS = $(PNR_FLOW)/reports/asap7/$(TOP)/base
PNR_LOGS    = $(PNR_FLOW)/logs/asap7/$(TOP)/base
PNR_RESULTS = $(PNR_FLOW)/results/asap7/$(TOP)/base

PNR_EQUIV_TIMEOUT ?= 1800
PNR_GATE_TESTS    ?= four_rule random_lookup
PNR_GATE_TIMEOUT  ?= 3600

PNR_CELL_LIBS  = $(SYNTH_CELL_LIBS)
PNR_PACKAGES   = rtl/pkg/cla_ecc_pkg.sv rtl/pkg/cla_match_pkg.sv rtl/pkg/cla_layout_$(PROFILE).sv \
	rtl/pkg/cla_pkg.sv
PNR_EQUIV_ARGS = --top $(TOP) --rtl $(RTL_F) $(addprefix --lib ,$(PNR_CELL_LIBS)) \
	$(addprefix --macro-lib ,$(SYNTH_MACRO_LIBS)) $(addprefix --param ,$(TOP_PARAMS)) \
	$(addprefix --define ,$(BUILD_DEFINES)) --timeout $(PNR_EQUIV_TIMEOUT) --threads $(PNR_CORES)

.PHONY: pnr pnr-build pnr-synth pnr-layout pnr-summary pnr-equiv pnr-gates

# The reduced build's parameters go to every step. Each step runs even when
# one before it fails, so that one run shows every failure.
pnr:
	@$(MAKE) --no-print-directory pnr-build $(PNR_BUILD)

pnr-build:
	@status=0; \
	$(MAKE) --no-print-directory pnr-layout || status=1; \
	$(MAKE) --no-print-directory pnr-summary || status=1; \
	$(MAKE) --no-print-directory pnr-equiv || status=1; \
	$(MAKE) --no-print-directory pnr-gates || status=1; \
	exit $$status

# The timing checks of make synth are taken on the netlist before buffering,
# where a wide macro address net alone can miss by far. The layout build is
# judged after route, so a missed synthesis check is printed and the flow
# goes on. A netlist that was not written still stops the step.
pnr-synth:
	@$(MAKE) --no-print-directory synth SYNTH_STAGES=$(CURDIR)/$(SYNTH_DIR)/stages || { \
	  test -s $(SYNTH_DIR)/timing.txt && test -s $(SYNTH_DIR)/$(TOP).v || exit 1; \
	  echo "NOTE pnr synthesis timing missed before layout, the flow goes on (reports in $(SYNTH_DIR))"; }

# The flow's own make must not see our command-line variables, so it starts
# with a clean MAKEFLAGS. It is called through FLOW_MAKE, because make runs a
# line that names MAKE even under -n, and this one would then start a layout.
FLOW_MAKE = $(MAKE)

pnr-layout: pnr-synth
	@test -n "$(FLOW_HOME)" || { echo "FAIL pnr (FLOW_HOME is not set)"; exit 1; }
	@command -v $(LAYPNR) > /dev/null || { echo "FAIL pnr (no $(LAYPNR))"; exit 1; }
	@rm -rf $(PNR_FLOW) && mkdir -p $(PNR_FLOW)
	@if env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(FLOW_MAKE) -C $(PNR_FLOW) -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_FLOW) \
	    OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
	    SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_DIR)/$(TOP).v finish \
	    > $(PNR_DIR)/flow.log 2>&1; then \
	  echo "PASS pnr flow $(BUILD_NAME)"; \
	else \
	  echo "FAIL pnr flow $(BUILD_NAME) (log in $(PNR_DIR)/flow.log)"; \
	  grep -E '^\[?(ERROR|Error)|Error [0-9]+' $(PNR_DIR)/flow.log | head -10 | sed 's/^/  /'; \
	  exit 1; \
	fi

pnr-summary:
	@$(HOST_PYTHON) syn/layout/summary.py --reports $(PNR_REPORTS) --logs $(PNR_LOGS) \
	  --results $(PNR_RESULTS) --build $(BUILD_NAME) --sdc $(SYNTH_SDC) --sdc $(PNR_SDC) \
	  --period $(CLOCK_PERIOD_PS) --trees $(NUM_TREES) --out $(PNR_DIR)/summary.txt

# eqcheck: the synthesized netlist against the RTL, with the stages of its
# run. The router keeps every register and its name, so the routed netlist is
# then proved against the synthesized one register by register, and a copy of
# it with one cell changed must show a difference.
PNR_ROUTED_GOLDEN = --golden $(SYNTH_DIR)/$(TOP).v

pnr-equiv:
	@status=0; \
	$(HOST_PYTHON) tools/netlist_equiv.py $(PNR_EQUIV_ARGS) --name synthesized \
	  --netlist $(SYNTH_DIR)/$(TOP).v --stages $(SYNTH_DIR)/stages \
	  --work $(PNR_DIR)/equiv/synthesized || status=1; \
	$(HOST_PYTHON) tools/netlist_equiv.py $(PNR_EQUIV_ARGS) --name routed \
	  --netlist $(PNR_RESULTS)/6_final.v $(PNR_ROUTED_GOLDEN) \
	  --work $(PNR_DIR)/equiv/routed || status=1; \
	$(HOST_PYTHON) tools/netlist_equiv.py $(PNR_EQUIV_ARGS) --name routed-fault --plant \
	  --netlist $(PNR_RESULTS)/6_final.v $(PNR_ROUTED_GOLDEN) \
	  --work $(PNR_DIR)/equiv/routed-fault || status=1; \
	exit $$status

# Poppy runs top-level tests from unknown values on the synthesized and the
# routed netlist, with the kit's cell models and our macro models
PNR_GATE_ARGS = --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell \
	$(addprefix --packages ,$(PNR_PACKAGES)) \
	--macros $(MACRO_F) --wrapper dv/gates/cla_top_gates.sv --tb dv/tb/cla_tb.f \
	--tests $(TEST_LIST) $(addprefix --test ,$(PNR_GATE_TESTS)) \
	$(addprefix --param ,$(TOP_PARAMS)) $(addprefix --define ,$(BUILD_DEFINES) CLA_NETLIST) \
	--plusarg +CASE_DIR=$(CASE_DIR) --timeout $(PNR_GATE_TIMEOUT)

pnr-gates: cases
	@status=0; \
	$(HOST_PYTHON) tools/gate_sim.py --name synthesized --netlist $(SYNTH_DIR)/$(TOP).v \
	  $(PNR_GATE_ARGS) --out $(PNR_DIR)/gates-synthesized || status=1; \
	$(HOST_PYTHON) tools/gate_sim.py --name routed --netlist $(PNR_RESULTS)/6_final.v \
	  $(PNR_GATE_ARGS) --out $(PNR_DIR)/gates || status=1; \
	exit $$status
