# Mutation testing

MUTANT_TABLE ?= dv/mutants/mutants.tsv
# Allow 40 minutes for one bench build, because the builds share the machine and a build
# cut off by the limit fails the target
MUTANT_BUILD_LIMIT ?= 2400
# Stop a mutant's bench at three times the simulated time of its baseline, which the bench
# watchdog counts as a kill. The wall-clock limit of ten times the baseline run, at least two
# minutes, only catches a simulator that stops advancing time, and fails the row.
MUTANT_CYCLE_FACTOR ?= 3
MUTANT_RUN_LIMIT ?= 120
MUTANT_RUN_FACTOR ?= 10

.PHONY: mutants

# Run every mutant of the table against its unit test, one bench build each
mutants:
	@BUILD_DIR=$(BUILD_DIR) MUTANT_BUILD_LIMIT=$(MUTANT_BUILD_LIMIT) MUTANT_RUN_LIMIT=$(MUTANT_RUN_LIMIT) \
		MUTANT_RUN_FACTOR=$(MUTANT_RUN_FACTOR) MUTANT_CYCLE_FACTOR=$(MUTANT_CYCLE_FACTOR) \
		dv/mutants/run.sh $(MUTANT_TABLE)
