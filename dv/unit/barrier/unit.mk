# Barrier test

BARRIER_TB := dv/unit/barrier

$(eval $(call krk_sv_test,barrier,tb_krk_barrier,$(KRK_COMMON_FILES) rtl/control/krk_barrier.sv $(BARRIER_TB)/tb_krk_barrier.sv,31))

# 24 sequencers, whose cursor tree is padded to 32 leaves
$(eval $(call krk_sv_test,barrier_q24,tb_krk_barrier,$(KRK_COMMON_FILES) rtl/control/krk_barrier.sv $(BARRIER_TB)/tb_krk_barrier.sv,32,\
  +define+KRK_QUBITS=24))
