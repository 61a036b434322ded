FORMAL_DIR ?= $(abspath $(BUILD_DIR))/formal
# every task in both configurations, in the order of their measured CPU time, the longest first
FORMAL_TASKS := words_bmc_ring1 reach_far_ring1 reach_far segs_bmc words_bmc segs_bmc_ring1 \
  value_bmc_ring1 reach_near_ring1 grant_bmc_ring1 value_bmc ring_bmc_ring1 grant_bmc reach_near \
  order_bmc_ring1 banks_pdr_ring1 order_bmc own_ind_ring1 ring_bmc lend_ring1 own_ind banks_pdr
# outside CI: the words, value, order and segment rules to depth 24, through a continuation and a
# return, and the covers without skipped steps, which give the first step of each event
FORMAL_DEEP := words_deep words_deep_ring1 value_deep value_deep_ring1 order_deep \
  order_deep_ring1 segs_deep segs_deep_ring1 reach_ring1 reach

.PHONY: formal formal-deep formal-faults checker-faults \
  $(addprefix formal-,$(FORMAL_TASKS) $(FORMAL_DEEP))

# every task must pass, so a failed or undecided proof fails the target; make -j2 formal runs
# two tasks at a time, and the summary gives each task's result and CPU seconds
define formal_summary
@cd $(FORMAL_DIR) && for task in $(1); do \
  printf '%-18s %s\n' $$task "$$(cat $$task.result)"; done; \
  awk '{ for (i = 1; i < NF; i++) if ($$i == "cpu") cpu += $$(i + 1) } END { printf "$@: %d tasks, cpu %.0f s\n", NR, cpu }' \
  $(addsuffix .result,$(1))
endef

formal: $(addprefix formal-,$(FORMAL_TASKS))
	$(call formal_summary,$(FORMAL_TASKS))

formal-deep: $(addprefix formal-,$(FORMAL_DEEP))
	$(call formal_summary,$(FORMAL_DEEP))

# bash's time counts the CPU of sby and of every solver it waits for
$(addprefix formal-,$(FORMAL_TASKS) $(FORMAL_DEEP)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/$*.result
	@cd dv/formal && TIMEFORMAT='%R %U %S'; \
	  { time TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/$* mtm_formal.sby $* \
	  > $(FORMAL_DIR)/$*.log 2>&1; } 2> $(FORMAL_DIR)/$*.time; rc=$$?; \
	  [ -s $(FORMAL_DIR)/$*.time ] || rc=1; \
	  status=$$(grep -ho "DONE (.*)" $(FORMAL_DIR)/$*.log | tail -n 1); \
	  read wall user sys < $(FORMAL_DIR)/$*.time; \
	  echo "$${status:-no result} cpu $$(awk "BEGIN { print $$user + $$sys }") s wall $$wall s" \
	  > $(FORMAL_DIR)/$*.result; \
	  echo "$*: $$(cat $(FORMAL_DIR)/$*.result)"; exit $$rc

# each one-line fault of dv/formal/faults.txt must make its proof fail, outside CI
formal-faults:
	@mkdir -p $(FORMAL_DIR)
	TMPDIR=/tmp python3 dv/formal/run_faults.py $(FORMAL_DIR)

# each one-line fault of dv/formal/checker_faults.txt must fire its checker assertion in a
# top-level test, outside CI. One build holds every row behind a select, CHECKER_SEPARATE=1
# builds a copy per row instead. CHECKER_COMMIT takes the RTL and testbench from a commit,
# CHECKER_FAULTS names the rows to run in that order, CHECKER_JOBS sets the compile jobs and
# CHECKER_PARALLEL the runs at once.
checker-faults:
	@mkdir -p $(FORMAL_DIR)
	python3 dv/formal/run_faults.py --checker --jobs $(or $(CHECKER_JOBS),2) \
	  --parallel $(or $(CHECKER_PARALLEL),1) $(if $(CHECKER_SEPARATE),--separate) \
	  $(if $(CHECKER_COMMIT),--commit $(CHECKER_COMMIT)) $(FORMAL_DIR)/checker $(CHECKER_FAULTS)
