# ORFS design configuration of one Montuno-TM unit, platform ihp-sg13g2.
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/config.mk UNIT=mtm_gate SIZE=large
# UNIT  the unit laid out alone (mtm_gate_timebase, mtm_gate, mtm_ingress, mtm_egress,
#       mtm_regs, mtm_pool, mtm_reserve, mtm_bankarray)
# SIZE  large (the product's default build) or small (+define+MTM_BUILD_SMALL)
# FLOW_VARIANT base for the first attempt, try2 for the second (settings below)
# `make pnr` (syn/pnr/pnr.mk) sets WORK_HOME to a folder outside the repository.

UNIT ?= mtm_gate_timebase
SIZE ?= $(if $(filter mtm_regs mtm_pool mtm_reserve mtm_bankarray,$(UNIT)),small,large)
export UNIT SIZE

MTM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
MTM_PNR := $(MTM_ROOT)/syn/pnr
PDK_ROOT ?= /opt/pdk
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_$(SIZE)
export PLATFORM = ihp-sg13g2

# sources: the file list of the large build (the small one only adds its define)
export VERILOG_FILES = $(addprefix $(MTM_ROOT)/,$(shell grep -v '^[+-]' $(MTM_ROOT)/rtl/mtm_large.f))
export VERILOG_INCLUDE_DIRS = $(MTM_ROOT)/rtl
ifeq ($(SIZE),small)
  export VERILOG_DEFINES = -DMTM_BUILD_SMALL
else ifneq ($(SIZE),large)
  $(error SIZE must be large or small, not $(SIZE))
endif
# the instance laid out stands for port 0 of the build
ifneq ($(filter mtm_gate mtm_egress,$(UNIT)),)
  export VERILOG_TOP_PARAMS = Port 0
endif
export SDC_FILE = $(MTM_ROOT)/syn/mtm_top.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export CORNERS = slow fast

# the kit macros that rtl/mtm_sram_sp.sv and rtl/mtm_sram_2p.sv select
SRAM_MACROS = RM_IHPSG13_1P_512x32_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_64x32_c2
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)

export PDN_TCL = $(MTM_PNR)/pdn.tcl
# per-corner slacks, routed nets, cells and area for syn/pnr/report.py
export POST_FINAL_REPORT_TCL = $(MTM_PNR)/final_checks.tcl
export HOLD_SLACK_MARGIN ?= 0.2
export NUM_CORES ?= 3
export CORE_MARGIN ?= 20
export MACRO_PLACE_HALO ?= 40 40
export TNS_END_PERCENT ?= 100

# second attempt of a unit that did not close: a sparser core and placement, and setup
# repair that aims 0.3 ns above zero. A unit whose global route stops on DRT-9419 after a
# far-missed clock is run again with SKIP_INCREMENTAL_REPAIR=1 on the make command line.
ifeq ($(FLOW_VARIANT),try2)
  export CORE_UTILIZATION ?= 30
  export PLACE_DENSITY ?= 0.50
  export SETUP_SLACK_MARGIN ?= 0.3
endif

# floorplan: the core is sized from the cell and macro area, and the flow places the macros
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# The small build's pool keeps its 256 x 32 descriptor words in flops: rtl/mtm_sram_2p.sv
# selects a kit macro for 1024, 512 and 64 words only. The flow's limit is raised for it so
# that the small pool is laid out as the small build has it.
ifeq ($(UNIT)-$(SIZE),mtm_pool-small)
  export SYNTH_MEMORY_MAX_BITS = 8192
endif

