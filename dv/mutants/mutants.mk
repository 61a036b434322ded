MUTANTS_DIR ?= $(abspath $(BUILD_DIR))/mutants
MUTANTS_JOBS ?= 2

.PHONY: mutants

# every mutant of dv/mutants/table.tsv must be killed by its test, proved equivalent (eqy, sby) or
# waived, so a survivor, a build error or a time-out fails the target

# The mutants start from the unit builds of the test runner. With test also a goal, the runner
# of make test takes them on, so both share one build of each unit and one pool of cores.
ifneq ($(and $(filter test,$(MAKECMDGOALS)),$(filter mutants,$(MAKECMDGOALS))),)
TEST_MUTANTS := --mutants $(MUTANTS_DIR) $(if $(MUTANTS_PENDING),--mutants-pending $(MUTANTS_PENDING))
mutants: test
	@:
else
mutants:
	@mkdir -p $(MUTANTS_DIR)
	python3 dv/mutants/run.py $(MUTANTS_DIR) --jobs $(MUTANTS_JOBS) --build-dir $(BUILD_DIR)/test \
	  $(if $(MUTANTS_TIMEOUT),--timeout $(MUTANTS_TIMEOUT))
endif
