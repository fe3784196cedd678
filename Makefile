# Pontarlier-DMC build flow. Run every target from the project root.
#
# rtl/pdc_top.f lists the design and rtl/pdc_chk.f the bound checkers, one path a line from
# the project root. Include files are found through rtl/include.
# dv/benches.tsv has one testbench build a line: name, top module, then .f files and sources.
# Each is built with Verilator into build/bench/<name>/V<top>.
# dv/tests.tsv has one test a line: name, bench, seed, pass or known, plusargs. A test passes
# when it exits 0 and its log has a TEST PASSED line and no TEST FAILED, %Error or
# "Assertion failed". Logs are in build/test/<test>_<seed>.log. Builds and tests share one
# pool of jobs and start longest first, by the times in scripts/run_times.tsv, which
# scripts/run_tests.py --save-times rewrites.
# dv/mutants.tsv holds the one-line faults, see scripts/mutants.py.
#
#   make lint             Verilator -Wall and slang on every shipped build
#   make test             all tests, or make test TESTS=<regex on test names>
#   make elab             Yosys elaboration, no latch, loop, undriven or multiply driven net
#   make mutants          faults with ci=yes in dv/mutants.tsv
#   make model            protocol models in model/
#   make formal           SymbiYosys proofs in formal/, PASS or FAIL per proof
#   make synth            ORFS synthesis for ASAP7 into build/syn, outside CI
#   make sta              timing of that netlist before placement, WC setup and BC hold
#   make syn-units        synth and sta of each unit alone, table in build/syn/units.tsv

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

# -fno-dfg as in the bench builds, which also halves the time of a lint run
VERILATOR_LINT := verilator --lint-only --quiet -Wall -fno-dfg +incdir+rtl/include rtl/lint.vlt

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

.PHONY: all lint test elab mutants model formal synth sta syn-units clean

all: lint test elab

# The lint runs are independent, so they run side by side and print in turn as they end.
LINT_RUNS := $(foreach top,$(TOPS),lint-verilator-design-$(top) lint-verilator-checkers-$(top) \
               lint-verilator-macro-$(top)) lint-slang-design lint-slang-checkers lint-slang-macro

lint:
	@$(MAKE) --no-print-directory -k -j$(NPROC) -O $(LINT_RUNS)
	@echo "lint: passed"

lint-verilator-design-%:
	@echo "lint: verilator, design, $*"
	@$(VERILATOR_LINT) +1364-2005ext+v -f $(DESIGN_F) --top-module $*

lint-verilator-checkers-%:
	@echo "lint: verilator, design with checkers, $*"
	@$(VERILATOR_LINT) +1364-2005ext+v -f $(DESIGN_F) -f $(CHECK_F) --top-module $*

lint-verilator-macro-%:
	@echo "lint: verilator, macro build, $*"
	@$(VERILATOR_LINT) +1364-2005ext+v -DPDC_ASAP7_MACROS -f $(DESIGN_F) $(MACRO_F) --top-module $*

lint-slang-design:
	@echo "lint: slang, design"
	@$(SLANG_LINT) --std 1364-2005 -f $(DESIGN_F) $(call TOP_ARGS_SLANG,$(TOPS))

lint-slang-checkers:
	@echo "lint: slang, design with checkers"
	@$(SLANG_LINT) -f $(DESIGN_F) -f $(CHECK_F) $(call TOP_ARGS_SLANG,$(TOPS))

lint-slang-macro:
	@echo "lint: slang, macro build"
	@$(SLANG_LINT) $(SLANG_MACRO) --std 1364-2005 -D PDC_ASAP7_MACROS -f $(DESIGN_F) $(MACRO_F) \
	  $(call TOP_ARGS_SLANG,$(TOPS))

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

# Each entry is sby file:task:engine:depth. An error, a timeout or an undecided proof fails.
FORMAL_PROOFS  := pdc_queues:order_bmc:abc-bmc3:12
FORMAL_TIMEOUT ?= 2400

formal:
	@mkdir -p build/formal
	@fail=0; for proof in $(FORMAL_PROOFS); do \
	  IFS=: read -r file task engine depth <<< "$$proof"; \
	  log=build/formal/$$file.$$task.log; \
	  if (cd formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	        sby -f -d ../build/formal/$$file.$$task $$file.sby $$task) > $$log 2>&1 && \
	     grep -q 'DONE (PASS' $$log; then \
	    echo "formal: PASS $$file $$task ($$engine, depth $$depth)"; \
	  else \
	    echo "formal: FAIL $$file $$task ($$engine, depth $$depth), see $$log"; fail=1; \
	  fi; \
	done; exit $$fail

# Flow outputs stay in build/syn. Override DESIGN_NAME to synthesize a single unit, and give
# it its own FLOW_VARIANT (for example pdc_sched) so the runs do not share a results folder.
FLOW_VARIANT ?= base
SYN_WORK     ?= $(CURDIR)/build/syn
SYN_CORES    ?= $(NPROC)
SYN_RESULTS  ?= $(SYN_WORK)/results/asap7/pdc/$(FLOW_VARIANT)
SYN_STA      ?= $(SYN_WORK)/reports/asap7/pdc/$(FLOW_VARIANT)/sta
SYN_FLOW      = $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile \
                DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) FLOW_VARIANT=$(FLOW_VARIANT)

synth:
	@test -n "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(SYN_FLOW) NUM_CORES=$(SYN_CORES) synth

# Timing of the synthesized netlist before placement, setup at WC and hold at BC. The reports
# are checked by syn/sta_check.py, which fails on a missing file or key or a line it cannot
# parse. Negative slack is reported and does not fail the target.
sta:
	@test -n "$${FLOW_HOME:-}" || { echo "sta: FLOW_HOME is not set"; exit 1; }
	@test -f $(SYN_RESULTS)/1_synth.odb || { echo "sta: no netlist, run make synth first"; exit 1; }
	@mkdir -p $(SYN_STA)
	@for corner in WC BC; do \
	  libs=$$($(SYN_FLOW) -s print-$${corner}_LIB_FILES | sed -n "s/^$${corner}_LIB_FILES: //p"); \
	  test -n "$$libs" || { echo "sta: no $$corner libraries"; exit 1; }; \
	  rm -f $(SYN_STA)/$$corner.*; \
	  PDC_STA_CORNER=$$corner PDC_STA_LIBS="$$libs" PDC_STA_ODB=$(SYN_RESULTS)/1_synth.odb \
	    PDC_STA_SDC=$(CURDIR)/syn/constraint.sdc PDC_STA_OUT=$(SYN_STA) \
	    openroad -no_init -no_splash -exit -log $(SYN_STA)/$$corner.log syn/sta.tcl \
	    > $(SYN_STA)/$$corner.out 2>&1 || { echo "sta: openroad failed, see $(SYN_STA)/$$corner.out"; \
	    grep -v STA-1212 $(SYN_STA)/$$corner.out | tail -5; exit 1; }; \
	  if grep -q '^\[ERROR' $(SYN_STA)/$$corner.log; then \
	    echo "sta: errors in $(SYN_STA)/$$corner.log"; exit 1; \
	  fi; \
	  python3 syn/sta_check.py $(SYN_STA) $$corner; \
	done

# Each unit alone through synth and sta, in its own flow variant, then one table of all of
# them in build/syn/units.tsv. A unit that fails to synthesize or time fails the target.
SYN_UNITS ?= pdc_addr_map pdc_adm_hold pdc_admit pdc_qos pdc_age_matrix pdc_open_rows \
             pdc_rd_queue pdc_wr_queue pdc_bank_timing pdc_refresh pdc_sched_summary pdc_sched_mode \
             pdc_sched_page pdc_sched_grant pdc_sched pdc_port_rd \
             pdc_port_wr pdc_rd_return pdc_wr_buf pdc_apb_cdc pdc_regs pdc_maint pdc_freq_chg \
             pdc_chan_arb pdc_power pdc_dfi_if

syn-units:
	@for unit in $(SYN_UNITS); do \
	  echo "syn-units: $$unit"; \
	  $(MAKE) --no-print-directory synth DESIGN_NAME=$$unit FLOW_VARIANT=$$unit \
	    > $(SYN_WORK)/$$unit.synth.log 2>&1 || { echo "syn-units: $$unit synth failed"; exit 1; }; \
	  $(MAKE) --no-print-directory sta DESIGN_NAME=$$unit FLOW_VARIANT=$$unit \
	    > $(SYN_WORK)/$$unit.sta.log 2>&1 || { echo "syn-units: $$unit sta failed"; exit 1; }; \
	done
	@python3 syn/unit_table.py $(SYN_WORK)/reports/asap7/pdc $(SYN_UNITS) > $(SYN_WORK)/units.tsv
	@column -t -s $$'\t' $(SYN_WORK)/units.tsv

clean:
	rm -rf build
