# Timebase proof

# k-induction of the timebase assertions and a reachability run of its loads
SBY ?= sby
FORMAL_TARGETS += formal-timebase

.PHONY: formal-timebase
formal-timebase:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/timebase && $(SBY) -f -j 2 --prefix $(abspath $(BUILD))/formal/timebase timebase.sby
