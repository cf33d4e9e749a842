# Synthesis of one build at the slow corner with gatesyn, included by the top
# Makefile after tools.mk

SYNTH_DIR    := build/synth/$(BUILD_NAME)
SYNTH_SDC    := syn/cla_top.sdc
SYNTH_GROUPS := syn/cla_top_paths.tcl
SYNTH_PATHS  ?= 20
# Stages for the equivalence proof, written when set
SYNTH_STAGES ?=

# ASAP7 RVT cells at SS, then the macros. The first library sets the time
# unit (ps), so the macros, whose Liberty files count in ns, come last.
SYNTH_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS  = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(MACRO_MODULES)))
SYNTH_DONT_USE   = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_ARGS = -top $(TOP) -rtl $(RTL_F) -sdc $(SYNTH_SDC) -groups $(SYNTH_GROUPS) \
	-out $(SYNTH_DIR) -threads $(JOBS) -paths $(SYNTH_PATHS) $(if $(SYNTH_STAGES),-stages $(SYNTH_STAGES)) \
	$(addprefix -param ,$(TOP_PARAMS)) $(addprefix -define ,$(BUILD_DEFINES)) \
	$(addprefix -lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	$(foreach p,$(SYNTH_DONT_USE),-dont_use '$(p)')

.PHONY: synth

# The slack of FLOW-040 is the estimate of the layout. The summary also gives
# the slack of report_checks, which takes ideal clocks and no buffer repair.
# The run fails if either is negative.
synth:
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth (FLOW_HOME is not set)"; exit 1; }
	@for f in $(RTL_F) $(SYNTH_SDC) $(SYNTH_GROUPS) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); do \
	  test -f $$f || { echo "FAIL synth $(BUILD_NAME) (missing $$f)"; exit 1; }; \
	done
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@if ! $(GATESYN) tools/synth.tcl $(SYNTH_ARGS) > $(SYNTH_DIR)/synth.log 2>&1; then \
	  echo "FAIL synth $(BUILD_NAME) (log in $(SYNTH_DIR)/synth.log)"; \
	  grep -E '^(ERROR|Error|Warning)' $(SYNTH_DIR)/synth.log | head -20 | sed 's/^/  /'; \
	  exit 1; \
	fi
	@note=$$(grep -m 1 '\[FLOW-040\]' $(SYNTH_DIR)/synth.log); \
	slack=$$(echo "$$note" | sed -n \
	  -e 's/.*clock of [0-9.]* ps is missed by \([0-9.]*\) ps.*/-\1/p' \
	  -e 's/.*clock of [0-9.]* ps is met with \([0-9.]*\) ps to spare.*/\1/p'); \
	if [ -z "$$slack" ]; then \
	  echo "FAIL synth $(BUILD_NAME) (no slack in the FLOW-040 note: $${note:-missing})"; \
	  exit 1; \
	fi; \
	period=$$(echo "$$note" | sed -n 's/.*clock of \([0-9.]*\) ps.*/\1/p'); \
	if ! awk -v p="$$period" -v s="$(CLOCK_PERIOD_PS)" 'BEGIN { exit !(p != "" && p + 0 == s + 0) }'; then \
	  echo "FAIL synth $(BUILD_NAME) (clock of $${period:-no} ps in the FLOW-040 note, $(CLOCK_PERIOD_PS) ps stated)"; \
	  exit 1; \
	fi; \
	{ echo "build $(BUILD_NAME)"; \
	  echo "corner ASAP7 RVT SS NLDM"; \
	  echo "clock_period_ps $$period"; \
	  echo "worst_setup_slack_estimate_ps $$slack"; \
	  cat $(SYNTH_DIR)/summary.txt; } > $(SYNTH_DIR)/timing.txt; \
	cat $(SYNTH_DIR)/timing.txt; \
	ideal=$$(sed -n 's/^worst_setup_slack_ideal_ps \(-\{0,1\}[0-9][0-9.]*\)$$/\1/p' $(SYNTH_DIR)/summary.txt); \
	if [ -z "$$ideal" ]; then \
	  echo "FAIL synth $(BUILD_NAME) (no ideal-clock slack in $(SYNTH_DIR)/summary.txt)"; \
	  exit 1; \
	fi; \
	if awk -v s="$$slack" 'BEGIN { exit !(s < 0) }'; then \
	  echo "FAIL synth $(BUILD_NAME) (setup slack $$slack ps by the layout estimate; reports in $(SYNTH_DIR))"; \
	  exit 1; \
	fi; \
	if awk -v s="$$ideal" 'BEGIN { exit !(s < 0) }'; then \
	  echo "FAIL synth $(BUILD_NAME) (setup slack $$ideal ps with ideal clocks; reports in $(SYNTH_DIR))"; \
	  exit 1; \
	fi; \
	echo "PASS synth $(BUILD_NAME) (setup slack $$slack ps by the layout estimate, $$ideal ps with ideal clocks)"
