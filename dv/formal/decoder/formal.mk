# Lookup-table decoder proof

# Bounded run and cover at 2 channels (4 members), tables in the flop model
SBY ?= sby
FORMAL_TARGETS += formal-decoder

.PHONY: formal-decoder
formal-decoder:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/decoder && $(SBY) -f -j 2 --prefix $(abspath $(BUILD))/formal/decoder decoder.sby
