# Timebase tests

$(eval $(call krk_sv_test,timebase,tb_krk_timebase,$(KRK_COMMON_FILES) rtl/control/krk_timebase.sv dv/unit/timebase/tb_krk_timebase.sv,31))
