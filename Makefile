# Corrientes-TSN build and checks

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
RTL_F := rtl/ct_switch.f
RTL_SRC := $(shell grep -v '^+' $(RTL_F))
ASAP7_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_256x256.v \
  $(FLOW_HOME)/platforms/asap7/verilog/fakeram_256x128.v \
  $(FLOW_HOME)/platforms/asap7/verilog/fakeram_256x64.v \
  $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_2048x39.v)

MODEL_BUILD ?= $(BUILD)/model
# units whose planted faults run in CI
MUTANT_UNITS ?= rx buf lkp tx cfg sched psfp frer dec resume countdown fifo arb window eval check far head

# COVERAGE=1 builds the tests with line, branch and cover point counters, and make coverage then
# reads the data that make test leaves (the instrumented model runs about half as fast)
COVERAGE ?= 0
test test-unit test-top: export COVERAGE := $(COVERAGE)

.PHONY: coverage formal mutants model all lint lint-verilator lint-slang lint-format lint-tb elab test test-unit test-top target-load target-gate target-commit clean

all: lint elab test

lint: lint-verilator lint-slang lint-format lint-tb

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module ct_switch lint/verilator.vlt -f $(RTL_F)
	$(VERILATOR) --lint-only -Wall --top-module ct_switch -DCT_ASAP7 lint/verilator.vlt \
	  -f $(RTL_F) rtl/ct_ram_sp_asap7.sv lint/fakeram_stubs.sv

lint-slang:
	slang --top ct_switch -f $(RTL_F)
	slang --top ct_switch -DCT_ASAP7 -f $(RTL_F) rtl/ct_ram_sp_asap7.sv lint/fakeram_stubs.sv

# the top-level testbench, with its own waivers in dv/tb/ct_tb.vlt
lint-tb:
	bash dv/tb/run.sh $(BUILD)/top --lint

lint-format:
	verible-verilog-format --verify --inplace $(RTL_SRC) rtl/ct_ram_sp_asap7.sv rtl/ct_assert.svh

# slang reports variables that are never driven, then Yosys checks every unit and the top side by
# side (lint/elab.ys says what is checked where)
ELAB_JOBS ?= 4
elab:
	TMPDIR=/tmp bash lint/elab.sh $(BUILD)/elab $(ELAB_JOBS)

test:
	bash dv/run_all.sh $(BUILD)

test-unit:
	bash dv/run_units.sh $(BUILD)/unit

test-top:
	bash dv/tb/run.sh $(BUILD)/top dv/tests/tests.list

# both full loads at once, on a build of their own at -O2 (LOAD_THREADS above 1 spreads the design
# over that many threads, which ran slower than one thread on a shared machine)
LOAD_THREADS ?= 1
target-load:
	mkdir -p $(BUILD)
	grep '^target_load' dv/tests/targets.list > $(BUILD)/target_load.list
	SIM_THREADS=$(LOAD_THREADS) SIM_CFLAGS=-O2 bash dv/tb/run.sh $(BUILD)/top_load --compile
	bash dv/tb/run.sh $(BUILD)/top_load --list $(BUILD)/target_load.list 2

# scheduled starts over random lists, outside CI; prints the worst start delay
target-gate:
	mkdir -p $(BUILD)
	grep '^gcl_gate_open_start' dv/tests/targets.list > $(BUILD)/target_gate.list
	bash dv/tb/run.sh $(BUILD)/top $(BUILD)/target_gate.list

# 200 random commits under full load, outside per-landing CI
target-commit:
	mkdir -p $(BUILD)
	grep -E '^commit_random_(load|all) ' dv/tests/targets.list > $(BUILD)/target_commit.list
	bash dv/tb/run.sh $(BUILD)/top $(BUILD)/target_commit.list

coverage:
	python3 dv/coverage/report.py $(BUILD)

# planted faults, each on a copy of the tree against its catching test
mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --unit $(MUTANT_UNITS)

# proofs of the buffer, queues, recovery step, commit engine, arbiters and FIFOs, two at a time
FORMAL_JOBS ?= 2
formal:
	TMPDIR=/tmp bash formal/run.sh $(BUILD)/formal $(FORMAL_JOBS)

# model checking of sequence recovery, outside CI (about four minutes)
model:
	bash model/run.sh $(MODEL_BUILD)

clean:
	rm -rf $(BUILD)

include syn/syn.mk
