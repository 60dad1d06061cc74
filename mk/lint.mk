# =============================================================================
# lint.mk : Verilator and slang lint, Yosys elaboration checks
# =============================================================================
LINT_TOP := vgm_lsr_top

.PHONY: lint lint-verilator lint-slang
lint: lint-verilator lint-slang
	@echo "lint: clean"

lint-verilator:
	$(VERILATOR) --lint-only -Wall rtl/vgm_lint.vlt -f $(RTL_F) $(CHECKERS) \
	  --top-module $(LINT_TOP) --assert

lint-slang:
	slang --top $(LINT_TOP) -f $(RTL_F) $(CHECKERS) --error-limit=50

elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/scripts/elab.ys
	@echo "elab: no latch, combinational loop, undriven or multiply driven net"
