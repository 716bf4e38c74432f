# MUTANTS
# Units whose rows run in CI, each added in the landing where its own tests first pass
MUTANT_UNITS := prim csr dma ratedm qpp llrmem siso stop sched esd enc
# Rows at once: the job count of make -jN when one is given, otherwise eight
MUTANT_JOBS ?= $(or $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),8)

TESTS += test-mutants

.PHONY: test-mutants

# The unit tests must pass unmutated, or a failing mutant run would prove nothing
test-mutants: $(addprefix test-,$(MUTANT_UNITS))
	dv/mutants/run.sh -u "$(MUTANT_UNITS)" -j $(MUTANT_JOBS) -b $(BUILD)/mutants
