// Event queue port properties

`include "krk_assert.svh"

// Shadow state follows the queue from its ports only. Two identifiers are
// watched as one-shot events, with at most one of each outstanding, and one
// identifier is watched for cancellation with any traffic. A trigger names
// its identifier in wave bits 7:0, which the environment must follow.
module krk_event_queue_checker
  import krk_pkg::*;
  import krk_event_queue_pkg::*;
#(
    parameter queue_kind_e KIND = QUEUE_TRIGGER,
    parameter int TIME_W = DEADLINE_W,
    parameter int LOSS_BOUND = 64,
    localparam int Watched = 2,
    localparam int BoundWidth = $clog2(LOSS_BOUND + 2)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  event_id_t           watch_first_i,
    input  event_id_t           watch_second_i,
    input  event_id_t           watch_cancel_i,
    input  deadline_t           time_next_i,
    input  logic                flush_i,
    input  logic                push_valid_i,
    input  logic                push_ready_i,
    input  event_t              push_event_i,
    input  cancel_t             cancel_i,
    input  trigger_t            trigger_i,
    input  acq_event_t          acq_event_i,
    input  logic                acq_ready_i,
    input  error_event_t        error_i
);

  localparam int Lead = (KIND == QUEUE_ACQUIRE) ? ACQ_LEAD : 0;

  typedef logic [TIME_W-1:0] time_t;

  function automatic logic reached(time_t now, time_t at);
    time_t diff;
    diff = now - at;
    return !diff[TIME_W-1];
  endfunction

  function automatic logic key_le(time_t fire_a, phase_t phase_a, time_t fire_b, phase_t phase_b);
    time_t diff;
    diff = fire_b - fire_a;
    if (diff == '0) begin
      return phase_a <= phase_b;
    end
    return !diff[TIME_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Port events
  // ---------------------------------------------------------------------------

  time_t now_q;
  logic time_known_q;
  time_t time_next;
  logic jump;
  logic push;
  logic cancel;
  logic fire;
  logic late_fire;
  event_id_t fire_id;
  logic late_offer;
  logic on_time_offer;
  event_id_t offer_id;
  logic record;
  logic chain_record;
  event_id_t record_id;

  logic unused_fields;

  assign unused_fields = ^{push_event_i.period, push_event_i.payload, error_i.source};
  assign time_next = time_next_i[TIME_W-1:0];
  assign jump = !time_known_q || time_next != time_t'(now_q + 1'b1);
  assign push = push_valid_i && push_ready_i;
  assign cancel = cancel_i.valid && !flush_i;
  assign record = error_i.valid && error_i.cause == ERR_LATE_EVENT;
  assign chain_record = error_i.valid && error_i.cause == ERR_CHAIN_END;
  assign record_id = error_i.detail[39:32];

  if (KIND == QUEUE_ACQUIRE) begin : gen_acquire
    assign fire = acq_event_i.valid && acq_ready_i && !acq_event_i.late;
    assign late_fire = acq_event_i.valid && acq_ready_i && acq_event_i.late;
    assign fire_id = acq_event_i.id;
    assign late_offer = acq_event_i.valid && acq_event_i.late;
    assign on_time_offer = acq_event_i.valid && !acq_event_i.late;
    assign offer_id = acq_event_i.id;
    logic unused_trigger;
    assign unused_trigger = ^{trigger_i, acq_event_i.payload};
  end else begin : gen_trigger
    assign fire = trigger_i.valid && !trigger_i.late;
    assign late_fire = trigger_i.valid && trigger_i.late;
    assign fire_id = trigger_i.wave[EVENT_ID_W-1:0];
    assign late_offer = 1'b0;
    assign on_time_offer = fire;
    assign offer_id = fire_id;
    logic unused_acquire;
    assign unused_acquire = ^{acq_event_i, acq_ready_i, trigger_i.amplitude, trigger_i.frame_phase,
                              trigger_i.fine_delay, trigger_i.wave[WAVE_W-1:EVENT_ID_W]};
  end

  // ---------------------------------------------------------------------------
  // One-shot watched events
  // ---------------------------------------------------------------------------

  event_id_t watch_id[Watched];
  logic [Watched-1:0] watch_push;
  logic [Watched-1:0] watch_fire;
  logic [Watched-1:0] watch_late_fire;
  logic [Watched-1:0] watch_record;
  logic [Watched-1:0] watch_chain;
  logic [Watched-1:0] watch_cancel;
  logic [Watched-1:0] watch_done;
  logic [Watched-1:0] watch_late_offer;
  logic [Watched-1:0] outstanding_q;
  logic [Watched-1:0] outstanding_d;
  logic [Watched-1:0] late_offer_q;
  logic [Watched-1:0] ahead_q;
  logic [Watched-1:0] ahead_d;
  logic [Watched-1:0] passed;
  time_t fire_at_q[Watched];
  phase_t phase_q[Watched];
  logic [BoundWidth-1:0] overdue_q[Watched];
  logic [BoundWidth-1:0] overdue_d[Watched];

  assign watch_id[0] = watch_first_i;
  assign watch_id[1] = watch_second_i;

  always_comb begin
    for (int w = 0; w < Watched; w++) begin
      watch_push[w] = push && push_event_i.id == watch_id[w];
      watch_fire[w] = fire && fire_id == watch_id[w];
      watch_late_fire[w] = late_fire && fire_id == watch_id[w];
      watch_record[w] = record && record_id == watch_id[w];
      watch_chain[w] = chain_record && record_id == watch_id[w];
      watch_cancel[w] = cancel && cancel_i.id == watch_id[w];
      watch_late_offer[w] = late_offer && acq_event_i.id == watch_id[w];
      watch_done[w] = watch_fire[w] || watch_record[w] || watch_cancel[w] || flush_i;
      outstanding_d[w] = watch_push[w] || (outstanding_q[w] && !watch_done[w]);
      overdue_d[w] = '0;
      if (outstanding_d[w] && !watch_push[w] && !jump && reached(now_q, fire_at_q[w]) &&
          overdue_q[w] <= BoundWidth'(LOSS_BOUND)) begin
        overdue_d[w] = overdue_q[w] + 1'b1;
      end
    end
  end

  // The first watched event is ahead of the second when it was taken first
  // with an equal or earlier deadline, and the reverse. It is passed when
  // the other one is offered on time after its own cycle.
  always_comb begin
    for (int w = 0; w < Watched; w++) begin
      passed[w] = on_time_offer && offer_id == watch_id[1-w] && outstanding_q[w] &&
          fire_at_q[w] != now_q;
      ahead_d[w] = ahead_q[w] && outstanding_d[0] && outstanding_d[1] && !passed[w];
      if (watch_push[1-w] && outstanding_d[w] && !watch_push[w]) begin
        ahead_d[w] = key_le(fire_at_q[w], phase_q[w],
                            time_t'(push_event_i.deadline[TIME_W-1:0] - time_t'(Lead)),
                            push_event_i.phase);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      time_known_q <= 1'b0;
      outstanding_q <= '0;
      late_offer_q <= '0;
      ahead_q <= '0;
      for (int w = 0; w < Watched; w++) begin
        fire_at_q[w] <= '0;
        phase_q[w] <= '0;
        overdue_q[w] <= '0;
      end
    end else begin
      now_q <= time_next;
      time_known_q <= 1'b1;
      outstanding_q <= outstanding_d;
      ahead_q <= ahead_d;
      for (int w = 0; w < Watched; w++) begin
        late_offer_q[w] <= watch_late_offer[w] && !acq_ready_i && !watch_cancel[w] && !flush_i;
        overdue_q[w] <= overdue_d[w];
        if (watch_push[w]) begin
          fire_at_q[w] <= time_t'(push_event_i.deadline[TIME_W-1:0] - time_t'(Lead));
          phase_q[w] <= push_event_i.phase;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cancel watch
  // ---------------------------------------------------------------------------

  logic cancelled_q;
  logic cancelled_d;
  logic cancel_push;
  logic cancel_seen;
  logic cancel_activity;

  assign cancel_push = push && push_event_i.id == watch_cancel_i;
  assign cancel_seen = cancel && cancel_i.id == watch_cancel_i;
  assign cancel_activity = ((fire || late_fire) && fire_id == watch_cancel_i) ||
      ((record || chain_record) && record_id == watch_cancel_i);
  assign cancelled_d = !cancel_push && (cancel_seen || flush_i || cancelled_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancelled_q <= 1'b1;
    end else begin
      cancelled_q <= cancelled_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  for (genvar w = 0; w < Watched; w++) begin : gen_watch
    // Fires once and never twice, and never both on time and late
    `KRK_ASSERT(fires_only_when_outstanding, !watch_fire[w] || outstanding_q[w], clk_i, rst_ni)
    `KRK_ASSERT(late_only_when_outstanding, !watch_record[w] || outstanding_q[w], clk_i, rst_ni)
    `KRK_ASSERT(never_fired_and_late, !(watch_fire[w] && watch_record[w]), clk_i, rst_ni)
    `KRK_ASSERT(no_chain_end_for_one_shot, !watch_chain[w], clk_i, rst_ni)

    // A late fire comes with its record, or continues a held late acquire
    `KRK_ASSERT(late_fire_follows_record,
                !(KIND == QUEUE_TRIGGER && watch_late_fire[w] && !watch_record[w]), clk_i, rst_ni)
    `KRK_ASSERT(late_offer_follows_record,
                !(watch_late_offer[w] && !watch_record[w] && !late_offer_q[w]), clk_i, rst_ni)

    // Never lost: an event past its time is resolved within the bound
    `KRK_ASSERT(resolved_within_bound, overdue_q[w] <= BoundWidth'(LOSS_BOUND), clk_i, rst_ni)

    // Deadline order, equal deadlines in push order, except that a due
    // event may pass one that is late already
    `KRK_ASSERT(fires_in_deadline_order,
                !(ahead_q[w] && (watch_fire[1-w] || watch_record[1-w]) &&
                  !(watch_fire[w] || watch_record[w]) && !passed[w]), clk_i, rst_ni)
  end

  // After a cancel the identifier never fires again until it is pushed again
  `KRK_ASSERT(cancelled_never_fires, !(cancelled_q && cancel_activity), clk_i, rst_ni)

  // An acquire offered on time leaves exactly ACQ_LEAD cycles before its deadline
  `KRK_ASSERT(acquire_offered_on_its_cycle,
              KIND == QUEUE_TRIGGER || !acq_event_i.valid || acq_event_i.late || !time_known_q ||
              time_t'(acq_event_i.deadline[TIME_W-1:0] - time_t'(Lead)) == now_q, clk_i, rst_ni)

  `KRK_ASSERT(no_push_while_flushing, !(flush_i && push_ready_i), clk_i, rst_ni)

endmodule
