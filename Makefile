# Pontarlier-DMC build flow. Run every target from the project root.
#
# rtl/pdc_top.f lists the design and rtl/pdc_chk.f the bound checkers, one path a line from
# the project root. Include files are found through rtl/include.
# dv/benches.tsv has one testbench build a line: name, top module, then .f files and sources.
# Each is built with Verilator into build/bench/<name>/V<top>.
# dv/tests.tsv has one test a line: name, bench, seed, pass or known, plusargs. A test passes
# when it exits 0 and its log has a TEST PASSED line and no TEST FAILED, %Error or
# "Assertion failed". Logs are in build/test/<test>_<seed>.log.
# dv/mutants.tsv holds the one-line faults, see scripts/mutants.py.
#
#   make lint             Verilator -Wall and slang on every shipped build
#   make test             all tests, or make test TESTS=<regex on test names>
#   make elab             Yosys elaboration, no latch, loop, undriven or multiply driven net
#   make mutants          faults with ci=yes in dv/mutants.tsv
#   make model            protocol models in model/
#   make synth            ORFS synthesis for ASAP7 into build/syn, outside CI

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

TOP       ?= pdc_top
ELAB_TOPS ?= pdc_ram_1r1w pdc_sync_2ff pdc_rst_sync
# The wrappers stand in as tops until rtl/pdc_top.f lists the top's own file.
TOPS      := $(if $(filter rtl/$(TOP).v,$(shell cat rtl/pdc_top.f)),$(TOP),$(ELAB_TOPS))

DESIGN_F := rtl/pdc_top.f
CHECK_F  := rtl/pdc_chk.f
MACRO_F  := dv/unit/lib/fakeregfile_32x46.v
NPROC    := $(shell nproc)

TESTS        ?=
TEST_TIMEOUT ?= 300

VERILATOR_LINT := verilator --lint-only --quiet -Wall +incdir+rtl/include rtl/lint.vlt

# slang warnings, all on except:
#   arith-op-mismatch  mixed widths in arithmetic are normal here, real truncation is
#                      caught by Verilator's WIDTH warnings
#   unused             Verilator reports unused signals and honours the unused_ prefix
#   (unused-def is turned back on, so modules left out of the hierarchy are reported)
SLANG_LINT := slang --quiet -Weverything -Wno-arith-op-mismatch -Wno-unused -Wunused-def \
              -Werror --error-limit 0 -I rtl/include
# The behavioural RAM model is left out of the macro build by design.
SLANG_MACRO := -Wno-unused-def

TOP_ARGS_VERILATOR = $(addprefix --top-module ,$(1))
TOP_ARGS_SLANG     = $(addprefix --top ,$(1))

.PHONY: all lint test elab mutants model synth clean

all: lint test elab

lint:
	@for top in $(TOPS); do \
	  echo "lint: verilator, design, $$top"; \
	  $(VERILATOR_LINT) +1364-2005ext+v -f $(DESIGN_F) --top-module $$top; \
	  echo "lint: verilator, design with checkers, $$top"; \
	  $(VERILATOR_LINT) +1364-2005ext+v -f $(DESIGN_F) -f $(CHECK_F) --top-module $$top; \
	  echo "lint: verilator, macro build, $$top"; \
	  $(VERILATOR_LINT) +1364-2005ext+v -DPDC_ASAP7_MACROS -f $(DESIGN_F) $(MACRO_F) \
	    --top-module $$top; \
	done
	@echo "lint: slang, design"
	@$(SLANG_LINT) --std 1364-2005 -f $(DESIGN_F) $(call TOP_ARGS_SLANG,$(TOPS))
	@echo "lint: slang, design with checkers"
	@$(SLANG_LINT) -f $(DESIGN_F) -f $(CHECK_F) $(call TOP_ARGS_SLANG,$(TOPS))
	@echo "lint: slang, macro build"
	@$(SLANG_LINT) $(SLANG_MACRO) --std 1364-2005 -D PDC_ASAP7_MACROS -f $(DESIGN_F) $(MACRO_F) \
	  $(call TOP_ARGS_SLANG,$(TOPS))
	@echo "lint: passed"

test:
	python3 scripts/run_tests.py --timeout $(TEST_TIMEOUT) $(if $(TESTS),--tests '$(TESTS)')

elab:
	@mkdir -p build/elab
	@for top in $(TOPS); do \
	  echo "elab: $$top"; \
	  TMPDIR=/tmp yosys -q -l build/elab/$$top.log -p " \
	    read_slang -D SYNTHESIS -I rtl/include -f $(DESIGN_F) --top $$top; \
	    hierarchy -check -top $$top; \
	    proc; \
	    flatten; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert"; \
	done
	@echo "elab: passed"

mutants:
	python3 scripts/mutants.py --timeout $(TEST_TIMEOUT)

model:
	$(MAKE) -C model

# Flow outputs stay in build/syn. Override DESIGN_NAME to synthesize a single unit.
FLOW_VARIANT ?= base

synth:
	@test -n "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(MAKE) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/build/syn FLOW_VARIANT=$(FLOW_VARIANT) NUM_CORES=$(NPROC) synth

clean:
	rm -rf build
