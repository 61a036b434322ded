SHELL := /bin/bash
export TMPDIR := /tmp

BUILD_DIR ?= build
RTL_LARGE := rtl/mtm_large.f
RTL_SMALL := rtl/mtm_small.f
RTL_FORMAL := rtl/mtm_formal.f
PDK_ROOT ?= /opt/pdk
SRAM_LIB := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
VERILATOR_LINT := verilator --lint-only -Wall -Irtl rtl/lint/verilator.vlt

.PHONY: all lint test coverage elab model regress clean

include syn/synth.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include dv/tests/hotspot/hotspot.mk
include syn/pnr/pnr.mk
include dv/netlist/netlist.mk

all: lint test elab

.DEFAULT_GOAL := all

# lint, elab and the mutants run beside the test runner
ifneq ($(filter all test,$(or $(MAKECMDGOALS),all)),)
MAKEFLAGS += -j4 --output-sync=target
endif

# lint: Verible format of every RTL file, then verilator -Wall and slang on each shipped build
lint:
	@status=0; for file in rtl/*.sv rtl/*.svh; do \
	  verible-verilog-format --verify $$file || status=1; \
	done; exit $$status
	$(VERILATOR_LINT) -f $(RTL_LARGE) --top-module mtm_top
	$(VERILATOR_LINT) -f $(RTL_SMALL) --top-module mtm_top
	for top in mtm_reserve mtm_bankarray mtm_egress; do \
	  $(VERILATOR_LINT) -f $(RTL_FORMAL) --top-module $$top || exit 1; \
	  slang -Irtl -f $(RTL_FORMAL) --top $$top || exit 1; \
	done
	slang -Irtl -f $(RTL_LARGE) --top mtm_top
	slang -Irtl -f $(RTL_SMALL) --top mtm_top

# test: self-checking unit and top-level tests, with the mutants when both are goals
test:
	python3 dv/run_tests.py --build-dir $(BUILD_DIR)/test $(TEST_COVERAGE) $(TEST_MUTANTS)

# coverage: the tests on counting builds, then lines, branches and cover points of the RTL.
# With test also a goal, make test's own builds count, so every testbench is built once.
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
TEST_COVERAGE := --coverage
endif
coverage: test
	python3 dv/coverage/report.py $(BUILD_DIR)/test --out $(BUILD_DIR)/coverage.txt

# elab: yosys reads the whole design, no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD_DIR)/elab
	SRAM_LIB=$(SRAM_LIB) yosys -q -l $(BUILD_DIR)/elab/large.log -c syn/elab.tcl -- large
	SRAM_LIB=$(SRAM_LIB) yosys -q -l $(BUILD_DIR)/elab/small.log -c syn/elab.tcl -- small

# regress: the random tests of dv/tests/regress.txt on both builds with SEEDS seeds each, outside CI
SEEDS ?= 10
REGRESS_JOBS ?= 2
regress:
	python3 dv/run_tests.py --seeds $(SEEDS) --jobs $(REGRESS_JOBS) --timeout 7200 \
	  --build-dir $(BUILD_DIR)/regress $(if $(SEED_START),--seed-start $(SEED_START))

# model: Murphi protocol models, outside CI
model:
	$(MAKE) -C dv/model BUILD_DIR=$(abspath $(BUILD_DIR))/model

# formal: SymbiYosys proofs of the buffer core (rules in dv/formal/formal.mk)
# synth: Yosys and OpenSTA on the large build (rules in syn/synth.mk), outside CI
# pnr: the OpenROAD flow on each unit (rules in syn/pnr/pnr.mk), outside CI
# netlist-test: the synthesized small build in Icarus and Verilator (dv/netlist/netlist.mk), outside CI
# mutants: one-line RTL faults against the unit tests (rules in dv/mutants/mutants.mk)
# hotspot: hot-spot loss over seeds with the ideal-buffer replay (rules in dv/tests/hotspot/hotspot.mk), outside CI

clean:
	rm -rf $(BUILD_DIR)
