# Timebase tests

TIMEBASE_FILES := $(KRK_COMMON_FILES) rtl/control/krk_timebase.sv $(call krk_cover_points,timebase) \
  dv/unit/timebase/tb_krk_timebase.sv

$(eval $(call krk_sv_test,timebase,tb_krk_timebase,$(TIMEBASE_FILES),31))
