# Coloane-ACL build, lint and test entry points. See tools/README.rst for
# which tool runs each step.

# Build parameters
DEFAULT_PROFILE       := ipv4
DEFAULT_NUM_TREES     := 4
DEFAULT_NODE_STAGES   := 12
DEFAULT_BUCKET_STAGES := 8
DEFAULT_OVF_ENTRIES   := 256
PROFILE       ?= $(DEFAULT_PROFILE)
NUM_TREES     ?= $(DEFAULT_NUM_TREES)
NODE_STAGES   ?= $(DEFAULT_NODE_STAGES)
BUCKET_STAGES ?= $(DEFAULT_BUCKET_STAGES)
OVF_ENTRIES   ?= $(DEFAULT_OVF_ENTRIES)

# Memory depths. Only the layout build changes them, through defines that
# the RTL package and the testbench package read.
DEPTHS                  := NODES_PER_TREE LEAVES_PER_TREE RULE_SLOTS ACTIONS
DEFAULT_NODES_PER_TREE  := 4096
DEFAULT_LEAVES_PER_TREE := 8192
DEFAULT_RULE_SLOTS      := 49152
DEFAULT_ACTIONS         := 8192
NODES_PER_TREE  ?= $(DEFAULT_NODES_PER_TREE)
LEAVES_PER_TREE ?= $(DEFAULT_LEAVES_PER_TREE)
RULE_SLOTS      ?= $(DEFAULT_RULE_SLOTS)
ACTIONS         ?= $(DEFAULT_ACTIONS)
BUILD_DEFINES := $(strip $(foreach d,$(DEPTHS),$(if $(filter-out $(DEFAULT_$(d)),$($(d))),CLA_$(d)=$($(d)))))

# Clock period of the specification's 600 MHz, which both constraint files
# must state
CLOCK_PERIOD_PS := 1667

# Reduced build of the layout (make pnr), see the README
PNR_BUILD := PROFILE=min NUM_TREES=1 NODE_STAGES=4 BUCKET_STAGES=4 OVF_ENTRIES=8 \
	NODES_PER_TREE=292 LEAVES_PER_TREE=2048 RULE_SLOTS=512 ACTIONS=2048

TOP        := cla_top
BUILD_NAME := $(PROFILE)-t$(NUM_TREES)-n$(NODE_STAGES)-b$(BUCKET_STAGES)-o$(OVF_ENTRIES)$(if \
	$(BUILD_DEFINES),-d$(NODES_PER_TREE)-$(LEAVES_PER_TREE)-$(RULE_SLOTS)-$(ACTIONS))
TOP_PARAMS := NUM_TREES=$(NUM_TREES) NODE_STAGES=$(NODE_STAGES) \
	BUCKET_STAGES=$(BUCKET_STAGES) OVF_ENTRIES=$(OVF_ENTRIES)
DEFAULT_BUILD_NAME := $(DEFAULT_PROFILE)-t$(DEFAULT_NUM_TREES)-n$(DEFAULT_NODE_STAGES)-b$(DEFAULT_BUCKET_STAGES)-o$(DEFAULT_OVF_ENTRIES)
DEFAULT_PARAMS := NUM_TREES=$(DEFAULT_NUM_TREES) NODE_STAGES=$(DEFAULT_NODE_STAGES) \
	BUCKET_STAGES=$(DEFAULT_BUCKET_STAGES) OVF_ENTRIES=$(DEFAULT_OVF_ENTRIES)

# Sources
RTL_F   := rtl/cla_$(PROFILE).f
MACRO_F := rtl/macros.f
# File list of the depth defines, read ahead of the RTL by the simulator
DEFINES_F := $(if $(BUILD_DEFINES),build/defines/$(BUILD_NAME).f)
MACRO_FILES = $(shell sed -e 's/\#.*//' -e 's://.*::' -e '/^[-+]/d' $(MACRO_F) 2>/dev/null)
MACRO_MODULES = $(shell sed -n 's/^[[:space:]]*module[[:space:]]\{1,\}\([A-Za-z0-9_]\{1,\}\).*/\1/p' \
	$(MACRO_FILES) 2>/dev/null)

# Shipped builds as PROFILE:NUM_TREES:NODE_STAGES:BUCKET_STAGES:OVF_ENTRIES
LINT_BUILDS := ipv6:8:12:8:256 ipv4:4:12:8:256 ipv4:1:20:16:256 min:4:12:8:256

# Tests
TEST_LIST      := dv/tests/tests.txt
KNOWN_FAILURES := dv/tests/known_failures.txt
# TESTS (name patterns) runs part of the list, SKIP leaves tests out.
# SKIP_REPEATS=1 leaves out the unit tests that would run exactly as on the
# default build, for a run that also covers the default build.
# BUILD_PLUSARGS gives plusargs to single tests, as <test>:+<arg> words.
TESTS          ?=
SKIP           ?=
SKIP_REPEATS   ?=
BUILD_PLUSARGS ?=
# Test times of one run, used to start the longest tests first and to deal
# the list into parts of equal time (TEST_PART=k/n runs the k-th of n parts,
# each in a folder of its own)
DURATIONS      := dv/tests/durations.txt
TEST_PART      ?=
# Wall limits only end a hung run, and the cycle watchdog stays the check. A
# top-level test may run TIMEOUT_MARGIN times its cycle budget at
# SIM_CYCLE_RATE cycles per second, and every other test TEST_TIMEOUT
# seconds, which is also the least limit of a top-level test. The rate is
# the slowest we measured: ecc_scrub_words on the largest corner build ran
# 60,000 cycles, start-up included, in 194 s of processor time on a loaded
# machine.
SIM_CYCLE_RATE ?= 300
TIMEOUT_MARGIN ?= 4
TEST_TIMEOUT   ?= 900
BUILD_TIMEOUT  ?= 1800
MODEL_TIMEOUT  ?= 300

# Parallel jobs follow make -jN, else every core
MAKE_JOBS := $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS)))
JOBS      ?= $(or $(MAKE_JOBS),$(shell nproc))

# Python: the system one runs the scripts, the venv runs the table builder
HOST_PYTHON ?= python3
VENV        := build/venv
PYTHON      := $(VENV)/bin/python
PY_PACKAGES := numpy==2.4.6

# Open tools
VERILATOR    ?= verilator
SLANG        ?= slang
RUMUR        ?= rumur
LINT_WAIVERS := $(wildcard rtl/lint_waivers.vlt)
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall --top-module $(TOP) \
	$(addprefix -G,$(TOP_PARAMS)) $(addprefix +define+,$(BUILD_DEFINES)) $(LINT_WAIVERS) \
	-f $(RTL_F) -f $(MACRO_F)
SLANG_LINT = $(SLANG) --top $(TOP) $(addprefix -G ,$(TOP_PARAMS)) $(addprefix -D ,$(BUILD_DEFINES)) \
	-Wextra -Werror -f $(RTL_F) -f $(MACRO_F)

SIM_DRIVER_verilator = $(HOST_PYTHON) dv/tests/verilator_driver.py --verilator $(VERILATOR)

# Team tools: simulator, synthesis and the router
include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

LINT_DIR := build/lint/$(BUILD_NAME)
TEST_DIR := build/test/$(BUILD_NAME)/$(SIM)$(if $(TEST_PART),-part$(subst /,-of-,$(TEST_PART)))
CASE_DIR := build/cases/$(BUILD_NAME)
ELAB_DIR := build/elab/$(BUILD_NAME)

.PHONY: all lint lint-build test cases elab model venv clean

all: lint test elab

# Lint

# The builds run LINT_JOBS at a time in list order, which starts the slowest.
# Verilator needs about 4.6 GB on the ipv6 build and 1.9 GB on the default one.
LINT_JOBS ?= $(JOBS)

lint:
	@mkdir -p build/lint && rm -f build/lint/*.out; \
	for b in $(LINT_BUILDS); do echo $$b; done | \
	  xargs -P $(LINT_JOBS) -I @ sh -c 'set -- $$(echo @ | tr : " "); \
	    $(MAKE) --no-print-directory lint-build PROFILE=$$1 NUM_TREES=$$2 NODE_STAGES=$$3 \
	      BUCKET_STAGES=$$4 OVF_ENTRIES=$$5 > build/lint/@.out 2>&1'; \
	status=0; \
	for b in $(LINT_BUILDS); do \
	  grep -v '^make' build/lint/$$b.out; \
	  grep -q '^PASS ' build/lint/$$b.out || status=1; \
	done; \
	exit $$status

# One line per build, with the first findings when it fails
lint-build:
	@rm -rf $(LINT_DIR) && mkdir -p $(LINT_DIR)
	@failed=""; \
	for f in $(RTL_F) $(MACRO_F); do \
	  test -f $$f || failed="$$failed, missing $$f"; \
	done; \
	if [ -z "$$failed" ]; then \
	  $(VERILATOR_LINT) > $(LINT_DIR)/verilator.log 2>&1 || failed="$$failed, verilator"; \
	  $(SLANG_LINT) > $(LINT_DIR)/slang.log 2>&1 || failed="$$failed, slang"; \
	fi; \
	if [ -z "$$failed" ]; then \
	  echo "PASS lint $(BUILD_NAME)"; \
	else \
	  echo "FAIL lint $(BUILD_NAME) ($${failed#, }; logs in $(LINT_DIR))"; \
	  for t in verilator slang; do \
	    case "$$failed" in *$$t*) \
	      grep -E -m 15 '^%|: (error|warning):' $(LINT_DIR)/$$t.log | sed 's/^/  /';; \
	    esac; \
	  done; \
	  exit 1; \
	fi

# Simulation

# The venv sees the host's packages, so a host that already has the pinned
# versions needs no registry. A missing or other version is installed into
# the venv, where it comes first.
$(VENV)/.done: Makefile
	test -x $(PYTHON) || $(HOST_PYTHON) -m venv --system-site-packages $(VENV)
	$(PYTHON) -c 'import sys, importlib.metadata as m; sys.exit(any(m.version(n) != v \
	  for n, v in (p.split("==") for p in sys.argv[1:])))' $(PY_PACKAGES) 2> /dev/null || \
	  $(PYTHON) -m pip install --quiet --disable-pip-version-check $(PY_PACKAGES)
	touch $@

venv: $(VENV)/.done

# Tables that the table builder makes for the top-level tests of this build.
# They are made again only when the builder or the Makefile changes, because
# tests of several make runs at once may read them. A failed build leaves
# FAILED in the folder, which fails make test.
CASE_STAMP := $(CASE_DIR)/.done

cases: $(CASE_STAMP)

$(CASE_STAMP): $(VENV)/.done $(wildcard dv/builder/*.py) Makefile
	@rm -rf $(CASE_DIR) && mkdir -p $(CASE_DIR)
	@if $(BUILD_DEFINES) $(PYTHON) dv/builder/make_cases.py --profile $(PROFILE) --trees $(NUM_TREES) \
	    --node-stages $(NODE_STAGES) --bucket-stages $(BUCKET_STAGES) --ovf-entries $(OVF_ENTRIES) --seed 1 \
	    --out $(CASE_DIR) > $(CASE_DIR)/make_cases.log 2>&1; then \
	  echo "PASS cases $(BUILD_NAME)"; \
	else \
	  echo "FAIL cases $(BUILD_NAME) (log in $(CASE_DIR)/make_cases.log)"; \
	  tail -5 $(CASE_DIR)/make_cases.log | sed 's/^/  /'; \
	  touch $(CASE_DIR)/FAILED; \
	fi
	@touch $@

ifneq ($(DEFINES_F),)
$(DEFINES_F):
	@mkdir -p $(dir $@) && printf '+define+%s\n' $(BUILD_DEFINES) > $@
endif

test: venv cases $(DEFINES_F)
	@$(HOST_PYTHON) dv/tests/regress.py \
	  --list $(TEST_LIST) --known $(KNOWN_FAILURES) \
	  --build $(BUILD_NAME) --sim $(SIM) --driver "$(SIM_DRIVER_$(SIM))" \
	  --out $(TEST_DIR) $(addprefix --rtl ,$(DEFINES_F)) --rtl $(RTL_F) --rtl $(MACRO_F) \
	  $(addprefix --param ,$(TOP_PARAMS)) --python $(PYTHON) \
	  --top-plusarg +CASE_DIR=$(CASE_DIR) \
	  --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) \
	  --cycle-rate $(SIM_CYCLE_RATE) --timeout-margin $(TIMEOUT_MARGIN) \
	  --durations $(DURATIONS) $(if $(TEST_PART),--part $(TEST_PART)) \
	  $(if $(TESTS),--only "$(TESTS)") $(if $(SKIP),--skip "$(SKIP)") \
	  $(if $(BUILD_PLUSARGS),--build-plusarg "$(BUILD_PLUSARGS)") \
	  $(if $(SKIP_REPEATS),--default-build $(DEFAULT_BUILD_NAME) \
	    --default-rtl rtl/cla_$(DEFAULT_PROFILE).f --default-rtl $(MACRO_F) \
	    $(addprefix --default-param ,$(DEFAULT_PARAMS)))
	@# The tests that need a missing case have failed on their own, but a
	@# failed table build fails the target too
	@test ! -f $(CASE_DIR)/FAILED

# Full-size tables, outside CI. The cases go to a folder of their own,
# because the cases target clears CASE_DIR, and each test finds it through
# +FULL_DIR.
FULL_TEST_LIST    := dv/tests/tests_full.txt
FULL_CASE_DIR     := build/cases-full/$(BUILD_NAME)
FULL_TESTS         = $(shell awk '!/^[[:space:]]*\#/ && NF {print $$1}' $(FULL_TEST_LIST))
FULL_TEST_TIMEOUT ?= 10800

.PHONY: full-cases test-full

# The two tables are built side by side
full-cases: venv
	@mkdir -p $(FULL_CASE_DIR)
	@pids=""; \
	for style in acl fw; do \
	  $(PYTHON) dv/builder/full_cases.py --profile $(PROFILE) --trees $(NUM_TREES) \
	    --node-stages $(NODE_STAGES) --bucket-stages $(BUCKET_STAGES) --ovf-entries $(OVF_ENTRIES) \
	    --seed 1 --only $$style --out $(FULL_CASE_DIR) > $(FULL_CASE_DIR)/$$style.log 2>&1 & \
	  pids="$$pids $$!"; \
	done; \
	failed=""; \
	set -- acl fw; \
	for pid in $$pids; do wait $$pid || failed="$$failed $$1"; shift; done; \
	if [ -z "$$failed" ]; then \
	  echo "PASS full-cases $(BUILD_NAME)"; \
	else \
	  echo "FAIL full-cases $(BUILD_NAME) ($${failed# }; logs in $(FULL_CASE_DIR))"; \
	  for style in $$failed; do tail -5 $(FULL_CASE_DIR)/$$style.log | sed 's/^/  /'; done; \
	  exit 1; \
	fi

test-full: full-cases
	@$(MAKE) --no-print-directory test TEST_LIST=$(FULL_TEST_LIST) TEST_TIMEOUT=$(FULL_TEST_TIMEOUT) \
	  BUILD_PLUSARGS="$(foreach t,$(FULL_TESTS),$(t):+FULL_DIR=$(FULL_CASE_DIR))"

# Synthesis lint: any finding fails

elab:
	@rm -rf $(ELAB_DIR) && mkdir -p $(ELAB_DIR)
	@for f in $(RTL_F) $(MACRO_F); do \
	  test -f $$f || { echo "FAIL elab $(BUILD_NAME) (missing $$f)"; exit 1; }; \
	done
	@if $(SYN_LINT) > $(ELAB_DIR)/lint.log 2>&1 && \
	    ! grep -E -q '$(SYN_LINT_FINDING)' $(ELAB_DIR)/lint.log; then \
	  echo "PASS elab $(BUILD_NAME)"; \
	else \
	  echo "FAIL elab $(BUILD_NAME) (log in $(ELAB_DIR)/lint.log)"; \
	  grep -v -E '$(SYN_LINT_NOISE)' $(ELAB_DIR)/lint.log | head -30 | sed 's/^/  /'; \
	  exit 1; \
	fi

# Murphi models, outside CI

model:
	@command -v $(RUMUR) > /dev/null || \
	  { apt-get update -qq && apt-get install -y -qq rumur > /dev/null; }
	@models="$(wildcard model/*.m)"; \
	test -n "$$models" || { echo "FAIL model (no model/*.m)"; exit 1; }; \
	status=0; \
	for m in $$models; do \
	  name=$$(basename $$m .m); dir=build/model/$$name; mkdir -p $$dir; \
	  if $(RUMUR) --output $$dir/$$name.c $$m > $$dir/rumur.log 2>&1 && \
	     $(CC) -std=c11 -O2 -mcx16 -o $$dir/$$name $$dir/$$name.c -lpthread \
	       > $$dir/cc.log 2>&1 && \
	     timeout $(MODEL_TIMEOUT) $$dir/$$name > $$dir/check.log 2>&1; then \
	    echo "PASS model $$name ($$(grep -E -o -m 1 '[0-9]+ states, [0-9]+ rules fired' $$dir/check.log))"; \
	  else \
	    echo "FAIL model $$name (logs in $$dir)"; \
	    cat $$dir/rumur.log $$dir/cc.log 2>/dev/null | head -10 | sed 's/^/  /'; \
	    tail -n 20 $$dir/check.log 2>/dev/null | sed 's/^/  /'; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# Only the folders that these targets write, because build/ may hold
# other work too
clean:
	rm -rf build/lint build/test build/cases build/elab build/model build/synth build/defines \
	  build/pnr $(VENV)

# Line and branch coverage of rtl/ and the cover points of the test plan, in
# Verilator, over the top-level tests in COVERAGE_TOP (all of the list by
# default) and the tests of the unit testbenches in COVERAGE_UNITS. Excluded
# files and their reasons are in the exclusions list. The target is not in
# CI.
#
# We measure on COVERAGE_BUILD: the depths of the layout build on one tree of
# the default shape with 32 overflow entries. Its coverage points are those of
# the full depths and of more trees (see doc/testbench.rst), its model is the
# smallest that runs the whole list, and a scrub pass is a quarter as long.
# Build parameters given on the command line replace those of COVERAGE_BUILD.
#
# The top-level tests run first, on their own, so that their build gets every
# job. Tests whose length is a plusarg run a shorter form here
# (COVERAGE_PLUSARGS); every other test runs as listed. COVERAGE_OPT is the
# compiler's optimisation level for the instrumented models. A build may take
# four hours, because the instrumented cla_tb is about 130 MB of C++, which
# compiled at about 1 MB a minute on two jobs of a loaded machine.

COVERAGE_BUILD         ?= PROFILE=ipv4 NUM_TREES=1 NODE_STAGES=12 BUCKET_STAGES=8 OVF_ENTRIES=32 \
	NODES_PER_TREE=292 LEAVES_PER_TREE=2048 RULE_SLOTS=512 ACTIONS=2048
COVERAGE_VARS          := PROFILE NUM_TREES NODE_STAGES BUCKET_STAGES OVF_ENTRIES $(DEPTHS)
VERILATOR_COVERAGE     ?= verilator_coverage
COVERAGE_MIN           ?= 90
COVERAGE_OPT           ?= 1
COVERAGE_UNITS         ?= key res common bkt ovf ctr tree gen ecc upd regs
COVERAGE_TOP           ?= all
COVERAGE_PLUSARGS      ?= throughput_200k:+KEYS=20000 ecc_scrub_rate:+KEYS=20000
COVERAGE_POINTS        := dv/tests/cover_points.txt
COVERAGE_BUILD_TIMEOUT ?= 14400
COVERAGE_TEST_TIMEOUT  ?= 7200
COVERAGE_DIR           := build/coverage/$(BUILD_NAME)
COVERAGE_TOP_TESTS      = $(shell awk -v top=" $(COVERAGE_TOP) " \
	'!/^[[:space:]]*\#/ && $$2 == "top" && (top == " all " || index(top, " " $$1 " ")) {print $$1}' \
	$(TEST_LIST))
COVERAGE_UNIT_TESTS     = $(shell awk -v units=" $(COVERAGE_UNITS) " \
	'!/^[[:space:]]*\#/ && $$2 ~ /^unit:/ && index(units, " " substr($$2, 6) " ") {print $$1}' \
	$(TEST_LIST))
COVERAGE_REGRESS        = $(HOST_PYTHON) dv/tests/regress.py \
	--list $(TEST_LIST) --known $(KNOWN_FAILURES) \
	--build $(BUILD_NAME) --sim verilator \
	--driver "$(SIM_DRIVER_verilator) --coverage --coverage-opt $(COVERAGE_OPT)" \
	$(addprefix --rtl ,$(DEFINES_F)) --rtl $(RTL_F) --rtl $(MACRO_F) \
	$(addprefix --param ,$(TOP_PARAMS)) --python $(PYTHON) \
	--top-plusarg +CASE_DIR=$(CASE_DIR) --durations $(DURATIONS) \
	--jobs $(JOBS) --timeout $(COVERAGE_TEST_TIMEOUT) --build-timeout $(COVERAGE_BUILD_TIMEOUT)

.PHONY: coverage coverage-build

coverage:
	@$(MAKE) --no-print-directory coverage-build $(COVERAGE_BUILD) \
	  $(foreach v,$(COVERAGE_VARS),$(if $(filter command line,$(origin $(v))),$(v)=$($(v))))

# A failed test still adds its coverage, but fails the target
coverage-build: venv cases $(DEFINES_F)
	@rm -rf $(COVERAGE_DIR)
	@start=$$(date +%s); \
	top=0; \
	if [ -n "$(strip $(COVERAGE_TOP_TESTS))" ]; then \
	  $(COVERAGE_REGRESS) --out $(COVERAGE_DIR)/top --only "$(COVERAGE_TOP_TESTS)" \
	    $(if $(strip $(COVERAGE_PLUSARGS)),--build-plusarg "$(COVERAGE_PLUSARGS)") || top=1; \
	fi; \
	unit=0; \
	if [ -n "$(strip $(COVERAGE_UNIT_TESTS))" ]; then \
	  $(COVERAGE_REGRESS) --out $(COVERAGE_DIR)/unit --only "$(COVERAGE_UNIT_TESTS)" || unit=1; \
	fi; \
	$(HOST_PYTHON) dv/tests/coverage.py $(COVERAGE_DIR)/top $(COVERAGE_DIR)/unit \
	  --out $(COVERAGE_DIR) --verilator-coverage $(VERILATOR_COVERAGE) --min $(COVERAGE_MIN) \
	  --exclude dv/tests/coverage_exclusions.txt --points $(COVERAGE_POINTS); \
	covered=$$?; \
	echo "coverage of $(BUILD_NAME) took $$(( $$(date +%s) - start )) s on $(JOBS) jobs"; \
	exit $$((top | unit | covered))

# Formal proofs at small sizes, with the same properties run as SVA in the
# simulator. Mutants: the rows of the active units in the mutant table.

FORMAL_DIR     := build/formal
FORMAL_TIMEOUT ?= 900
FORMAL_TOP_TIMEOUT ?= 2400
MUTANT_TABLE   := dv/mutants/mutants.txt
MUTANT_DIR     := build/mutants/$(BUILD_NAME)
MUTANT_TIMEOUT ?= 300
# MUTANT_PER_UNIT=N runs the first N rows of each unit, for a shorter run
MUTANT_PER_UNIT ?=

.PHONY: formal formal-top mutants release ci-long

# Checks that left .ci/run for its time limit, run before each release: the
# whole mutant table, the long scrub tests on the default build, the longer
# lists of the other builds, and the FIFO test on builds of latency 63 and
# 60, just below a power of two. CI_LONG are the tests of the default list
# that run only here: the long scrub tests and the long soak, each but
# ecc_scrub_pass with a short form in the CI list (see the test plan), and
# the soak's second seed.
CI_LONG         := ecc_scrub_pass ecc_scrub_part ecc_scrub_words ecc_scrub_rate ecc_scrub_race \
	scrub_action_race scrub_window_sweep soak_mix_long soak_mix_seed2
RELEASE_SHORT   := four_rule random_lookup builder_update latency host_write_rate \
	ovf_directed ovf_range ovf_epochs
RELEASE_SHIPPED := $(RELEASE_SHORT) host_write_rate_seed30 host_write_rate_seed31 \
	throughput_200k ctr_read_clear_traffic ctr_repeat_hits finding2_commit_backpressure \
	finding7_fifo ecc_lookup_single random_lookup_seed41 builder_update_seed43
RELEASE_KEYS    := throughput_200k:+KEYS=20000

formal:
	@$(HOST_PYTHON) formal/run.py --out $(FORMAL_DIR) --jobs $(JOBS) \
	  --timeout $(FORMAL_TIMEOUT) --driver "$(SIM_DRIVER_$(SIM))"

# Proofs on the whole of cla_top, too long for make formal
formal-top:
	@$(HOST_PYTHON) formal/run.py --top --out $(FORMAL_DIR)/top --jobs $(JOBS) \
	  --timeout $(FORMAL_TOP_TIMEOUT) --driver "$(SIM_DRIVER_$(SIM))"

mutants: venv cases
	@$(HOST_PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --tests $(TEST_LIST) \
	  --rtl $(RTL_F) --macros $(MACRO_F) --driver "$(SIM_DRIVER_$(SIM))" \
	  --out $(MUTANT_DIR) $(addprefix --param ,$(TOP_PARAMS)) \
	  --top-plusarg +CASE_DIR=$(CASE_DIR) --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(MUTANT_PER_UNIT),--per-unit $(MUTANT_PER_UNIT))

# .ci/run leaves these out of the default build's list
ci-long:
	@echo $(CI_LONG)

release: venv
	@status=0; \
	$(MAKE) --no-print-directory mutants MUTANT_TIMEOUT=900 || status=1; \
	$(MAKE) --no-print-directory test TESTS="$(CI_LONG)" || status=1; \
	$(MAKE) --no-print-directory test NUM_TREES=1 NODE_STAGES=20 BUCKET_STAGES=16 \
	  TESTS="$(RELEASE_SHIPPED) unit:*" BUILD_PLUSARGS="$(RELEASE_KEYS)" SKIP_REPEATS=1 || status=1; \
	$(MAKE) --no-print-directory test PROFILE=ipv6 NUM_TREES=8 NODE_STAGES=20 BUCKET_STAGES=16 \
	  TESTS="$(RELEASE_SHIPPED) unit:*" BUILD_PLUSARGS="$(RELEASE_KEYS)" SKIP_REPEATS=1 || status=1; \
	$(MAKE) --no-print-directory test PROFILE=min NUM_TREES=1 NODE_STAGES=4 BUCKET_STAGES=2 \
	  OVF_ENTRIES=0 TESTS="$(RELEASE_SHORT) commit_both_live unit:*" SKIP=ovf_directed \
	  SKIP_REPEATS=1 || status=1; \
	$(MAKE) --no-print-directory test NUM_TREES=8 OVF_ENTRIES=512 \
	  TESTS="$(RELEASE_SHORT) unit:*" SKIP_REPEATS=1 || status=1; \
	$(MAKE) --no-print-directory test BUCKET_STAGES=7 TESTS=finding7_fifo || status=1; \
	$(MAKE) --no-print-directory test BUCKET_STAGES=4 TESTS=finding7_fifo || status=1; \
	exit $$status
