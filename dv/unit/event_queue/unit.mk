# Event queue tests and proofs

EVENT_QUEUE_TB := dv/unit/event_queue
EVENT_QUEUE_FILES := $(KRK_COMMON_FILES) rtl/control/krk_event_queue_pkg.sv \
  rtl/control/krk_event_queue.sv $(call krk_cover_points,event_queue) \
  dv/formal/event_queue/krk_event_queue_checker.sv \
  +incdir+$(EVENT_QUEUE_TB) $(EVENT_QUEUE_TB)/tb_krk_event_queue.sv

$(eval $(call krk_sv_test,event_queue_trigger,tb_krk_event_queue,$(EVENT_QUEUE_FILES),21,-GACQUIRE=0))
$(eval $(call krk_sv_test,event_queue_acquire,tb_krk_event_queue,$(EVENT_QUEUE_FILES),22,-GACQUIRE=1))

# Proofs: k-induction of the queue properties and of the trigger kind's
# resolution bound, a bounded run of the acquire kind's resolution bound and
# reachability runs of both kinds, all in one SymbiYosys file
SBY ?= sby
FORMAL_TARGETS += formal-event-queue

.PHONY: formal-event-queue
formal-event-queue:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/event_queue && $(SBY) -f -j 2 --prefix $(abspath $(BUILD))/formal/event_queue \
	  event_queue.sby
