MUTANTS_DIR ?= $(abspath $(BUILD_DIR))/mutants
MUTANTS_JOBS ?= 2

.PHONY: mutants

# every mutant of dv/mutants/table.tsv must be killed by its test, proved equivalent by eqy or
# waived, so a survivor, a build error or a time-out fails the target
mutants:
	@mkdir -p $(MUTANTS_DIR)
	python3 dv/mutants/run.py $(MUTANTS_DIR) --jobs $(MUTANTS_JOBS)
