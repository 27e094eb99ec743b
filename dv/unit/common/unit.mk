# Common block tests

COMMON_TB := dv/unit/common

$(eval $(call krk_sv_test,common_fifo,tb_krk_fifo,$(KRK_COMMON_FILES) $(COMMON_TB)/tb_krk_fifo.sv,11))

$(eval $(call krk_sv_test,common_ram,tb_krk_ram,$(KRK_COMMON_FILES) $(COMMON_TB)/tb_krk_ram.sv,12))

# Macro tilings, on the simulation models of the macros
COMMON_MACRO_FILES := +define+KRK_ASAP7_MACROS $(KRK_COMMON_FILES) $(KRK_MACRO_MODELS) \
  $(COMMON_TB)/tb_krk_ram.sv

$(eval $(call krk_sv_test,common_ram_instruction,tb_krk_ram,$(COMMON_MACRO_FILES),13,\
  -GSP_DEPTH=4096 -GSP_WIDTH=72 -GTP_DEPTH=128 -GTP_WIDTH=128))
$(eval $(call krk_sv_test,common_ram_weight,tb_krk_ram,$(COMMON_MACRO_FILES),14,\
  -GSP_DEPTH=256 -GSP_WIDTH=128 -GTP_DEPTH=128 -GTP_WIDTH=128))
$(eval $(call krk_sv_test,common_ram_capture,tb_krk_ram,$(COMMON_MACRO_FILES),15,\
  -GSP_DEPTH=2048 -GSP_WIDTH=78 -GTP_DEPTH=128 -GTP_WIDTH=128))

$(eval $(call krk_sv_test,common_sync,tb_krk_sync,$(KRK_COMMON_FILES) $(COMMON_TB)/tb_krk_sync.sv,16))
