# Formal proofs

FORMAL_JOBS ?= 2
FORMAL_LIMIT ?= 600
FORMAL_FAULTS ?= plc cursor gaps merge appends map fifo brx

.PHONY: formal formal-faults

# Prove the properties of dv/formal at the reduced sizes and reach the placement covers
formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_LIMIT=$(FORMAL_LIMIT) dv/formal/run.sh proofs

# Show that each planted fault makes its proof fail
formal-faults:
	@FORMAL_FAULTS="$(FORMAL_FAULTS)" FORMAL_LIMIT=$(FORMAL_LIMIT) dv/formal/run.sh faults
