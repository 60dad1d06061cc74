# =============================================================================
# formal.mk : SymbiYosys proofs and broken-copy checks
# =============================================================================
.PHONY: formal formal-broken formal-twins

formal:
	dv/formal/run.sh prove

formal-broken:
	dv/formal/run.sh broken

formal-twins:
	dv/formal/run.sh twins
