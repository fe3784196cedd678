# ORFS configuration of pdc_top on ASAP7, paths from the project root

PDC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM         = asap7
export DESIGN_NAME     ?= pdc_top
export DESIGN_NICKNAME  = pdc

export VERILOG_FILES        = $(addprefix $(PDC_ROOT)/,$(shell cat $(PDC_ROOT)/rtl/pdc_top.f))
export VERILOG_INCLUDE_DIRS = $(PDC_ROOT)/rtl/include
export VERILOG_DEFINES      = -D PDC_ASAP7_MACROS -D SYNTHESIS
export SDC_FILE             = $(PDC_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# Yosys SHARE is switched off. On the flattened scheduler it pairs up some 240 shift cells
# (the bank and class decodes of pdc_sched_pick and pdc_sched) and runs a SAT check on each
# pair, which takes hours per channel. Sharing would also put a mux in front of the shared
# operator, which costs depth we do not have at 2.133 ns.
export SYNTH_ARGS         = -noabc -noshare

# Whole pdc_top, hierarchical
# slang makes one module per instance, so the whole top is read by the Yosys Verilog frontend
# instead, which makes one module per parameter set and lets the two channels share one
# pdc_channel. The channel and port modules are kept and everything else is flattened into them.
# We keep them by name and not with SYNTH_HIERARCHICAL, because the flow runs the first pass of
# a hierarchical synthesis without SYNTH_ARGS. Each port of pdc_port_rd is listed under the name
# that Yosys derives from its PORT parameter.
ifeq ($(DESIGN_NAME),pdc_top)
export SYNTH_HDL_FRONTEND =
export SYNTH_KEEP_MODULES = pdc_channel pdc_port_wr \
  $(foreach port,00 01 10 11,{$$paramod\pdc_port_rd\PORT=s32'000000000000000000000000000000$(port)})
endif

# corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# register-file macros behind pdc_ram_1r1w
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# no adder map
export ADDER_MAP_FILE :=

# Floorplan and placement. pdc_addr_map, pdc_freq_chg, pdc_qos, pdc_power, pdc_refresh,
# pdc_sched_mode, pdc_maint and pdc_sched_issue have 1,300 to 3,400 pins and few cells, and
# pdc_admit and pdc_rd_queue have 5,000 to 6,300 pins, so a core sized by utilization leaves
# too little edge for the pins, and their die is sized by the pins instead. pdc_sched_summary
# is a set of wide reductions over every queue entry, with four pins to a cell on average, and
# routes only with its cells spread over a larger core.
ifneq ($(filter $(DESIGN_NAME),pdc_addr_map pdc_freq_chg pdc_qos pdc_power pdc_refresh \
                            pdc_sched_mode),)
export DIE_AREA  = 0 0 45 45
export CORE_AREA = 1.08 1.08 43.92 43.92
else ifeq ($(DESIGN_NAME),pdc_maint)
export DIE_AREA  = 0 0 50 50
export CORE_AREA = 1.08 1.08 48.92 48.92
else ifeq ($(DESIGN_NAME),pdc_sched_issue)
export DIE_AREA  = 0 0 90 90
export CORE_AREA = 1.08 1.08 88.92 88.92
else ifeq ($(DESIGN_NAME),pdc_admit)
export DIE_AREA  = 0 0 125 125
export CORE_AREA = 1.08 1.08 123.92 123.92
else ifeq ($(DESIGN_NAME),pdc_rd_queue)
export DIE_AREA  = 0 0 155 155
export CORE_AREA = 1.08 1.08 153.92 153.92
else ifeq ($(DESIGN_NAME),pdc_sched_summary)
export CORE_UTILIZATION ?= 25
export PLACE_DENSITY    ?= 0.35
else
export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.60

# Hold is repaired after clock tree synthesis and again after global route, against both
# corners. We ask for 5 ps over zero because the repair sees global-route parasitics and the
# signed-off figure comes from the extracted ones.
export HOLD_SLACK_MARGIN = 5
