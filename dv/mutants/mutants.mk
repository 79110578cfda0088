# Mutation testing

MUTANT_TABLE ?= dv/mutants/mutants.tsv
# Allow 40 minutes for one bench build, because the builds share the machine and a build
# cut off by the limit fails the target
MUTANT_BUILD_LIMIT ?= 2400
MUTANT_RUN_LIMIT ?= 60
MUTANT_RUN_FACTOR ?= 5

.PHONY: mutants

# Run every mutant of the table against its unit test, one bench build each
mutants:
	@BUILD_DIR=$(BUILD_DIR) MUTANT_BUILD_LIMIT=$(MUTANT_BUILD_LIMIT) MUTANT_RUN_LIMIT=$(MUTANT_RUN_LIMIT) \
		MUTANT_RUN_FACTOR=$(MUTANT_RUN_FACTOR) dv/mutants/run.sh $(MUTANT_TABLE)
