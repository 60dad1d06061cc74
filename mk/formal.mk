# =============================================================================
# formal.mk : SymbiYosys proofs and broken-copy checks
# =============================================================================
.PHONY: formal formal-broken

formal:
	dv/formal/run.sh prove

formal-broken:
	dv/formal/run.sh broken
