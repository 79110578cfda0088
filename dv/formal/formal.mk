# Formal proofs

FORMAL_JOBS ?= 2
# Give each proof 30 minutes of wall time, because the merge proof needs 206 s of processor
# time and took 969 s of wall time on a machine shared with other builds.
FORMAL_LIMIT ?= 1800
FORMAL_FAULTS ?= plc cursor gaps merge appends reserve map fifo bundle brx

.PHONY: formal formal-faults

# Prove the properties of dv/formal at the reduced sizes and reach the placement covers
formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_LIMIT=$(FORMAL_LIMIT) dv/formal/run.sh proofs

# Show that each planted fault makes its proof fail
formal-faults:
	@FORMAL_FAULTS="$(FORMAL_FAULTS)" FORMAL_LIMIT=$(FORMAL_LIMIT) dv/formal/run.sh faults
