# Record path and result DMA tests

DMA_FILES := $(KRK_COMMON_FILES) $(addprefix rtl/host/,krk_record_path.sv krk_dma_engine.sv \
  krk_dma_regs.sv krk_dma.sv) dv/unit/dma/tb_krk_dma.sv

# The helpers take whole int and longint arguments and use a few bits of them,
# and the model counts in int and longint alike
DMA_TB_FLAGS := -Wno-UNUSEDSIGNAL -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

$(eval $(call krk_sv_test,dma_directed,tb_krk_dma,$(DMA_FILES),81,$(DMA_TB_FLAGS),+scenario=directed))
$(eval $(call krk_sv_test,dma_random,tb_krk_dma,$(DMA_FILES),82,$(DMA_TB_FLAGS),+scenario=random))

# 24 channels, with the longer shortest window of that size
DMA_Q24_FLAGS := $(DMA_TB_FLAGS) +define+KRK_QUBITS=24

$(eval $(call krk_sv_test,dma_directed_q24,tb_krk_dma,$(DMA_FILES),83,$(DMA_Q24_FLAGS),+scenario=directed))
$(eval $(call krk_sv_test,dma_random_q24,tb_krk_dma,$(DMA_FILES),84,$(DMA_Q24_FLAGS),+scenario=random))

# Proof of the record path: every result is written once, in order, or counted,
# at two channels and at three, where the round-robin width is no power of two
SBY ?= sby
FORMAL_TARGETS += formal-record-path

.PHONY: formal-record-path
formal-record-path:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/record_path && $(SBY) -f -j 2 --prefix $(abspath $(BUILD))/formal/record_path \
	  record_path.sby

# Proof of the DMA engine: every record is written once, in order, or counted,
# and a buffered record leaves within a bound when the record path drops nothing
FORMAL_TARGETS += formal-dma-engine

.PHONY: formal-dma-engine
formal-dma-engine:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/dma_engine && $(SBY) -f -j 2 --prefix $(abspath $(BUILD))/formal/dma_engine \
	  dma_engine.sby

# The same bound while the record path drops records. It takes a prefix of its
# own, because sby -f deletes the status database of a prefix while the other
# target may be using it.
FORMAL_TARGETS += formal-dma-engine-drops

.PHONY: formal-dma-engine-drops
formal-dma-engine-drops:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/dma_engine && $(SBY) -f -j 2 --prefix $(abspath $(BUILD))/formal/dma_engine_drops \
	  dma_engine.sby deliver_path_drops
