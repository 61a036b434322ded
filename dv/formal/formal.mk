FORMAL_DIR ?= $(abspath $(BUILD_DIR))/formal
# every task in both configurations, the longest first
FORMAL_BASE := reach grant_bmc segs_bmc words_bmc own_bmc value_bmc banks_pdr order_bmc ring_bmc
FORMAL_TASKS := $(foreach task,$(FORMAL_BASE),$(task) $(task)_ring1)

.PHONY: formal formal-faults checker-faults $(addprefix formal-,$(FORMAL_TASKS))

# every task must pass, so a failed or undecided proof fails the target
formal: $(addprefix formal-,$(FORMAL_TASKS))

$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@cd dv/formal && TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/$* mtm_formal.sby $* \
	  > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	  grep -h "summary\|DONE" $(FORMAL_DIR)/$*.log | tail -n 1; exit $$rc

# each one-line fault of dv/formal/faults.txt must make its proof fail, outside CI
formal-faults:
	@mkdir -p $(FORMAL_DIR)
	TMPDIR=/tmp python3 dv/formal/run_faults.py $(FORMAL_DIR)

# each one-line fault of dv/formal/checker_faults.txt must fire its checker assertion in a
# top-level test, outside CI (CHECKER_COMMIT takes the RTL and testbench from a commit,
# CHECKER_FAULTS names the rows to run in that order, CHECKER_JOBS sets the compile jobs and
# CHECKER_PARALLEL the rows built at once)
checker-faults:
	@mkdir -p $(FORMAL_DIR)
	python3 dv/formal/run_faults.py --checker --jobs $(or $(CHECKER_JOBS),2) \
	  --parallel $(or $(CHECKER_PARALLEL),1) \
	  $(if $(CHECKER_COMMIT),--commit $(CHECKER_COMMIT)) $(FORMAL_DIR)/checker $(CHECKER_FAULTS)
