# =============================================================================
# mutants.mk : deliberate test bugs run against each unit's own test
# =============================================================================
# Units whose share of the mutant table runs in CI. A unit joins in the
# landing where its own tests first pass.
MUTANT_UNITS ?= timing pose axi_rd mesh_fetch coord_gen texel_cache filter \
                line_buffer slice_enc packer regs

mutants:
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then \
	  echo "mutants: no unit enabled"; exit 1; fi
	BUILD=$(BUILD) dv/mutants/run.sh $(MUTANT_UNITS)

# Rows whose line moved or is gone, without building
.PHONY: mutants-check
mutants-check:
	dv/mutants/run.sh --check $(MUTANT_UNITS)
