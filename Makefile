include tools/tools.mk

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec

BUILD := build
JOBS ?= $(shell nproc)
PYTHON ?= python3

TOP ?= vd_top
TOP_F ?= rtl/vd_top.f
SVA_F ?= dv/sva/sva.f
SWEEP_MIN := -GNUM_SLOTS=16 -GNUM_READS=32 -GCACHE_KB=0 -GTILE_DIM=8
ONE_PORT := -GROW_PORTS=1

TEST_LIST ?= dv/tests/tests.list $(wildcard dv/unit/*/tests.list) $(wildcard dv/tests/top.list) \
  $(wildcard dv/tests/top_one_port.list)
TEST_LONG_LIST ?= dv/tests/top_long.list
KNOWN_ISSUES := dv/tests/known_issues.txt

RTL_SOURCES := $(wildcard rtl/*.v)
DV_SOURCES := $(shell find dv -name '*.sv' 2>/dev/null)

# The OpenROAD flow and its ASAP7 platform, for synthesis and layout alike
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME

OPEN_TOOLS := verilator slang verible-verilog-format $(PYTHON) gcc shuf sby yosys yices-smt2 bitwuzla

# LINT
VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) lint/verilator.vlt
SLANG_LINT := slang -f lint/slang.f --top $(TOP)

# VERILATOR TESTBENCH
# One build with line, branch and user coverage serves test-verilator and coverage, at the default
# parameters, at SWEEP_MIN and with one row port (ONE_PORT). The testbench mixes int arithmetic
# with sized fields, so width warnings are off for its build; the design itself is linted with
# -Wall by the lint target.
VERILATOR_DIR := $(BUILD)/verilator
VERILATOR_TB_FLAGS := --main --exe --timing --assert --x-assign unique --x-initial unique \
  --coverage-line --coverage-user -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --output-groups $(JOBS) \
  -f dv/tb/tb.f --top-module tb -o sim
VERILATOR_TB_SOURCES := $(RTL_SOURCES) $(wildcard rtl/*.vh) $(TOP_F) $(SVA_F) dv/tb/tb.f \
  $(wildcard dv/sva/*.sv dv/tb/*.sv dv/tb/*.svh)
# Optimization of the generated C++, chosen by measurement: see the test plan's Running section
VERILATOR_CXX_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VERILATOR_RUN = $(VERILATOR_DIR)/$(1)/sim +verilator+seed+{seed} \
  +verilator+coverage+file+$(BUILD)/coverage/$(2)/{name}.dat {plusargs}
VERILATOR_RANDOM_INIT := +verilator+rand+reset+2
TEST_VERILATOR_LIST ?= dv/tests/tests_verilator.list

# COVERAGE
COVERAGE_LIST ?= dv/tests/coverage.list
COVERAGE_MIN_LIST ?= dv/tests/coverage_min.list
COVERAGE_ONE_LIST ?= dv/tests/coverage_one.list
COVERAGE_MIN ?= 90

# ONLY names tests to run alone, separated by commas
ONLY ?=
RUN_TESTS := $(PYTHON) scripts/run_tests.py --jobs $(JOBS) --known-issues $(KNOWN_ISSUES) --build-timeout 2400 \
  $(addprefix --only ,$(ONLY))

.PHONY: all lint lint-rtl lint-header lint-generated lint-ports test test-long test-verilator verilator-build \
	verilator-build-default coverage elab model \
	mutants formal format format-check check-tools clean synth FORCE

all: lint test elab

check-tools:
	@for tool in $(OPEN_TOOLS) $(TOOL_COMMANDS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@echo "all tools found"
	@if [ -d "$(FLOW_HOME)/platforms/asap7" ]; then \
	  echo "flow folder: $(FLOW_HOME)"; \
	else \
	  echo "no ASAP7 platform in the flow folder $(FLOW_HOME)"; exit 1; \
	fi

$(TOP_F) $(SVA_F):
	@echo "$@ is missing"; exit 1

lint: lint-header lint-generated lint-rtl lint-ports

lint-header:
	@mkdir -p $(BUILD)/header
	gcc -std=c11 -Wall -Wextra -Werror -pedantic -Iinclude -c dv/unit/header/test_vd_regs.c \
	  -o $(BUILD)/header/test_vd_regs.o
	$(PYTHON) scripts/check_reg_map.py --spec doc/interface.rst --header include/vd_regs.h \
	  --rtl rtl/vd_defines.vh

lint-generated:
	$(PYTHON) scripts/gen_recip_rom.py --check
	$(PYTHON) dv/onnx/gen_inter_vectors.py --check
	$(PYTHON) dv/numpy/gen_format_vectors.py --check
	$(PYTHON) dv/numpy/gen_varint_vectors.py --check

# Each tool runs at the three parameter points (default, smallest, one row port), JOBS runs at a time.
LINT_RUN_verilator = $(VERILATOR_LINT) -f $(TOP_F)
LINT_RUN_verilator-sva = $(VERILATOR_LINT) --assert -f $(TOP_F) -f $(SVA_F)
LINT_RUN_slang = $(SLANG_LINT) -f $(TOP_F)
LINT_RUN_slang-sva = $(SLANG_LINT) -f $(TOP_F) -f $(SVA_F)
# The top-level testbench with the design and its checkers, at slang's default warnings
LINT_RUN_slang-tb = slang -f dv/tb/tb.f --top tb -Werror --error-limit=0
LINT_RUNS := $(foreach point,default min one,$(addsuffix .$(point),verilator verilator-sva slang slang-sva slang-tb))
POINT_PARAMS_default :=
POINT_PARAMS_min := $(SWEEP_MIN)
POINT_PARAMS_one := $(ONE_PORT)

lint-rtl: $(TOP_F) $(SVA_F)
	@mkdir -p $(BUILD)/lint
	@+$(MAKE) -j$(JOBS) -k --no-print-directory $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(LINT_RUNS)))
	@echo "lint passed"

$(BUILD)/lint/%.ok: FORCE
	@rm -f $@
	@if $(LINT_RUN_$(basename $*)) $(POINT_PARAMS_$(subst .,,$(suffix $*))) > $(BUILD)/lint/$*.log 2>&1; then \
	  echo "== $(basename $*), $(subst .,,$(suffix $*)) parameters: passed"; touch $@; \
	else \
	  cat $(BUILD)/lint/$*.log; echo "== $(basename $*), $(subst .,,$(suffix $*)) parameters: failed"; exit 1; \
	fi

# Every output of the top a flop or a constant, at the three parameter points
lint-ports: $(TOP_F)
	@mkdir -p $(BUILD)/ports
	@+$(MAKE) -j$(JOBS) -k --no-print-directory $(BUILD)/ports/default.ok $(BUILD)/ports/min.ok $(BUILD)/ports/one.ok
	@echo "port flop check passed"

$(BUILD)/ports/%.ok: FORCE
	@rm -f $@
	@if $(PYTHON) scripts/check_port_flops.py --top $(TOP) --file-list $(TOP_F) --out $(BUILD)/ports/$* \
	  $(addprefix --param=,$(POINT_PARAMS_$*)) > $(BUILD)/ports/$*.out 2>&1; then \
	  echo "== port flops, $* parameters: passed"; touch $@; \
	else \
	  cat $(BUILD)/ports/$*.out; echo "== port flops, $* parameters: failed"; exit 1; \
	fi

test:
	$(RUN_TESTS) $(addprefix --list ,$(TEST_LIST)) --log-dir $(BUILD)/test \
	  --run '$(SIM_RUN)' --random-init '$(SIM_RANDOM_INIT)'

test-long:
	$(RUN_TESTS) --list $(TEST_LONG_LIST) --log-dir $(BUILD)/test \
	  --run '$(SIM_RUN)' --random-init '$(SIM_RANDOM_INIT)'

# The builds take their compiles from make's job server, so three at once never run more than JOBS.
.PRECIOUS: $(VERILATOR_DIR)/%/Vtb.mk $(VERILATOR_DIR)/%/sim

verilator-build:
	+$(MAKE) -j$(JOBS) --no-print-directory $(VERILATOR_DIR)/default/sim $(VERILATOR_DIR)/min/sim \
	  $(VERILATOR_DIR)/one/sim

verilator-build-default:
	+$(MAKE) -j$(JOBS) --no-print-directory $(VERILATOR_DIR)/default/sim

$(VERILATOR_DIR)/%/Vtb.mk: $(VERILATOR_TB_SOURCES)
	@rm -rf $(@D); mkdir -p $(@D)
	@echo "== Verilator, $* parameters"
	@start=$$(date +%s); \
	verilator $(VERILATOR_TB_FLAGS) -Mdir $(@D) $(POINT_PARAMS_$*) > $(@D).log 2>&1 || \
	  { rm -f $@; tail -n 30 $(@D).log; exit 1; }; \
	echo "== Verilator, $* parameters, took $$(( $$(date +%s) - start )) s"

$(VERILATOR_DIR)/%/sim: $(VERILATOR_DIR)/%/Vtb.mk
	@echo "== C++ build, $* parameters"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(@D) -f Vtb.mk $(VERILATOR_CXX_OPT) >> $(@D).log 2>&1 || \
	  { tail -n 30 $(@D).log; exit 1; }; \
	echo "== C++ build, $* parameters, took $$(( $$(date +%s) - start )) s"

# The runs write coverage files, which make coverage counts with its own lists.
test-verilator: verilator-build-default
	@rm -rf $(BUILD)/coverage/verilator; mkdir -p $(BUILD)/coverage/verilator
	$(RUN_TESTS) --list $(TEST_VERILATOR_LIST) --log-dir $(BUILD)/test-verilator \
	  --run '$(call VERILATOR_RUN,default,verilator)' --random-init '$(VERILATOR_RANDOM_INIT)'

coverage: verilator-build test-verilator
	@rm -rf $(BUILD)/coverage/default $(BUILD)/coverage/min $(BUILD)/coverage/one
	@mkdir -p $(BUILD)/coverage/default $(BUILD)/coverage/min $(BUILD)/coverage/one
	$(RUN_TESTS) --list $(COVERAGE_LIST) --log-dir $(BUILD)/coverage/log \
	  --run '$(call VERILATOR_RUN,default,default)' --random-init '$(VERILATOR_RANDOM_INIT)'
	$(RUN_TESTS) --list $(COVERAGE_MIN_LIST) --log-dir $(BUILD)/coverage/log \
	  --run '$(call VERILATOR_RUN,min,min)' --random-init '$(VERILATOR_RANDOM_INIT)'
	$(RUN_TESTS) --list $(COVERAGE_ONE_LIST) --log-dir $(BUILD)/coverage/log \
	  --run '$(call VERILATOR_RUN,one,one)' --random-init '$(VERILATOR_RANDOM_INIT)'
	$(PYTHON) scripts/coverage_report.py --min $(COVERAGE_MIN) \
	  --corner 'default=$(BUILD)/coverage/verilator/*.dat $(BUILD)/coverage/default/*.dat' \
	  --corner 'min=$(BUILD)/coverage/min/*.dat' --corner 'one=$(BUILD)/coverage/one/*.dat' \
	  --declared dv/sva dv/tb \
	  --exclusions dv/coverage/exclusions.txt --known-issues $(KNOWN_ISSUES)

elab: $(TOP_F)
	@mkdir -p $(BUILD)/elab
	@+$(MAKE) -j$(JOBS) -k --no-print-directory $(BUILD)/elab/default.ok $(BUILD)/elab/min.ok $(BUILD)/elab/one.ok
	@echo "elaboration check passed"

$(BUILD)/elab/%.ok: FORCE
	@rm -f $@
	@if $(SYNTH_LINT) --top $(TOP) -f $(TOP_F) $(POINT_PARAMS_$*) > $(BUILD)/elab/$*.log 2>&1; then \
	  cat $(BUILD)/elab/$*.log; echo "== elaboration check, $* parameters: passed"; touch $@; \
	else \
	  cat $(BUILD)/elab/$*.log; echo "== elaboration check, $* parameters: failed"; exit 1; \
	fi

model:
	$(MAKE) -C dv/protocol

# SYNTHESIS
synth: $(TOP_F)
	$(SYNTH_RUN) $(TOP) $(TOP_F) syn/vd_top.sdc syn/asap7_slow.tcl $(BUILD)/synth $(JOBS)

# MUTANTS
MUTANT_IDS ?=
export SIM_RUN SIM_BUILD_CHECK SIM_RANDOM_INIT
mutants:
	JOBS=$(JOBS) bash scripts/mutants/run.sh $(MUTANT_IDS)

# FORMAL
# Every job must pass. A failure, an error, an undecided proof or a timeout fails the target.
# The jobs run side by side, JOBS at a time.
FORMAL_JOBS := $(wildcard dv/formal/*.sby)
FORMAL_NAMES := $(basename $(notdir $(FORMAL_JOBS)))

formal:
	@mkdir -p $(BUILD)/formal; rm -f $(BUILD)/formal/*.status
	@+$(MAKE) -j$(JOBS) -k --no-print-directory \
	  $(addprefix $(BUILD)/formal/,$(addsuffix .status,$(FORMAL_NAMES))) || true
	@status=0; \
	for name in $(FORMAL_NAMES); do \
	  line=$$(cat $(BUILD)/formal/$$name.status 2>/dev/null || echo "FAIL  $$name  no result"); \
	  echo "$$line"; \
	  case "$$line" in PASS*) ;; *) status=1 ;; esac; \
	done; \
	exit $$status

$(BUILD)/formal/%.status: dv/formal/%.sby FORCE
	@start=$$(date +%s); \
	if TMPDIR=/tmp sby -f -d $(BUILD)/formal/$* $< > $(BUILD)/formal/$*.log 2>&1; then \
	  result=PASS; \
	else \
	  result=FAIL; \
	fi; \
	done_line=$$(grep -o 'DONE (.*' $(BUILD)/formal/$*.log | tail -n 1 || true); \
	printf '%-5s %-16s %-24s %4d s  %s\n' $$result $* "$${done_line:-no result}" \
	  $$(( $$(date +%s) - start )) $(BUILD)/formal/$*.log > $@

FORCE:

# FORMAT
format:
	verible-verilog-format --inplace $(RTL_SOURCES) $(DV_SOURCES)

format-check:
	verible-verilog-format --verify --inplace $(RTL_SOURCES) $(DV_SOURCES)

clean:
	rm -rf $(BUILD)

# LAYOUT
# Outside CI. One block a call, named by PNR_NAME, with the router's reports in
# build/pnr/PNR_NAME.
include tools/pnr.mk
PNR_TOP ?= vd_top
PNR_NAME ?= $(PNR_TOP)
PNR_FILE_LIST ?= rtl/vd_top_macros.f
PNR_PARAMS ?=
PNR_DEFINES ?=
PNR_MACRO_LIBS ?= fakeram7_*.lib fakeregfile_*.lib
PNR_SIM_MODELS ?= dv/macros/models.f
PNR_SIM_LIST ?= dv/gate/netlist.list
PNR_CORES ?= 4
PNR_ARGS = $(PNR_NAME) $(PNR_TOP) $(PNR_FILE_LIST) "$(PNR_PARAMS)" "$(PNR_DEFINES)" $(PNR_CORES) "$(PNR_MACRO_LIBS)"

.PHONY: pnr pnr-report pnr-eq pnr-sim

pnr: $(PNR_FILE_LIST)
	$(PNR_RUN) $(PNR_ARGS)
	$(PYTHON) syn/pnr_report.py $(BUILD)/pnr/$(PNR_NAME) $(PNR_TOP)

pnr-report:
	$(PYTHON) syn/pnr_report.py $(BUILD)/pnr/$(PNR_NAME) $(PNR_TOP)

pnr-eq: $(PNR_FILE_LIST)
	$(PNR_EQ_RUN) $(PNR_ARGS)

pnr-sim: $(PNR_FILE_LIST)
	$(PNR_SIM_RUN) $(PNR_ARGS) "$(PNR_SIM_MODELS)" $(PNR_SIM_LIST)

# MUTANT SEARCH
# Outside CI. mutants-find fills the catching test of new rows, mutants-top the top column.
MUTANT_JOBS ?= 3
MUTANT_BUDGET ?= 0
.PHONY: mutants-find mutants-top
mutants-find mutants-top:
	python3 scripts/mutants/hunt.py $(patsubst mutants-%,%,$@) --jobs $(MUTANT_JOBS) \
	  --budget $(MUTANT_BUDGET) $(MUTANT_IDS)
