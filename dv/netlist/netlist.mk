# make netlist-test: the synthesized small build in simulation, outside CI
#   netlist-synth   the small build mapped to IHP SG13G2 cells and SRAM macros by the scripts
#                   of make synth (syn/), in $(NETLIST_DIR)/syn/mtm_top/mtm_top.v
#   netlist-xcheck  Icarus, the kit's cell models (-gno-specify), dv/netlist/sram_models.v,
#                   every flop and RAM starting from X: dv/netlist/tb_xcheck.v checks that every
#                   control output is known after reset
#   netlist-smoke   Verilator, the top-level testbench (dv/tb) +test=smoke against the netlist
#                   with the cells written as logic from their Liberty functions
# Both runs take the netlist of netlist-synth.

NETLIST_DIR ?= $(BUILD_DIR)/netlist
NETLIST_SYN := $(NETLIST_DIR)/syn
NETLIST_JOBS ?= 2
NETLIST_V := $(NETLIST_SYN)/mtm_top/mtm_top.v
CELL_VERILOG := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
NETLIST_ENV = TMPDIR=/tmp CELL_LIB=$(SYN_CELL_LIB) SRAM_LIB=$(SRAM_LIB) PERIOD_PS=$(SYN_PERIOD_PS) MAP_PS=$(SYN_MAP_PS) \
  SYN_READ=$(NETLIST_SYN)/read/read.il
NETLIST_VERILATOR := verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint \
  -Wno-style --x-initial unique --x-assign unique -O2 -fno-gate --output-split 20000 -Irtl -Idv/tb \
  -Idv/tb/gate

.PHONY: netlist-test netlist-synth netlist-xcheck netlist-smoke

netlist-test: netlist-xcheck netlist-smoke

netlist-synth: $(NETLIST_V)

$(NETLIST_V): $(shell grep -v '^[+-]' $(RTL_LARGE)) $(RTL_SMALL) syn/synth_read.tcl syn/synth.tcl \
  syn/map.tcl syn/synth_join.tcl syn/synth_units.py
	rm -rf $(NETLIST_SYN) && mkdir -p $(NETLIST_SYN)/read $(NETLIST_SYN)/units $(NETLIST_SYN)/mtm_top
	$(NETLIST_ENV) yosys -q -l $(NETLIST_SYN)/read/synth.log -c syn/synth_read.tcl -- \
	  $(NETLIST_SYN)/read $(RTL_SMALL)
	$(NETLIST_ENV) python3 syn/synth_units.py --rtlil $(NETLIST_SYN)/read/read.il \
	  --script syn/synth.tcl --jobs $(NETLIST_JOBS) --out $(NETLIST_SYN)/units
	$(NETLIST_ENV) yosys -q -l $(NETLIST_SYN)/mtm_top/synth.log -c syn/synth_join.tcl -- \
	  $(NETLIST_SYN)/mtm_top $(NETLIST_SYN)/units/units.txt $(NETLIST_SYN)/units/netlists.txt

# Icarus: netlist, cell models and RAM models, from X
netlist-xcheck: $(NETLIST_V)
	mkdir -p $(NETLIST_DIR)/xcheck
	python3 dv/netlist/ports.py $(NETLIST_V) $(NETLIST_DIR)/xcheck/xcheck_ports.vh
	iverilog -g2012 -gno-specify -I$(NETLIST_DIR)/xcheck -o $(NETLIST_DIR)/xcheck/sim.vvp \
	  -s tb_xcheck dv/netlist/tb_xcheck.v dv/netlist/sram_models.v \
	  $(CELL_VERILOG)/sg13g2_udp.v $(CELL_VERILOG)/sg13g2_stdcell.v $(NETLIST_V) \
	  > $(NETLIST_DIR)/xcheck/build.log 2>&1 \
	  || { tail -20 $(NETLIST_DIR)/xcheck/build.log; exit 1; }
	vvp -n $(NETLIST_DIR)/xcheck/sim.vvp | tee $(NETLIST_DIR)/xcheck/run.log
	grep -q '^PASS' $(NETLIST_DIR)/xcheck/run.log

# Verilator: the netlist with the cells written as logic from their Liberty functions
$(NETLIST_DIR)/smoke/cells_logic.v: dv/netlist/logic.tcl
	mkdir -p $(NETLIST_DIR)/smoke
	$(NETLIST_ENV) OUT=$@ yosys -q -l $(NETLIST_DIR)/smoke/logic.log -c dv/netlist/logic.tcl

netlist-smoke: $(NETLIST_V) $(NETLIST_DIR)/smoke/cells_logic.v
	rm -rf $(NETLIST_DIR)/smoke/obj
	$(NETLIST_VERILATOR) -DMTM_BUILD_SMALL -Mdir $(NETLIST_DIR)/smoke/obj --top-module tb_top \
	  rtl/mtm_pkg.sv rtl/mtm_gate_pkg.sv dv/tb/mtm_tb_pkg.sv dv/tb/gate/mtm_tb_gate_pkg.sv \
	  dv/tb/tb_top.sv dv/netlist/sram_models.v $(NETLIST_DIR)/smoke/cells_logic.v $(NETLIST_V) \
	  > $(NETLIST_DIR)/smoke/verilate.log 2>&1 || { tail -20 $(NETLIST_DIR)/smoke/verilate.log; exit 1; }
	$(MAKE) -C $(NETLIST_DIR)/smoke/obj -f Vtb_top.mk -j$(NETLIST_JOBS) OPT_FAST=-O1 OPT_SLOW=-O0 \
	  > $(NETLIST_DIR)/smoke/compile.log 2>&1 || { tail -20 $(NETLIST_DIR)/smoke/compile.log; exit 1; }
	$(NETLIST_DIR)/smoke/obj/Vtb_top +verilator+rand+reset+2 +test=smoke \
	  | tee $(NETLIST_DIR)/smoke/run.log
	! grep -q 'ERROR\|%Error\|FAIL' $(NETLIST_DIR)/smoke/run.log
