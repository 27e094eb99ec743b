# Timebase tests

TIMEBASE_FILES := $(KRK_COMMON_FILES) rtl/control/krk_timebase.sv $(call krk_cover_points,timebase) \
  dv/unit/timebase/tb_krk_timebase.sv

$(eval $(call krk_sv_test,timebase,tb_krk_timebase,$(TIMEBASE_FILES),31))

# LOAD_VALUE and SYNC_PERIOD writes in force in the cycle of a sync decision
$(eval $(call krk_sv_test,timebase_write_cycle,tb_krk_timebase,$(TIMEBASE_FILES),31,,+write_cycle))
