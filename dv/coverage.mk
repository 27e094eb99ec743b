# Coverage
#
# Every test model is built with line and user coverage, so make test leaves
# one coverage.dat in each test folder and make coverage only merges them.

KRK_COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage.vlt
KRK_COVER_POINTS := dv/cover/krk_cover_points.sv
KRK_COVER_POINTS_full := $(KRK_COVER_POINTS) dv/cover/krk_full_cover_points.sv
KRK_COVER_POINTS_drive := $(KRK_COVER_POINTS)
KRK_COVERAGE_DIR := $(BUILD)/coverage
KRK_COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
KRK_COVERAGE_KNOWN_MISSES := dv/coverage_known_misses.txt

# Where a test writes its coverage data: test name
krk_coverage_file = $(BUILD)/tests/$(1)/coverage.dat
krk_coverage_plusarg = +verilator+coverage+file+$(call krk_coverage_file,$(1))

# Tests that write no coverage data. The ingress and NCO harnesses have
# their own main programs and builds, and the accuracy driver runs the
# top-level testbench with arguments of its own.
KRK_COVERAGE_UNCOUNTED := ingress nco_mixer nco_sfdr accuracy accuracy_loud accuracy_long

.PHONY: coverage

# Run only the tests whose data is missing, then merge and report
coverage:
	@missing=""; \
	for test in $(filter-out $(KRK_COVERAGE_UNCOUNTED),$(KRK_TESTS)); do \
	  [[ -f $(BUILD)/tests/$$test/coverage.dat ]] || missing="$$missing test-$$test"; \
	done; \
	if [[ -n $$missing ]]; then \
	  echo "coverage: running$$missing"; \
	  $(MAKE) --no-print-directory $$missing || true; \
	fi
	@$(PYTHON) scripts/coverage.py --build $(BUILD) --out $(KRK_COVERAGE_DIR) \
	  --exclusions $(KRK_COVERAGE_EXCLUSIONS) --known-misses $(KRK_COVERAGE_KNOWN_MISSES) $(addprefix --cover-points ,$(KRK_COVER_POINTS_full)) \
	  $(filter-out $(KRK_COVERAGE_UNCOUNTED),$(KRK_TESTS))
