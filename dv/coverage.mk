# Coverage
#
# Every test model is built with line and user coverage, so make test leaves
# one coverage.dat in each test folder and make coverage only merges them.

KRK_COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage.vlt
KRK_COVERAGE_DIR := $(BUILD)/coverage
KRK_COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
KRK_COVERAGE_KNOWN_MISSES := dv/coverage_known_misses.txt

# Bound cover points, one file per unit, named after the unit module
krk_cover_points = $(foreach unit,$(1),dv/cover/krk_$(unit)_cover.sv)

KRK_COVER_UNITS := control sequencer seq_control link_regs event_queue timebase dma_engine dma \
  parity_unit barrier
KRK_COVER_UNITS_full := $(KRK_COVER_UNITS) integrator link_tx capture ingress discriminator nco_mixer
KRK_COVER_POINTS_drive := dv/cover/krk_cover_release.sv $(call krk_cover_points,$(KRK_COVER_UNITS))
KRK_COVER_POINTS_full := dv/cover/krk_cover_release.sv $(call krk_cover_points,$(KRK_COVER_UNITS_full))

# Tests that run no RTL, such as the register header check, write no data
KRK_NO_RTL_TESTS ?=
KRK_RTL_TESTS = $(filter-out $(KRK_NO_RTL_TESTS),$(KRK_TESTS))

# Where a test writes its coverage data: test name
krk_coverage_file = $(BUILD)/tests/$(1)/coverage.dat
krk_coverage_plusarg = +verilator+coverage+file+$(call krk_coverage_file,$(1))

.PHONY: coverage

# Run only the tests whose data is missing, then merge and report
coverage:
	@missing=""; \
	for test in $(KRK_RTL_TESTS); do \
	  [[ -f $(BUILD)/tests/$$test/coverage.dat ]] || missing="$$missing test-$$test"; \
	done; \
	if [[ -n $$missing ]]; then \
	  echo "coverage: running$$missing"; \
	  $(MAKE) --no-print-directory $$missing || true; \
	fi
	@$(PYTHON) scripts/coverage.py --build $(BUILD) --out $(KRK_COVERAGE_DIR) \
	  --exclusions $(KRK_COVERAGE_EXCLUSIONS) --known-misses $(KRK_COVERAGE_KNOWN_MISSES) \
	  $(addprefix --cover-points ,$(sort $(wildcard dv/cover/*.sv))) $(KRK_RTL_TESTS)
