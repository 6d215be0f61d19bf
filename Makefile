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

TEST_LIST ?= dv/tests/tests.list $(wildcard dv/unit/*/tests.list) $(wildcard dv/tests/top.list)
TEST_LONG_LIST ?= dv/tests/top_long.list
TEST_VERILATOR_LIST ?= dv/tests/tests_verilator.list
KNOWN_ISSUES := dv/tests/known_issues.txt

RTL_SOURCES := $(wildcard rtl/*.v)
DV_SOURCES := $(shell find dv -name '*.sv' 2>/dev/null)

OPEN_TOOLS := verilator slang verible-verilog-format $(PYTHON) gcc shuf sby yosys yices-smt2

# LINT
VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) lint/verilator.vlt
SLANG_LINT := slang -f lint/slang.f --top $(TOP)

# VERILATOR TESTBENCH
# The testbench mixes int arithmetic with sized fields, so width warnings are off for its build;
# the design itself is linted with -Wall by the lint target.
VERILATOR_TB_FLAGS := --binary --timing --assert -j 0 --x-assign unique --x-initial unique \
  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC
VERILATOR_BUILD := verilator $(VERILATOR_TB_FLAGS) -f {filelist} --top-module {top} -Mdir {builddir} -o sim {build_args}
VERILATOR_RUN := {builddir}/sim +verilator+seed+{seed} {plusargs}
VERILATOR_RANDOM_INIT := +verilator+rand+reset+2

# COVERAGE
COVERAGE_LIST ?= dv/tests/coverage.list
COVERAGE_MIN ?= 90
VERILATOR_COV_BUILD := verilator $(VERILATOR_TB_FLAGS) --coverage-line --coverage-user -f {filelist} \
  --top-module {top} -Mdir {builddir} -o sim {build_args}
VERILATOR_COV_RUN := {builddir}/sim +verilator+seed+{seed} \
  +verilator+coverage+file+$(BUILD)/coverage/data/{name}.dat {plusargs}

RUN_TESTS := $(PYTHON) scripts/run_tests.py --jobs $(JOBS) --known-issues $(KNOWN_ISSUES) --build-timeout 2400

.PHONY: all lint lint-rtl lint-header lint-generated test test-long test-verilator coverage elab model \
	mutants formal format format-check check-tools clean synth

all: lint test elab

check-tools:
	@for tool in $(OPEN_TOOLS) $(TOOL_COMMANDS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@echo "all tools found"

$(TOP_F) $(SVA_F):
	@echo "$@ is missing"; exit 1

lint: lint-header lint-generated lint-rtl

lint-header:
	@mkdir -p $(BUILD)/header
	gcc -std=c11 -Wall -Wextra -Werror -pedantic -Iinclude -c dv/unit/header/test_vd_regs.c \
	  -o $(BUILD)/header/test_vd_regs.o

lint-generated:
	$(PYTHON) scripts/gen_recip_rom.py --check
	$(PYTHON) dv/onnx/gen_inter_vectors.py --check

lint-rtl: $(TOP_F) $(SVA_F)
	@for point in default min; do \
	  params=""; [ $$point = min ] && params="$(SWEEP_MIN)"; \
	  echo "== Verilator, $$point parameters"; \
	  $(VERILATOR_LINT) -f $(TOP_F) $$params; \
	  echo "== Verilator with assertions, $$point parameters"; \
	  $(VERILATOR_LINT) --assert -f $(TOP_F) -f $(SVA_F) $$params; \
	  echo "== slang, $$point parameters"; \
	  $(SLANG_LINT) -f $(TOP_F) $$params; \
	  echo "== slang with assertions, $$point parameters"; \
	  $(SLANG_LINT) -f $(TOP_F) -f $(SVA_F) $$params; \
	done
	@echo "lint passed"

test:
	$(RUN_TESTS) $(addprefix --list ,$(TEST_LIST)) --log-dir $(BUILD)/test \
	  --run '$(SIM_RUN)' --random-init '$(SIM_RANDOM_INIT)'

test-long:
	$(RUN_TESTS) --list $(TEST_LONG_LIST) --log-dir $(BUILD)/test \
	  --run '$(SIM_RUN)' --random-init '$(SIM_RANDOM_INIT)'

test-verilator:
	$(RUN_TESTS) --list $(TEST_VERILATOR_LIST) --log-dir $(BUILD)/test-verilator \
	  --build-dir $(BUILD)/test-verilator/exe \
	  --build '$(VERILATOR_BUILD)' --run '$(VERILATOR_RUN)' \
	  --random-init '$(VERILATOR_RANDOM_INIT)'

coverage:
	@rm -rf $(BUILD)/coverage/data; mkdir -p $(BUILD)/coverage/data
	$(RUN_TESTS) --list $(COVERAGE_LIST) --log-dir $(BUILD)/coverage \
	  --build-dir $(BUILD)/coverage/exe \
	  --build '$(VERILATOR_COV_BUILD)' --run '$(VERILATOR_COV_RUN)' \
	  --random-init '$(VERILATOR_RANDOM_INIT)'
	$(PYTHON) scripts/coverage_report.py '$(BUILD)/coverage/data/*.dat' --min $(COVERAGE_MIN) \
	  --exclusions dv/coverage/exclusions.txt --known-issues $(KNOWN_ISSUES)

elab: $(TOP_F)
	@for point in default min; do \
	  params=""; [ $$point = min ] && params="$(SWEEP_MIN)"; \
	  echo "== elaboration check, $$point parameters"; \
	  $(SYNTH_LINT) --top $(TOP) -f $(TOP_F) $$params; \
	done
	@echo "elaboration check passed"

model:
	$(MAKE) -C dv/protocol

# SYNTHESIS
synth: $(TOP_F)
	$(SYNTH_RUN) $(TOP) $(TOP_F) syn/vd_top.sdc syn/asap7_slow.tcl $(BUILD)/synth $(JOBS)

# MUTANTS
MUTANT_IDS ?=
export SIM_RUN SIM_BUILD_CHECK SIM_RANDOM_INIT
mutants:
	bash scripts/mutants/run.sh $(MUTANT_IDS)

# FORMAL
# Every job must pass. A failure, an error, an undecided proof or a timeout fails the target.
FORMAL_JOBS := $(wildcard dv/formal/*.sby)

formal:
	@mkdir -p $(BUILD)/formal
	@status=0; \
	for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  start=$$(date +%s); \
	  if TMPDIR=/tmp sby -f -d $(BUILD)/formal/$$name $$job > $(BUILD)/formal/$$name.log 2>&1; then \
	    result=PASS; \
	  else \
	    result=FAIL; status=1; \
	  fi; \
	  done_line=$$(grep -o 'DONE (.*' $(BUILD)/formal/$$name.log | tail -n 1 || true); \
	  printf '%-5s %-16s %-24s %4d s  %s\n' $$result $$name "$${done_line:-no result}" \
	    $$(( $$(date +%s) - start )) $(BUILD)/formal/$$name.log; \
	done; \
	exit $$status

# FORMAT
format:
	verible-verilog-format --inplace $(RTL_SOURCES) $(DV_SOURCES)

format-check:
	verible-verilog-format --verify --inplace $(RTL_SOURCES) $(DV_SOURCES)

clean:
	rm -rf $(BUILD)

# MUTANT SEARCH
# Outside CI. mutants-find fills the catching test of new rows, mutants-top the top column.
MUTANT_JOBS ?= 3
MUTANT_BUDGET ?= 0
.PHONY: mutants-find mutants-top
mutants-find mutants-top:
	python3 scripts/mutants/hunt.py $(patsubst mutants-%,%,$@) --jobs $(MUTANT_JOBS) \
	  --budget $(MUTANT_BUDGET) $(MUTANT_IDS)
