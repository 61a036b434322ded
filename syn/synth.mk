SYN_DIR ?= $(BUILD_DIR)/syn
SYN_CELL_LIB = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYN_PERIOD_PS = 15625
SYN_SDC = syn/mtm_top.sdc
SYN_ENV = TMPDIR=/tmp CELL_LIB=$(SYN_CELL_LIB) SRAM_LIB=$(SRAM_LIB) PERIOD_PS=$(SYN_PERIOD_PS) SDC_FILE=$(SYN_SDC)

# unit tops, each elaborated from the large file list
SYN_UNITS = mtm_bankarray mtm_ingress mtm_egress mtm_regs mtm_gate mtm_gate_timebase
SYN_UNITS += $(if $(wildcard rtl/mtm_reserve.sv),mtm_reserve)
SYN_UNIT_SRC = $(filter-out rtl/mtm_top.sv,$(shell grep -v '^+' $(RTL_LARGE)))
SYN_SRC_mtm_top = -f $(RTL_LARGE)

# one top: yosys, then OpenSTA, with wall time in seconds
define syn_run
	rm -rf $(SYN_DIR)/$(1) && mkdir -p $(SYN_DIR)/$(1)
	start=$$(date +%s) && \
	$(SYN_ENV) yosys -q -l $(SYN_DIR)/$(1)/synth.log -c syn/synth.tcl -- $(1) $(SYN_DIR)/$(1) $(or $(SYN_SRC_$(1)),$(SYN_UNIT_SRC)) && \
	echo "synth $$(( $$(date +%s) - start ))" > $(SYN_DIR)/$(1)/runtime.txt
	start=$$(date +%s) && \
	$(SYN_ENV) TOP=$(1) OUT_DIR=$(SYN_DIR)/$(1) sta -no_splash -exit syn/sta.tcl > $(SYN_DIR)/$(1)/sta.log 2>&1 && \
	echo "sta $$(( $$(date +%s) - start ))" >> $(SYN_DIR)/$(1)/runtime.txt
endef

.PHONY: synth synth-units

synth:
	$(call syn_run,mtm_top)
	python3 syn/report.py --sram-lib $(SRAM_LIB) --out $(SYN_DIR)/summary.txt $(SYN_DIR)/mtm_top

synth-units: $(addprefix synth-,$(SYN_UNITS))
	python3 syn/report.py --sram-lib $(SRAM_LIB) --out $(SYN_DIR)/summary_units.txt \
	  $(addprefix $(SYN_DIR)/,$(SYN_UNITS))

synth-mtm_%:
	$(call syn_run,mtm_$*)
