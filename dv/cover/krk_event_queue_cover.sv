// Timed event queue cover points

`include "krk_assert.svh"

module krk_event_queue_cover
  import krk_pkg::*;
  import krk_event_queue_pkg::*;
#(
    parameter queue_kind_e KIND = QUEUE_TRIGGER
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       late_fire_i,
    input logic       flush_i,
    input logic       push_valid_i,
    input cancel_t    cancel_i,
    input trigger_t   trigger_o,
    input acq_event_t acq_event_o,
    input logic       acq_ready_i,
    input logic       slots_full,
    input logic       late_record,
    input logic       rearm_go,
    input logic       cancel_valid,
    input logic       cancel_found,
    input logic       cancel_hit_rearm,
    input logic       rearm_valid,
    input logic       overtake,
    input logic       held_take,
    input logic       transfer
);

  logic acquire;
  assign acquire = KIND == QUEUE_ACQUIRE;

  `KRK_COVER(queue_full, slots_full, clk_i, rst_ni)
  `KRK_COVER(queue_late_dropped, late_record && !late_fire_i, clk_i, rst_ni)
  `KRK_COVER(queue_late_fired, !acquire && trigger_o.valid && trigger_o.late, clk_i, rst_ni)
  `KRK_COVER(queue_acquire_late, acquire && acq_event_o.valid && acq_event_o.late, clk_i, rst_ni)
  `KRK_COVER(queue_rearm, rearm_go, clk_i, rst_ni)
  `KRK_COVER(queue_push_meets_rearm, push_valid_i && rearm_valid, clk_i, rst_ni)
  `KRK_COVER(queue_cancel_miss, cancel_valid && !cancel_found, clk_i, rst_ni)
  `KRK_COVER(queue_cancel_meets_fire, cancel_hit_rearm, clk_i, rst_ni)
  `KRK_COVER(queue_acquire_cancelled, acquire && cancel_found, clk_i, rst_ni)
  `KRK_COVER(queue_flush_meets_cancel, flush_i && cancel_i.valid, clk_i, rst_ni)
  `KRK_COVER(queue_acquire_held, acquire && acq_event_o.valid && !acq_ready_i, clk_i, rst_ni)
  `KRK_COVER(queue_overtake, overtake, clk_i, rst_ni)
  `KRK_COVER(queue_held_rearm_taken, held_take, clk_i, rst_ni)
  `KRK_COVER(queue_held_rearm_waits, held_take && !transfer, clk_i, rst_ni)

endmodule

bind krk_event_queue krk_event_queue_cover #(
    .KIND(KIND)
) u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .late_fire_i     (late_fire_i),
    .flush_i         (flush_i),
    .push_valid_i    (push_valid_i),
    .cancel_i        (cancel_i),
    .trigger_o       (trigger_o),
    .acq_event_o     (acq_event_o),
    .acq_ready_i     (acq_ready_i),
    .slots_full      (slots_full),
    .late_record     (late_record),
    .rearm_go        (rearm_go),
    .cancel_valid    (cancel_valid),
    .cancel_found    (cancel_found),
    .cancel_hit_rearm(cancel_hit_rearm),
    .rearm_valid     (rearm_q.valid),
    .overtake        (overtake),
    .held_take       (held_take),
    .transfer        (transfer)
);
