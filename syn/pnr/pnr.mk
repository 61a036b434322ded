# make pnr: the stock OpenROAD flow on each unit (syn/pnr/config.mk, syn/mtm_top.sdc), outside CI
#   make pnr UNIT=mtm_gate            one unit (SIZE and FLOW_VARIANT as in config.mk)
#   make pnr                          every unit in turn, then the report of all
#   make pnr-report [UNIT=...]        the figures of finished runs (syn/pnr/report.py)
#   make pnr-final UNIT=...           the flow's final report step again on a routed unit, with
#                                     syn/pnr/final_checks.tcl, then its figures
# Layouts, logs and reports go to PNR_RUNS/<unit>, a folder outside the repository.
# make pnr reports the variant it ran (base unless FLOW_VARIANT is given) and fails when a unit
# is not closed or a report is missing. make pnr-report does the same for every variant found,
# or for FLOW_VARIANT alone.

FLOW_HOME ?= /opt/orfs/flow
PNR_RUNS ?= $(abspath $(CURDIR)/../pnr_runs)
PNR_UNITS := mtm_gate_timebase mtm_gate mtm_ingress mtm_egress mtm_regs mtm_pool mtm_reserve \
  mtm_bankarray
PNR_CONFIG := $(abspath syn/pnr/config.mk)
PNR_VARIANT = --variant $(or $(FLOW_VARIANT),base)
PNR_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
  FLOW_HOME=$(FLOW_HOME)

.PHONY: pnr pnr-unit pnr-report pnr-final

ifeq ($(UNIT),)
# Every unit runs, a failed one does not stop the next, and the report names the misses.
pnr:
	status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; \
	python3 syn/pnr/report.py --runs $(PNR_RUNS) $(PNR_VARIANT) $(PNR_UNITS) && exit $$status
else
pnr: pnr-unit
	python3 syn/pnr/report.py --runs $(PNR_RUNS) $(PNR_VARIANT) $(UNIT)
endif

pnr-unit:
	mkdir -p $(PNR_RUNS)/$(UNIT)
	cd $(PNR_RUNS)/$(UNIT) && env -u MAKEFLAGS -u MFLAGS $(PNR_MAKE) UNIT=$(UNIT) \
	  $(if $(SIZE),SIZE=$(SIZE)) $(if $(FLOW_VARIANT),FLOW_VARIANT=$(FLOW_VARIANT)) \
	  WORK_HOME=$(PNR_RUNS)/$(UNIT) > $(PNR_RUNS)/$(UNIT)/flow$(if $(FLOW_VARIANT),_$(FLOW_VARIANT)).log 2>&1

pnr-report:
	python3 syn/pnr/report.py --runs $(PNR_RUNS) $(if $(FLOW_VARIANT),--variant $(FLOW_VARIANT)) $(UNIT)

pnr-final:
	cd $(PNR_RUNS)/$(UNIT) && env -u MAKEFLAGS -u MFLAGS $(PNR_MAKE) UNIT=$(UNIT) \
	  $(if $(SIZE),SIZE=$(SIZE)) $(if $(FLOW_VARIANT),FLOW_VARIANT=$(FLOW_VARIANT)) \
	  WORK_HOME=$(PNR_RUNS)/$(UNIT) do-6_report > $(PNR_RUNS)/$(UNIT)/final$(if $(FLOW_VARIANT),_$(FLOW_VARIANT)).log 2>&1
	python3 syn/pnr/report.py --runs $(PNR_RUNS) $(if $(FLOW_VARIANT),--variant $(FLOW_VARIANT)) $(UNIT)
