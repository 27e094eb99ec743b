# Sequencer and barrier tests

SEQ_TB := dv/unit/sequencer
SEQ_FILES := $(KRK_COMMON_FILES) rtl/control/krk_event_queue_pkg.sv \
  rtl/control/krk_seq_pkg.sv rtl/control/krk_seq_fetch.sv \
  rtl/control/krk_seq_alu.sv rtl/control/krk_seq_timeline.sv rtl/control/krk_seq_control.sv \
  rtl/control/krk_seq_regs.sv rtl/control/krk_sequencer.sv +incdir+$(SEQ_TB)

$(eval $(call krk_sv_test,sequencer_full,tb_krk_sequencer,$(SEQ_FILES) $(SEQ_TB)/tb_krk_sequencer.sv,21,-GFULL_BUILD=1))
$(eval $(call krk_sv_test,sequencer_drive,tb_krk_sequencer,$(SEQ_FILES) $(SEQ_TB)/tb_krk_sequencer.sv,22,-GFULL_BUILD=0))
