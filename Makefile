# Cassis-L1CT build and test

SHELL := /bin/bash
.DEFAULT_GOAL := help

# Geometry: full, or reduced for unit layouts, built in its own folder
GEOMETRY ?= full
ifeq ($(GEOMETRY),reduced)
BUILD ?= build/reduced
GEOMETRY_DEFINES := -DL1C_GEOMETRY_REDUCED
export SUMMARY_TAG := -reduced
else ifeq ($(GEOMETRY),full)
BUILD ?= build
GEOMETRY_DEFINES :=
else
$(error GEOMETRY is $(GEOMETRY), expected full or reduced)
endif
export GEOMETRY

JOBS ?= 2
VJOBS ?= 2
SIM_VJOBS ?= $(VJOBS)
VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_COVERAGE ?= verilator_coverage
YOSYS ?= yosys
CC ?= cc

# Run options, empty ones take the scene's default
SCENE ?= pileup
N ?=
SEED ?= 1
ETA ?=
PHI ?=
ET ?=
SKEW ?=
DROP_LANE ?=
CRC_ERR ?=
L1A_MEAN ?=
BURST ?=
WINDOW ?=
SINK_READY ?=
VERBOSE ?=
ARGS ?=

# Sources
RTL_F := rtl/l1c.f
CHECK_F := rtl/check.f
RTL_SRC := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')
TB_SRC := $(wildcard dv/tb/*)
MODEL_SRC := $(wildcard dv/model/*.c)
MODEL_HDR := $(wildcard dv/model/*.h)
MODEL_DPI_SRC := $(filter-out dv/model/l1c_model_main.c,$(MODEL_SRC))
WAIVERS := dv/lint/waivers.vlt
TOP_TESTS_LIST := dv/tests/top_tests.txt
KNOWN_ISSUES := dv/known_issues.txt
UNITS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f))))

# Units whose testbenches run at the reduced geometry too
REDUCED_UNITS := l1c_spy l1c_jet_sort l1c_energy_sums l1c_out_framer l1c_link_rx l1c_readout \
  l1c_jet_finder l1c_merge_sort l1c_cluster l1c_calo l1c_window
ifeq ($(GEOMETRY),reduced)
UNITS := $(REDUCED_UNITS)
endif
TOP_TESTS := $(shell awk '!/^\#/ && NF {print $$1}' $(TOP_TESTS_LIST) 2>/dev/null)

# Share compiled objects between builds, mutant copies included, when ccache is there
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
endif

# Simulation build: random initial state, assertions on, and by default line, branch and cover
# point counters in the RTL, so that one run of the tests serves both make test and make coverage
COVERAGE ?= 1
VFLAGS := --binary --timing --assert -O2 --x-assign unique --x-initial unique --threads 1 \
	--output-split 5000 -Wno-fatal -Wno-lint -Wno-style -Werror-USERERROR -Werror-USERFATAL \
	$(GEOMETRY_DEFINES)

# Gate-level runs count nothing, because line counters in every cell instance slow the build
GLS_VFLAGS_BASE := $(VFLAGS)
ifneq ($(COVERAGE),)
VFLAGS += --coverage-line --coverage-user dv/coverage.vlt
endif
RUNTIME_FLAGS := +verilator+rand+reset+2
UNIT_VEXTRA ?=

# Compile unit testbenches without optimization. They run for seconds, while -Os doubles their
# build time, which every mutant pays again.
UNIT_CXX_OPT := OPT_FAST=-O0

# Optimize the rate counter testbench, which builds in seconds but runs 86 million cycles, about
# eight times slower without optimization
OPTIMIZED_UNITS := l1c_rate_counters
unit_cxx_opt = $(if $(filter $(1),$(OPTIMIZED_UNITS)),OPT_FAST=-O2,$(UNIT_CXX_OPT))

# Rebuild the testbenches whenever their flags change
VFLAGS_STAMP := $(BUILD)/vflags

COV_DIR := $(BUILD)/cov
RESULTS := $(BUILD)/test/model_selftest/result $(addprefix $(BUILD)/unit/,$(addsuffix /result,$(UNITS))) \
	$(addprefix $(BUILD)/test/,$(addsuffix /result,$(TOP_TESTS)))
COV_RESULTS := $(filter-out $(BUILD)/test/model_selftest/result,$(RESULTS))

# Record wall and CPU seconds and peak memory of a step in a .time file
TIMED = $(if $(wildcard /usr/bin/time),/usr/bin/time -q -f '%e %U %S %M' -o $(1))

SIM_DIR := $(BUILD)/sim
SIM := $(SIM_DIR)/tb_l1c_top
MODEL_BIN := $(BUILD)/l1c_model

RUN_ARGS := +SCENE=$(SCENE) +SEED=$(SEED) \
	$(if $(N),+N=$(N)) $(if $(ETA),+ETA=$(ETA)) $(if $(PHI),+PHI=$(PHI)) $(if $(ET),+ET=$(ET)) \
	$(if $(SKEW),+SKEW=$(SKEW)) $(if $(DROP_LANE),+DROP_LANE=$(DROP_LANE)) \
	$(if $(CRC_ERR),+CRC_ERR=$(CRC_ERR)) $(if $(L1A_MEAN),+L1A_MEAN=$(L1A_MEAN)) \
	$(if $(BURST),+BURST=$(BURST)) $(if $(WINDOW),+WINDOW=$(WINDOW)) \
	$(if $(SINK_READY),+SINK_READY=$(SINK_READY)) \
	$(if $(OOT_MEAN),+OOT_MEAN=$(OOT_MEAN)) $(if $(REJECT),+REJECT=$(REJECT)) \
	$(if $(VERBOSE),+VERBOSE=$(VERBOSE)) $(ARGS)

.PHONY: help run sim model lint elab unit test test-model test-unit test-top coverage mutants clean FORCE

help:
	@echo "make run SCENE=<pileup|jet|egamma|tau|plateau|ties|saturated|links|readout|reconfig|reset|resync|orbit|counters|commands|sums|spy|rates|oot> [N= SEED= OOT_MEAN= REJECT= ...]"
	@echo "make model | lint | elab | unit | test | coverage | formal | mutants | synth | pnr | clean"
	@echo "make lint | elab | unit | synth DESIGN=<unit> | pnr DESIGN=<unit> GEOMETRY=reduced  (unit layout geometry, results in build/reduced and build/syn/reduced)"

# Reference model, alone
model: $(MODEL_BIN)

$(MODEL_BIN): $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(BUILD)
	$(CC) -std=c99 -O2 -Wall -Wextra -o $@ $(MODEL_SRC) -lm

# Flags of the last build, rewritten only when they change
$(VFLAGS_STAMP): FORCE
	@mkdir -p $(@D)
	@echo '$(VFLAGS) $(UNIT_VEXTRA)' | cmp -s - $@ || echo '$(VFLAGS) $(UNIT_VEXTRA)' > $@

# Top-level testbench
sim: $(SIM)

$(SIM): $(RTL_SRC) $(TB_SRC) $(MODEL_SRC) $(MODEL_HDR) Makefile $(VFLAGS_STAMP)
	@test -f $(CHECK_F) || { echo "ERROR: $(CHECK_F) is missing, the bound checkers cannot run"; exit 1; }
	@test "$(GEOMETRY)" = full || { echo "ERROR: the C model and the top-level testbench cover the full geometry only"; exit 1; }
	@mkdir -p $(SIM_DIR)
	@echo "[build] verilating tb_l1c_top"
	$(call TIMED,$(SIM_DIR)/build.time) $(VERILATOR) $(VFLAGS) --build-jobs $(SIM_VJOBS) --timescale 1ns/1ps -F $(RTL_F) -F $(CHECK_F) -F dv/tb/tb.f --top-module tb_l1c_top \
		-CFLAGS "-I$(CURDIR)/dv/model" $(addprefix $(CURDIR)/,$(MODEL_DPI_SRC)) \
		-Mdir $(SIM_DIR)/obj -o ../tb_l1c_top > $(SIM_DIR)/build.log 2>&1 \
		|| { tail -40 $(SIM_DIR)/build.log; exit 1; }

run: $(SIM)
	@mkdir -p $(BUILD)/run
	@set -o pipefail; $(SIM) $(RUNTIME_FLAGS) +verilator+seed+$(SEED) $(RUN_ARGS) \
		$(if $(COVERAGE),+verilator+coverage+file+$(BUILD)/run/$(SCENE).coverage.dat) 2>&1 | tee $(BUILD)/run/$(SCENE).log

# Lint of the shipped build and its checkers
lint:
	@test -f $(CHECK_F) || { echo "ERROR: $(CHECK_F) is missing"; exit 1; }
	@echo "[lint] verilator -Wall, $(GEOMETRY) geometry"
	$(VERILATOR) --lint-only -Wall $(GEOMETRY_DEFINES) $(WAIVERS) -F $(RTL_F) -F $(CHECK_F) --top-module l1c_top
	@echo "[lint] slang"
	$(SLANG) -q $(GEOMETRY_DEFINES) -F $(RTL_F) -F $(CHECK_F) --top l1c_top
	@echo "[lint] PASS"

# Elaboration: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/yosys.log
	@echo "[elab] yosys read_slang, hierarchy, proc, check"
	@TMPDIR=/tmp $(YOSYS) -l $(BUILD)/elab/yosys.log -p "read_slang --no-synthesis-define $(GEOMETRY_DEFINES) -F $(RTL_F) --top l1c_top; \
		hierarchy -check -top l1c_top; proc; opt_clean; check -nolatches" > /dev/null || true
	@bash dv/lint/elab_report.sh $(BUILD)/elab

# Unit testbenches
unit: test-unit

test-unit: $(addprefix $(BUILD)/unit/,$(addsuffix /result,$(UNITS)))
	@bash dv/tests/summary.sh "unit" $(KNOWN_ISSUES) $^

$(BUILD)/unit/%/result: $(VFLAGS_STAMP) FORCE
	@mkdir -p $(BUILD)/unit/$*
	@rm -f $(BUILD)/unit/$*/coverage.dat
	@bin=$(BUILD)/unit/$*/tb_$*; \
	if [ -x $$bin ] && [ -z "$$(find rtl dv/unit Makefile $(VFLAGS_STAMP) -newer $$bin -print -quit)" ]; then \
		echo "[unit] $* build is up to date"; \
	else \
		echo "[unit] $* build"; \
		rm -f $$bin; \
		$(call TIMED,$(BUILD)/unit/$*/build.time) $(VERILATOR) $(VFLAGS) --build-jobs $(VJOBS) -MAKEFLAGS $(call unit_cxx_opt,$*) $(UNIT_VEXTRA) -F $(RTL_F) -F $(CHECK_F) -F dv/unit/$*/tb.f --top-module tb_$* \
			-Mdir $(BUILD)/unit/$*/obj -o ../tb_$* > $(BUILD)/unit/$*/build.log 2>&1; \
	fi; \
	if [ ! -x $$bin ]; then \
		echo "FAIL build" > $@; echo "[unit] $* FAIL (build, see $(BUILD)/unit/$*/build.log)"; \
	elif ( cd $(BUILD)/unit/$* && $(call TIMED,run.time) timeout 600 ./tb_$* $(RUNTIME_FLAGS) > run.log 2>&1 ) \
		&& grep -q '^PASS' $(BUILD)/unit/$*/run.log; then \
		echo "PASS" > $@; echo "[unit] $* PASS"; \
	else \
		echo "FAIL run" > $@; echo "[unit] $* FAIL (see $(BUILD)/unit/$*/run.log)"; tail -5 $(BUILD)/unit/$*/run.log; \
	fi

# Model self-test
test-model: $(MODEL_BIN)
	@mkdir -p $(BUILD)/test/model_selftest
	@echo "[test] model_selftest"
	@if $(MODEL_BIN) --selftest --config cfg/default.cfg > $(BUILD)/test/model_selftest/run.log 2>&1; \
		then echo PASS > $(BUILD)/test/model_selftest/result; echo "[test] model_selftest PASS"; \
		else echo FAIL > $(BUILD)/test/model_selftest/result; echo "[test] model_selftest FAIL"; \
		tail -5 $(BUILD)/test/model_selftest/run.log; fi

# Top-level test list
test-top: $(addprefix $(BUILD)/test/,$(addsuffix /result,$(TOP_TESTS)))
	@bash dv/tests/summary.sh "top" $(KNOWN_ISSUES) $^

$(BUILD)/test/%/result: $(SIM) FORCE
	@mkdir -p $(BUILD)/test/$*
	@rm -f $(BUILD)/test/$*/coverage.dat
	@args=$$(awk -v name=$* '$$1 == name {$$1 = ""; print}' $(TOP_TESTS_LIST)); \
	echo "[test] $* start:$$args"; \
	start=$$(date +%s); \
	if $(call TIMED,$(BUILD)/test/$*/run.time) timeout 1200 $(SIM) $(RUNTIME_FLAGS) +TEST=$* $$args \
		$(if $(COVERAGE),+verilator+coverage+file+$(BUILD)/test/$*/coverage.dat) > $(BUILD)/test/$*/run.log 2>&1 \
		&& grep -q '^\[tb\] PASS' $(BUILD)/test/$*/run.log; then r=PASS; else r=FAIL; fi; \
	echo "$$r" > $@; \
	echo "[test] $* $$r in $$(( $$(date +%s) - start )) s: $$(grep -m1 -E '^\[tb\] (PASS|FAIL)' $(BUILD)/test/$*/run.log || echo 'no verdict line')"

test: test-model
	@$(MAKE) --no-print-directory -j$(JOBS) test-top-results test-unit-results
	@bash dv/tests/summary.sh "all" $(KNOWN_ISSUES) $(RESULTS)

.PHONY: test-unit-results test-top-results
test-unit-results: $(addprefix $(BUILD)/unit/,$(addsuffix /result,$(UNITS)))
test-top-results: $(addprefix $(BUILD)/test/,$(addsuffix /result,$(TOP_TESTS)))

# Coverage: merge the counts that make test left, or run the tests first when a result is missing
# or older than the sources; every run must leave its counts
coverage:
	@test -n "$(COVERAGE)" || { echo "[coverage] FAIL: COVERAGE is empty, so no test leaves counts"; exit 1; }
	@mkdir -p $(COV_DIR)
	@rm -f $(COV_DIR)/coverage.dat $(COV_DIR)/report.txt
	@stale=0; \
	for result in $(COV_RESULTS); do \
		if [ ! -f $$result ] || [ -n "$$(find rtl dv/tb dv/unit dv/model dv/coverage.vlt $(TOP_TESTS_LIST) Makefile \
			$(VFLAGS_STAMP) -newer $$result -print -quit)" ]; then stale=1; break; fi; \
	done; \
	if [ $$stale -eq 0 ]; then \
		echo "[coverage] merging the counts of the last make test"; \
	else \
		echo "[coverage] running the unit and top-level tests first"; \
		$(MAKE) --no-print-directory -j$(JOBS) test-top-results test-unit-results; \
	fi
	@status=0; \
	bash dv/tests/summary.sh "coverage runs" $(KNOWN_ISSUES) $(COV_RESULTS) || status=1; \
	data=""; \
	for result in $(COV_RESULTS); do \
		file=$$(dirname $$result)/coverage.dat; \
		name=$$(basename $$(dirname $$result)); \
		if [ -s $$file ]; then data="$$data $$file"; \
		elif grep -q "^$$name " $(KNOWN_ISSUES); then echo "[coverage] no counts from $$name, a known issue"; \
		else echo "[coverage] FAIL: $$file is missing"; status=1; fi; \
	done; \
	echo "[coverage] merging $$(echo $$data | wc -w) files into $(COV_DIR)/coverage.dat"; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/coverage.dat $$data > $(COV_DIR)/merge.log 2>&1 \
		|| { cat $(COV_DIR)/merge.log; echo "[coverage] FAIL: merge"; exit 1; }; \
	python3 dv/coverage_report.py $(COV_DIR)/coverage.dat dv/coverage_exclusions.txt $(KNOWN_ISSUES) \
		$(COV_DIR)/report.txt || status=1; \
	exit $$status

# Formal proofs, every dv/formal/*.sby, each must end in PASS
FORMAL_SBY := $(sort $(wildcard dv/formal/*.sby))
FORMAL_JOBS ?= 5

.PHONY: formal
formal:
	@bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_SBY)

# Mutants of the units whose own tests pass, each on a copy of the RTL
MUTANT_UNITS ?= l1c_link_rx l1c_calo l1c_window l1c_jet_finder l1c_jet_sort l1c_out_framer l1c_readout l1c_ctrl \
	l1c_cluster l1c_merge_sort l1c_energy_sums l1c_spy
MUTANT_JOBS ?= 4

mutants:
	@BUILD=$(BUILD) MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh $(MUTANT_UNITS)

include syn/syn.mk

FORCE:

clean:
	rm -rf $(BUILD)/sim $(BUILD)/unit $(BUILD)/test $(BUILD)/run $(BUILD)/elab $(BUILD)/cov $(MODEL_BIN) $(VFLAGS_STAMP)
