# Mutation testing

MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_BUILD_LIMIT ?= 900
MUTANT_RUN_LIMIT ?= 300

.PHONY: mutants

# Run every mutant of the table against its unit test, four at a time
mutants:
	@BUILD_DIR=$(BUILD_DIR) MUTANT_BUILD_LIMIT=$(MUTANT_BUILD_LIMIT) MUTANT_RUN_LIMIT=$(MUTANT_RUN_LIMIT) \
		dv/mutants/run.sh $(MUTANT_TABLE)
