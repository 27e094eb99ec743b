# Lookup-table decoder tests

# The package comes first, then the decoder and its parts
DECODER_PKG := rtl/control/krk_decoder_pkg.sv
DECODER_RTL := $(filter-out $(DECODER_PKG),$(sort $(wildcard rtl/control/krk_decoder*.sv)))
DECODER_TB := $(KRK_COMMON_FILES) $(DECODER_PKG) $(DECODER_RTL) $(call krk_cover_points,decoder) \
  dv/formal/decoder/krk_decoder_check.sv dv/unit/decoder/krk_decoder_model_pkg.sv \
  dv/unit/decoder/tb_krk_decoder.sv

# The model keeps whole results and the bench fills whole words, so parts of
# both are unused by design. The model class lives in its package.
DECODER_TB_FLAGS := -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME

# Closed loop of the surface-code patch, directed rules, table port, random traffic
$(eval $(call krk_sv_test,decoder_loop,tb_krk_decoder,$(DECODER_TB),91,$(DECODER_TB_FLAGS),+test=loop))
$(eval $(call krk_sv_test,decoder_rules,tb_krk_decoder,$(DECODER_TB),92,$(DECODER_TB_FLAGS),+test=rules))
$(eval $(call krk_sv_test,decoder_table,tb_krk_decoder,$(DECODER_TB),93,$(DECODER_TB_FLAGS),+test=table))
$(eval $(call krk_sv_test,decoder_random,tb_krk_decoder,$(DECODER_TB),94,$(DECODER_TB_FLAGS),+test=random))

# 24 channels and sequencers, where the pairs of sequencers 24 to 31 read zero
DECODER_Q24_FLAGS := $(DECODER_TB_FLAGS) +define+KRK_QUBITS=24

$(eval $(call krk_sv_test,decoder_loop_q24,tb_krk_decoder,$(DECODER_TB),95,$(DECODER_Q24_FLAGS),+test=loop))
$(eval $(call krk_sv_test,decoder_rules_q24,tb_krk_decoder,$(DECODER_TB),96,$(DECODER_Q24_FLAGS),+test=rules))
$(eval $(call krk_sv_test,decoder_table_q24,tb_krk_decoder,$(DECODER_TB),97,$(DECODER_Q24_FLAGS),+test=table))
$(eval $(call krk_sv_test,decoder_random_q24,tb_krk_decoder,$(DECODER_TB),98,$(DECODER_Q24_FLAGS),+test=random))

# Four channels and sequencers: too few for the patch and the directed rules
DECODER_Q4_FLAGS := $(DECODER_TB_FLAGS) +define+KRK_QUBITS=4

$(eval $(call krk_sv_test,decoder_table_q4,tb_krk_decoder,$(DECODER_TB),99,$(DECODER_Q4_FLAGS),+test=table))
$(eval $(call krk_sv_test,decoder_random_q4,tb_krk_decoder,$(DECODER_TB),90,$(DECODER_Q4_FLAGS),+test=random))

# The committed patch table must match its generator
KRK_NO_RTL_TESTS += decoder_patch_table
$(eval $(call krk_cmd_test,decoder_patch_table,dv/tests/cases/surface_d3/surface_d3.py \
  dv/tests/cases/surface_d3/table.hex,$(PYTHON) dv/tests/cases/surface_d3/surface_d3.py --check))
