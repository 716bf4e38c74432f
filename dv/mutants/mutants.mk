# MUTANTS
# One make target per row, so the rows share the job slots of make -jN with the other
# targets. A row starts once its own test target has passed unmutated, because a failing
# mutant run would prove nothing otherwise. Rows of the longest tests are listed first.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_ORDER := test-sched test-ratedm test-prim test-dma test-siso test-enc test-csr test-stop \
  test-esd test-qpp test-llrmem
MUTANT_PAIRS := $(shell awk -F'\t' -v order="$(MUTANT_ORDER)" \
  'NR > 1 { print index(order, $$8) "\t" $$1 ":" $$8 }' $(MUTANT_TABLE) | sort -n -s -k1,1 | cut -f2)
MUTANT_ROWS := $(foreach pair,$(MUTANT_PAIRS),mutant-$(firstword $(subst :, ,$(pair))))
MUTANT_LIMIT ?= 1200

.PHONY: mutants $(MUTANT_ROWS)

mutants: $(MUTANT_ROWS)
	dv/mutants/run.sh -r -b $(BUILD)/mutants

$(foreach pair,$(MUTANT_PAIRS),$(eval mutant-$(subst :,: ,$(pair))))

$(MUTANT_ROWS): mutant-%:
	dv/mutants/run.sh -n -b $(BUILD)/mutants -t $(MUTANT_LIMIT) $*
