SYN_DIR ?= $(BUILD_DIR)/syn
SYN_JOBS ?= 3
SYN_CACHE ?= $(BUILD_DIR)/syn_cache
SYN_CELL_LIB = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYN_CELL_LIB_FAST = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
SYN_PERIOD_PS = 15625
# Each unit is mapped alone, with its inputs arriving at the clock edge and its outputs due at
# the next one, so abc is given 70% of the period to leave room for the logic of the units on
# either side of a path that crosses units.
SYN_MAP_PS = 10938
SYN_SDC = syn/mtm_top.sdc
SYN_ENV = TMPDIR=/tmp CELL_LIB=$(SYN_CELL_LIB) CELL_LIB_FAST=$(SYN_CELL_LIB_FAST) SRAM_LIB=$(SRAM_LIB) PERIOD_PS=$(SYN_PERIOD_PS) MAP_PS=$(SYN_MAP_PS) \
  SDC_FILE=$(SYN_SDC) SYN_READ=$(SYN_DIR)/read/read.il

.PHONY: synth

# The large build is read once, every distinct unit instance below the top is mapped by its
# own yosys run (SYN_JOBS at a time), and the glue of the top joins the unit netlists. An
# unchanged unit is taken from SYN_CACHE.
synth:
	rm -rf $(SYN_DIR) && mkdir -p $(SYN_DIR)/read $(SYN_DIR)/units $(SYN_DIR)/mtm_top
	start=$$(date +%s) && \
	$(SYN_ENV) yosys -q -l $(SYN_DIR)/read/synth.log -c syn/synth_read.tcl -- \
	  $(SYN_DIR)/read $(RTL_LARGE) && \
	$(SYN_ENV) python3 syn/synth_units.py --rtlil $(SYN_DIR)/read/read.il --script syn/synth.tcl \
	  --jobs $(SYN_JOBS) --out $(SYN_DIR)/units --cache $(SYN_CACHE) \
	  --sources $(RTL_LARGE) && \
	$(SYN_ENV) yosys -q -l $(SYN_DIR)/mtm_top/synth.log -c syn/synth_join.tcl -- $(SYN_DIR)/mtm_top \
	  $(SYN_DIR)/units/units.txt $(SYN_DIR)/units/netlists.txt && \
	echo "synth $$(( $$(date +%s) - start ))" > $(SYN_DIR)/mtm_top/runtime.txt
	$(MAKE) --no-print-directory synth-sta

# timing and the report again from the last netlist, after a change of constraints: the whole
# build, then each distinct unit alone against the port budgets
.PHONY: synth-sta
synth-sta:
	start=$$(date +%s) && \
	$(SYN_ENV) TOP=mtm_top OUT_DIR=$(SYN_DIR)/mtm_top sta -no_splash -exit syn/sta.tcl \
	  > $(SYN_DIR)/mtm_top/sta.log 2>&1 && \
	$(SYN_ENV) python3 syn/sta_units.py --units $(SYN_DIR)/units --script syn/sta_unit.tcl \
	  --jobs $(SYN_JOBS) && \
	sed -i '/^sta /d' $(SYN_DIR)/mtm_top/runtime.txt && \
	echo "sta $$(( $$(date +%s) - start ))" >> $(SYN_DIR)/mtm_top/runtime.txt
	python3 syn/report.py --sram-lib $(SRAM_LIB) --out $(SYN_DIR)/summary.txt \
	  --units $(SYN_DIR)/units --period-ps $(SYN_PERIOD_PS) $(SYN_DIR)/mtm_top

# cells of one gate instance of the large build by sub-unit, outside CI
.PHONY: synth-gate
synth-gate:
	rm -rf $(SYN_DIR)/gate && mkdir -p $(SYN_DIR)/gate
	$(SYN_ENV) yosys -q -l $(SYN_DIR)/gate/synth.log -c syn/gate_cells.tcl -- $(SYN_DIR)/gate rtl 5
	python3 syn/gate_cells.py $(SYN_DIR)/gate/stat.txt
