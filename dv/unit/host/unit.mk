# Host interface test

HOST_FILES := $(KRK_COMMON_FILES) rtl/host/krk_host_pkg.sv rtl/host/krk_global_regs.sv \
  rtl/host/krk_host.sv dv/unit/host/tb_krk_host.sv

$(eval $(call krk_sv_test,host,tb_krk_host,$(HOST_FILES),71))

COLLECTOR_FILES := $(KRK_COMMON_FILES) rtl/host/krk_error_collector.sv \
  dv/unit/host/tb_krk_error_collector.sv

$(eval $(call krk_sv_test,error_collector,tb_krk_error_collector,$(COLLECTOR_FILES),72))
