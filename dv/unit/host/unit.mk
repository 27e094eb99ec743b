# Host interface test

HOST_FILES := $(KRK_COMMON_FILES) rtl/host/krk_host_pkg.sv rtl/host/krk_global_regs.sv \
  rtl/host/krk_host.sv dv/unit/host/tb_krk_host.sv

$(eval $(call krk_sv_test,host,tb_krk_host,$(HOST_FILES),71))

# The decode of the drive-only chip, and of four qubits with most of the
# channel and sequencer windows absent
$(eval $(call krk_sv_test,host_drive,tb_krk_host,$(HOST_FILES),73,-GFullBuild=0))
$(eval $(call krk_sv_test,host_q4,tb_krk_host,$(HOST_FILES),74,+define+KRK_QUBITS=4))

# Both chips of 24 qubits, with three feedlines and eight absent units
$(eval $(call krk_sv_test,host_q24,tb_krk_host,$(HOST_FILES),75,+define+KRK_QUBITS=24))
$(eval $(call krk_sv_test,host_drive_q24,tb_krk_host,$(HOST_FILES),76,+define+KRK_QUBITS=24 -GFullBuild=0))

COLLECTOR_FILES := $(KRK_COMMON_FILES) rtl/host/krk_error_collector.sv \
  dv/unit/host/tb_krk_error_collector.sv

$(eval $(call krk_sv_test,error_collector,tb_krk_error_collector,$(COLLECTOR_FILES),72))

# The source count of the full chip of 24 qubits
$(eval $(call krk_sv_test,error_collector_q24,tb_krk_error_collector,$(COLLECTOR_FILES),77,-GSources=104))
