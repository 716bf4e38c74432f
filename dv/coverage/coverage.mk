# COVERAGE
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

COV_DIR := dv/coverage
COV_OUT := $(BUILD)/coverage
COV_SIM := $(COV_OUT)/sim
COV_FLAGS := --coverage-line $(COV_DIR)/coverage.vlt
COV_UNIT_TESTS := $(filter-out test-top test-mutants test-model,$(TESTS))
COV_POINTS ?= dv/tests/cases/cover_points.list
COV_KNOWN := dv/tests/cases/known_issues.list
COV_REGRESSION := dv/tests/cases/regression.list
COV_TB_LOGS := $(BUILD)/tb/logs

.PHONY: coverage coverage-units

# The unit tests run again on simulators built with line coverage in a folder of their own, because
# the mutant runner rebuilds the plain ones for every row. Any test failure stops the target.
coverage-units:
	@command -v $(VERILATOR_COVERAGE) > /dev/null || { echo "coverage: $(VERILATOR_COVERAGE) not found"; exit 1; }
	@mkdir -p $(COV_SIM)
	@find $(COV_SIM) -name '*.cov.dat' -delete
	$(MAKE) --no-print-directory BUILD=$(COV_SIM) COV_VFLAGS="$(COV_FLAGS)" $(COV_UNIT_TESTS)

# The regression simulator always carries line coverage, so its runs are merged as test-top left
# them. Every run must have written its file, except a run listed as a known issue.
coverage: test-top coverage-units
	@rm -rf $(COV_OUT)/annotated $(COV_OUT)/merged.dat $(COV_OUT)/report.txt
	@while read -r test seed jobs; do \
	  test -s $(COV_TB_LOGS)/$${test}_$${seed}.cov.dat || grep -q "^$$test $$seed " $(COV_KNOWN) || \
	    { echo "coverage: $$test seed $$seed left no coverage file"; exit 1; }; \
	done < $(COV_TB_LOGS)/list.txt
	@{ find $(COV_SIM) -name '*.cov.dat'; ls $(COV_TB_LOGS)/*.cov.dat; } | sort > $(COV_OUT)/runs.txt
	@echo "coverage: merging $$(wc -l < $(COV_OUT)/runs.txt) coverage files"
	@$(VERILATOR_COVERAGE) --write $(COV_OUT)/merged.dat $$(cat $(COV_OUT)/runs.txt) > $(COV_OUT)/merge.log 2>&1 \
	  || { cat $(COV_OUT)/merge.log; exit 1; }
	@$(VERILATOR_COVERAGE) --annotate $(COV_OUT)/annotated $(COV_OUT)/merged.dat > $(COV_OUT)/annotate.log 2>&1 \
	  || { cat $(COV_OUT)/annotate.log; exit 1; }
	$(PYTHON) $(COV_DIR)/report.py --data $(COV_OUT)/merged.dat --exclusions $(COV_DIR)/exclusions.txt \
	  --unit-notes $(COV_DIR)/unit_notes.txt --cover $(BUILD)/tb/cover.txt --points $(COV_POINTS) \
	  --known $(COV_KNOWN) --regression $(COV_REGRESSION) --report $(COV_OUT)/report.txt \
	  --missed $(COV_OUT)/missed.txt
