# Pontarlier-DMC build flow. Run every target from the project root.
#
# rtl/pdc_top.f lists the design and rtl/pdc_chk.f the bound checkers, one path a line from
# the project root. Include files are found through rtl/include.
# dv/benches.tsv has one testbench build a line: name, top module, then .f files and sources.
# Each is built with Verilator into build/bench/<name>/V<top>.
# dv/tests.tsv has one test a line: name, bench, seed, pass or known, plusargs and, for a known
# test, a regular expression of the failure it is known for. A test passes when it exits 0 and
# its log has a TEST PASSED line and no TEST FAILED, %Error or "Assertion failed". A known test
# is KNOWN when the expression matches its first failing line (the first with ERROR,
# "mismatch:", %Error, %Fatal, "Assertion failed" or TEST FAILED), and fails on any other
# failure. Logs are in build/test/<test>_<seed>.log. Builds and tests share one
# pool of jobs and start longest first, by the times in scripts/run_times.tsv, which
# scripts/run_tests.py --save-times rewrites.
# dv/mutants.tsv holds the one-line faults, see scripts/mutants.py.
#
#   make lint             Verilator -Wall and slang on every shipped build
#   make test             all tests, or make test TESTS=<regex on test names>
#   make soak             every top_soak_* test at seeds 1 to 10, outside CI
#   make perf             the perf tests at seeds 1 to 8, 1 to 24 and 1 to 3, outside CI
#   make elab             Yosys elaboration, no latch, loop, undriven or multiply driven net
#   make mutants          faults with ci=yes in dv/mutants.tsv
#   make coverage         line, branch and cover-point coverage over the whole test list
#   make model            protocol models in model/
#   make formal           SymbiYosys proofs in formal/, PASS or FAIL per proof
#   make synth            ORFS synthesis for ASAP7 into build/syn, outside CI
#   make sta              timing of that netlist before placement, WC setup, BC hold, reset pins
#   make syn-units        synth and sta of each unit alone, table in build/syn/units.tsv
#   make pnr UNIT=<unit>  placement and routing of one unit, checked by syn/pnr_check.py
#   make gate-reset       netlist from unknown state in Icarus, control outputs known
#   make gate-smoke       top_smoke on a netlist, GATE_UNIT=<unit> puts one in pdc_top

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
# Wall-clock limits per test, well above the longest runs (about 240 s of CPU), so a loaded
# machine does not fail a test. Every bench also stops itself at its cycle watchdog.
TEST_TIMEOUT ?= 600
COV_TIMEOUT  ?= 900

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

# The soak list is written into build/soak, next to links back to the tree, so run_tests.py
# builds the top bench there and prints one verdict line per test and seed.
SOAK_SEEDS   ?= 1 2 3 4 5 6 7 8 9 10
SOAK_TIMEOUT ?= 900

.PHONY: soak

soak:
	@rm -rf build/soak && mkdir -p build/soak/dv
	@ln -s ../../rtl build/soak/rtl && ln -s ../../scripts build/soak/scripts
	@for item in dv/*; do ln -s ../../../$$item build/soak/$$item; done
	@rm build/soak/dv/tests.tsv
	@awk -F'\t' -v seeds="$(SOAK_SEEDS)" '$$1 ~ /^top_soak_/ && !seen[$$1]++ { \
	  count = split(seeds, list, " "); \
	  for (i = 1; i <= count; i++) print $$1 "\t" $$2 "\t" list[i] "\tpass\t" $$5 }' \
	  dv/tests.tsv > build/soak/dv/tests.tsv
	CCACHE_DIR=$(CURDIR)/build/ccache python3 scripts/run_tests.py --root build/soak \
	  --timeout $(SOAK_TIMEOUT) --tests '^top_soak_'

# The perf tests at more seeds than CI runs, in build/perf next to links back to the tree like
# the soak list, then one figure line per run from its log.
PERF_RUNS    ?= top_perf_linear:1-8 top_perf_linear_qos:1-8 top_perf_linear_qos_set1:1-8 \
                top_perf_linear_qos_set2:1-8 top_perf_display:1-24 top_perf_random:1-3
PERF_TIMEOUT ?= 600

.PHONY: perf

perf:
	@rm -rf build/perf && mkdir -p build/perf/dv
	@ln -s ../../rtl build/perf/rtl && ln -s ../../scripts build/perf/scripts
	@for item in dv/*; do ln -s ../../../$$item build/perf/$$item; done
	@rm build/perf/dv/tests.tsv
	@for run in $(PERF_RUNS); do \
	  test=$${run%%:*}; range=$${run#*:}; \
	  for seed in $$(seq $${range%-*} $${range#*-}); do \
	    printf '%s\ttop\t%s\tpass\t\n' $$test $$seed >> build/perf/dv/tests.tsv; \
	  done; \
	done
	@status=0; \
	CCACHE_DIR=$(CURDIR)/build/ccache python3 scripts/run_tests.py --root build/perf \
	  --timeout $(PERF_TIMEOUT) --tests '^top_perf_' || status=1; \
	while IFS=$$'\t' read -r test bench seed expect args; do \
	  log=build/perf/build/test/$${test}_$${seed}.log; \
	  figure=$$( (grep -E '^PERF (linear_read_utilization|random_64b_utilization|display_worst_read_latency) ' \
	    $$log 2>/dev/null || true) | tail -1 | awk '{print $$2, $$3, "target", $$4}'); \
	  echo "perf: $$test seed $$seed $${figure:-no figure, see $$log}"; \
	done < build/perf/dv/tests.tsv; \
	exit $$status

# Coverage builds of every bench in build/cov and the whole test list once more, with line and
# branch coverage and the covergroups of the top bench, merged and checked against the targets
# by scripts/coverage.py. Exclusions with their reasons are in dv/coverage_exclusions.tsv,
# accepted misses in dv/coverage_known.tsv. The run also gives every test verdict of make test.
.PHONY: coverage

coverage:
	@rm -rf build/cov/data build/cov/test
	@status=0; \
	python3 scripts/run_tests.py --coverage --timeout $(COV_TIMEOUT) || status=1; \
	python3 scripts/coverage.py || status=1; \
	exit $$status

model:
	$(MAKE) -C model

# Each entry is sby file:task:engine:result:expect. The result is "unbounded" or the depth of a
# bounded proof. The expectation is "pass", or "known" for a proof whose counterexample is a
# known design fault: it must end in a counterexample (KNOWN) and does not fail the target, and
# if it passes it is reported as XPASS. FORMAL_JOBS proofs run at a time, the longest first. An
# error, a time-out, an undecided proof or a missing log fails the target.
# The scheduler's cap runs with one port and banks 0 and 1 to depth 184, checking steps 181 to
# 183, because the first entry is queued at step 5. It takes over an hour, so it is left out of
# the default list and runs by hand as
#   make formal FORMAL_PROOFS=pdc_sched:cap:abc-bmc3:184:pass FORMAL_TIMEOUT=6000
# The lead bound of the oldest promoted entry is not a promise of the specification and ends
# in a counterexample, so its task runs by hand too (see "Pontarlier-DMC verification",
# section "Formal").
# The scheduler's progress with the timing engine and refresh cut away (pdc_sched_progress.sby)
# does not close by induction yet, so its tasks also run by hand.
FORMAL_PROOFS  ?= pdc_bank_timing:sp0:smtbmc-bitwuzla:unbounded:pass \
                  pdc_bank_timing:sp1:smtbmc-bitwuzla:unbounded:pass \
                  pdc_bank_timing:small:smtbmc-bitwuzla:unbounded:pass \
                  pdc_bank_timing:sp2:smtbmc-bitwuzla:unbounded:pass \
                  pdc_queues:order:smtbmc-bitwuzla:unbounded:pass \
                  pdc_rd_return:slots:abc-bmc3:11:pass \
                  pdc_rd_return:reach:smtbmc-yices-cover:16:pass \
                  pdc_bank_timing:reach:smtbmc-yices-cover:12:pass \
                  pdc_sched:count:smtbmc-bitwuzla:unbounded:pass \
                  pdc_progress:promote:smtbmc-bitwuzla:unbounded:pass \
                  pdc_progress:reach:smtbmc-yices-cover:8:pass
# The induction of the timing engine's sp0 task takes 15 to 30 minutes beside the test run
FORMAL_TIMEOUT ?= 3000
FORMAL_JOBS    ?= 2

formal:
	@mkdir -p build/formal && rm -f build/formal/*.status
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I '{}' bash -c ' \
	  IFS=: read -r file task engine result expect <<< "{}"; \
	  start=$$(date +%s); \
	  (cd formal && TMPDIR=/tmp TERM=xterm timeout $(FORMAL_TIMEOUT) \
	     sby -f -d ../build/formal/$$file.$$task $$file.sby $$task) \
	     > build/formal/$$file.$$task.log 2>&1 || true; \
	  if grep -q "DONE (PASS, rc=0)" build/formal/$$file.$$task.log; then \
	    status=PASS; \
	  elif grep -q "DONE (FAIL, rc=2)" build/formal/$$file.$$task.log && \
	       grep -q "counterexample trace" build/formal/$$file.$$task.log; then \
	    status=CEX; \
	  else \
	    status=ERROR; \
	  fi; \
	  echo "$$status $$(( $$(date +%s) - start ))" > build/formal/$$file.$$task.status'
	@fail=0; for proof in $(FORMAL_PROOFS); do \
	  IFS=: read -r file task engine result expect <<< "$$proof"; \
	  if [ "$$result" != unbounded ]; then result="depth $$result"; fi; \
	  log=build/formal/$$file.$$task.log; \
	  read -r status seconds < build/formal/$$file.$$task.status || status=ERROR; \
	  case "$$expect:$$status" in \
	    pass:PASS) verdict=PASS ;; \
	    known:PASS) verdict=XPASS ;; \
	    known:CEX) verdict=KNOWN ;; \
	    *) verdict=FAIL; fail=1 ;; \
	  esac; \
	  echo "formal: $$verdict $$file $$task ($$engine, $$result, $$status, $${seconds:-?} s), log $$log"; \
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

# Timing of the synthesized netlist before placement, setup at WC and hold at BC, recovery and
# removal at both, and the paths between clk and pclk under their max delay. The reports are
# checked by syn/sta_check.py, which fails on a missing file or key or a line it cannot parse.
# Negative slack is reported and does not fail the target.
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

# Layout of one unit through the whole flow (make pnr UNIT=<unit>), or of every unit in
# PNR_UNITS in turn (make pnr). Each unit has its own flow variant, shared with syn-units, and
# its setup, hold, recovery and removal at WC and BC are checked by syn/pnr_check.py after
# routing. Outside CI.
PNR_UNITS ?= pdc_wr_buf pdc_apb_cdc pdc_addr_map pdc_port_rd pdc_port_wr pdc_dfi_if pdc_admit \
             pdc_rd_return pdc_wr_queue pdc_rd_queue
PNR_CORES ?= 3
UNIT      ?=
PNR_LOG    = $(SYN_WORK)/logs/asap7/pdc/$(1)
PNR_RPT    = $(SYN_WORK)/reports/asap7/pdc/$(1)/pnr

.PHONY: pnr pnr-one

pnr:
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@fail=0; for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory pnr-one UNIT=$$unit || fail=1; \
	done; \
	if [ -z "$(UNIT)" ]; then \
	  python3 syn/pnr_check.py $(SYN_WORK) $(PNR_UNITS) > $(SYN_WORK)/pnr.txt || fail=1; \
	  echo "pnr: every unit, table in $(SYN_WORK)/pnr.txt"; cat $(SYN_WORK)/pnr.txt; \
	fi; exit $$fail

pnr-one:
	@mkdir -p $(call PNR_LOG,$(UNIT)) $(call PNR_RPT,$(UNIT))
	@echo "pnr: $(UNIT), log in $(call PNR_RPT,$(UNIT))/flow.log"
	@$(SYN_FLOW) DESIGN_NAME=$(UNIT) FLOW_VARIANT=$(UNIT) NUM_CORES=$(PNR_CORES) finish \
	  > $(call PNR_RPT,$(UNIT))/flow.log 2>&1 || { echo "pnr: $(UNIT) flow failed"; \
	  tail -20 $(call PNR_RPT,$(UNIT))/flow.log; exit 1; }
	@rm -f $(call PNR_RPT,$(UNIT))/*.summary $(call PNR_RPT,$(UNIT))/*.tsv \
	  $(call PNR_RPT,$(UNIT))/elapsed.txt
	@$(SYN_FLOW) DESIGN_NAME=$(UNIT) FLOW_VARIANT=$(UNIT) elapsed > $(call PNR_RPT,$(UNIT))/elapsed.txt \
	  2> $(call PNR_RPT,$(UNIT))/elapsed.err
	@PDC_PNR_OUT=$(call PNR_RPT,$(UNIT)) $(SYN_FLOW) DESIGN_NAME=$(UNIT) FLOW_VARIANT=$(UNIT) \
	  run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report \
	  > $(call PNR_RPT,$(UNIT))/report.out 2>&1 || { echo "pnr: $(UNIT) report failed"; \
	  tail -20 $(call PNR_RPT,$(UNIT))/report.out; exit 1; }
	@python3 syn/pnr_check.py $(SYN_WORK) $(UNIT)

# Gate-level checks, outside CI. GATE_UNIT selects the netlist: pdc_top (the default) takes
# the whole synthesis of make synth, and a unit takes the netlist of its own flow variant
# (make synth DESIGN_NAME=<unit> FLOW_VARIANT=<unit>, or make pnr). GATE_STAGE=final takes
# the routed netlist of make pnr instead of the synthesized one.
#
# gate-reset starts the netlist from unknown state in Icarus with the platform's cell models
# and checks that every control output is known from the end of reset on. For pdc_top the
# bench is dv/gate/gate_reset_tb.v, for a unit it is generated by dv/gate/gate_bench.py with
# the outputs listed in dv/gate/control_outputs.tsv.
#
# gate-smoke runs one top-level test in Verilator. The platform's cell models are built on
# sequential UDPs that Verilator does not take, so every cell is replaced by the function of
# its Liberty view (dv/gate/flatten.tcl). For a unit, the netlist takes the place of the
# unit's RTL inside pdc_top, behind a wrapper that keeps the RTL name and parameters. The
# unit's own bound checker and every checker that reads into its instance (by the instance
# name in the parent's RTL) are left out, because they read RTL signals. Both targets use the
# macro model of dv/unit/lib.
#
# The C++ model is compiled after Verilator has exited, not with --build, because Verilator
# holds the memory of the whole netlist (about 7.5 GB) while gcc runs. With --build the
# whole-top build reached about 12 GB and was killed for memory.
GATE_UNIT    ?= pdc_top
GATE_STAGE   ?= synth
GATE_VARIANT  = $(if $(filter pdc_top,$(GATE_UNIT)),$(FLOW_VARIANT),$(GATE_UNIT))
GATE_NETLIST ?= $(SYN_WORK)/results/asap7/pdc/$(GATE_VARIANT)/$(if $(filter final,$(GATE_STAGE)),6_final.v,1_2_yosys.v)
GATE_TEST    ?= top_smoke
# The model is compiled at -O0, which takes gcc about 2.5 times less CPU than -O1 on a unit
# netlist. A whole-top netlist is some hundreds of MB of C++, so this decides the build time.
GATE_CFLAGS  ?= -O0
GATE_SEED    ?= 1
GATE_WORK    ?= $(CURDIR)/build/gate/$(GATE_UNIT)_$(GATE_STAGE)
GATE_CELLS    = $$FLOW_HOME/platforms/asap7/verilog/stdcell
GATE_LIBS     = $(foreach group,AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
                  OA_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib \
                  SIMPLE_RVT_TT_nldm_211120.lib.gz,$$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group))
GATE_RESET_TB = $(if $(filter pdc_top,$(GATE_UNIT)),dv/gate/gate_reset_tb.v,$(GATE_WORK)/reset_tb.v)
# The top bench without the RTL and the bound checkers for pdc_top. For a unit, the RTL and
# checkers stay but for the unit's own file and checker.
GATE_BENCH_FILES = $(shell awk '$$1 == "top" {$$1 = $$2 = ""; print}' dv/benches.tsv)
# instance names of the unit in its parents' RTL, for example u_phase for pdc_sched_phase
empty :=
space := $(empty) $(empty)
GATE_INSTANCE    = $(shell awk -v unit=$(GATE_UNIT) '$$1 == unit {inst = 1} \
                     inst && match($$0, /u_[A-Za-z0-9_]+/) {print substr($$0, RSTART, RLENGTH); inst = 0}' \
                     rtl/*.v | sort -u)
GATE_RTL_FILES   = $(filter-out rtl/$(GATE_UNIT).v rtl/chk/$(GATE_UNIT)_chk.sv \
                     $(if $(GATE_INSTANCE),$(shell grep -l -E '\<($(subst $(space),|,$(strip $(GATE_INSTANCE))))\.' $$(cat $(CHECK_F)))), \
                     $(shell cat $(DESIGN_F) $(CHECK_F)))
GATE_BENCH    = $(if $(filter pdc_top,$(GATE_UNIT)),$(filter-out rtl/%,$(GATE_BENCH_FILES)), \
                  $(GATE_RTL_FILES) $(filter-out rtl/%,$(GATE_BENCH_FILES)) $(GATE_WORK)/wrapper.v)

.PHONY: gate-reset gate-smoke gate-reset-units

# gate-reset of every unit in GATE_UNITS, each from the netlist of its own flow variant
GATE_UNITS ?= $(shell awk '!/^\#/ && NF {print $$1}' dv/gate/control_outputs.tsv)

gate-reset-units:
	@fail=0; for unit in $(GATE_UNITS); do \
	  $(MAKE) --no-print-directory gate-reset GATE_UNIT=$$unit GATE_STAGE=$(GATE_STAGE) \
	    || { echo "gate-reset-units: $$unit FAILED"; fail=1; }; \
	done; exit $$fail

gate-reset:
	@test -n "$${FLOW_HOME:-}" || { echo "gate-reset: FLOW_HOME is not set"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "gate-reset: no netlist $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@rm -f $(GATE_WORK)/reset.*
	@if [ "$(GATE_UNIT)" != pdc_top ]; then \
	  python3 dv/gate/gate_bench.py reset $(GATE_UNIT) $(GATE_NETLIST) $(GATE_WORK)/reset_tb.v; \
	fi
	@start=$$(date +%s); \
	iverilog -g2005 -o $(GATE_WORK)/reset.vvp -I rtl/include $(GATE_CELLS)/*RVT*.v \
	  $(GATE_CELLS)/empty.v $(MACRO_F) $(GATE_NETLIST) $(GATE_RESET_TB) \
	  > $(GATE_WORK)/reset.build.log 2>&1 || { echo "gate-reset: iverilog failed"; \
	  grep -v "sorry: ifnone" $(GATE_WORK)/reset.build.log | tail -10; exit 1; }; \
	echo "gate-reset: $(GATE_UNIT) $(GATE_STAGE) netlist built in $$(( $$(date +%s) - start )) s"; \
	start=$$(date +%s); \
	vvp -n $(GATE_WORK)/reset.vvp > $(GATE_WORK)/reset.log 2>&1 || true; \
	echo "gate-reset: ran in $$(( $$(date +%s) - start )) s, log in $(GATE_WORK)/reset.log"; \
	grep "^gate_reset\|GATE RESET" $(GATE_WORK)/reset.log | head -22; \
	grep -q "GATE RESET PASSED" $(GATE_WORK)/reset.log && ! grep -q "GATE RESET FAILED" $(GATE_WORK)/reset.log

gate-smoke:
	@test -n "$${FLOW_HOME:-}" || { echo "gate-smoke: FLOW_HOME is not set"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "gate-smoke: no netlist $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(GATE_WORK)/smoke
	@rm -f $(GATE_WORK)/smoke.log $(GATE_WORK)/smoke/Vtb_top
	@start=$$(date +%s); \
	PDC_GATE_LIBS="$(GATE_LIBS)" PDC_GATE_MACRO=$(MACRO_F) PDC_GATE_NETLIST=$(GATE_NETLIST) \
	  PDC_GATE_TOP=$(GATE_UNIT) PDC_GATE_OUT=$(GATE_WORK)/flat.v \
	  PDC_GATE_RENAME=$(if $(filter pdc_top,$(GATE_UNIT)),,$(GATE_UNIT)_gate) \
	  yosys -q -l $(GATE_WORK)/flatten.log -c dv/gate/flatten.tcl > /dev/null 2>&1 || \
	  { echo "gate-smoke: flattening failed, see $(GATE_WORK)/flatten.log"; exit 1; }; \
	if [ "$(GATE_UNIT)" != pdc_top ]; then \
	  python3 dv/gate/gate_bench.py wrapper $(GATE_UNIT) $(GATE_NETLIST) $(GATE_WORK)/wrapper.v \
	    --rtl rtl/$(GATE_UNIT).v; \
	fi; \
	echo "gate-smoke: $(GATE_UNIT) $(GATE_STAGE) netlist flattened in $$(( $$(date +%s) - start )) s"; \
	start=$$(date +%s); \
	verilator --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style -fno-dfg \
	  --x-initial unique --x-assign unique --output-split 20000 --output-split-cfuncs 2000 \
	  +incdir+rtl/include +incdir+dv/common +incdir+dv/top +define+PDC_GATE_NETLIST \
	  --top-module tb_top \
	  -Mdir $(GATE_WORK)/smoke -CFLAGS $(GATE_CFLAGS) \
	  $(MACRO_F) $(GATE_WORK)/flat.v $(GATE_BENCH) > $(GATE_WORK)/smoke.build.log 2>&1 || \
	  { echo "gate-smoke: verilator failed, see $(GATE_WORK)/smoke.build.log"; exit 1; }; \
	echo "gate-smoke: verilated in $$(( $$(date +%s) - start )) s"; start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(GATE_WORK)/smoke -f Vtb_top.mk -j $(or $(PDC_JOBS),3) \
	  >> $(GATE_WORK)/smoke.build.log 2>&1 || \
	  { echo "gate-smoke: C++ build failed, see $(GATE_WORK)/smoke.build.log"; exit 1; }; \
	echo "gate-smoke: compiled in $$(( $$(date +%s) - start )) s"; start=$$(date +%s); \
	$(GATE_WORK)/smoke/Vtb_top +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) \
	  +seed=$(GATE_SEED) +test=$(GATE_TEST) > $(GATE_WORK)/smoke.log 2>&1 || true; \
	echo "gate-smoke: $(GATE_TEST) ran in $$(( $$(date +%s) - start )) s, log in $(GATE_WORK)/smoke.log"; \
	tail -3 $(GATE_WORK)/smoke.log; \
	grep -q "TEST PASSED" $(GATE_WORK)/smoke.log && \
	  ! grep -q "TEST FAILED\|%Error\|Assertion failed" $(GATE_WORK)/smoke.log

clean:
	rm -rf build
