# Commands of the team tools, included by the top Makefile

GATESYN ?= gatesyn
POPPY   ?= poppy

# Simulator
SIM ?= poppy
SIM_DRIVER_poppy = $(HOST_PYTHON) tools/poppy_driver.py --poppy $(POPPY)

# Synthesis lint of the whole design. The macro models are trusted and kept
# as black boxes, as synthesis will see the macros.
SYN_LINT = $(GATESYN) lint --top $(TOP) --rules chip --no-latches --portable \
	--threads $(JOBS) $(addprefix --ours ,$(MACRO_FILES)) \
	$(addprefix --blackbox ,$(MACRO_MODULES)) $(addprefix -G ,$(TOP_PARAMS)) $(addprefix -D ,$(BUILD_DEFINES)) \
	-f $(RTL_F)

# A warning counts as a finding. The version stamp and the note on input
# versions are left out of the failure excerpt.
SYN_LINT_FINDING = ^(ERROR|Warning):
SYN_LINT_NOISE   = ^generated-by:|BASE-008
