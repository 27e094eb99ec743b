// Weighted integrator of one channel

`include "krk_assert.svh"

module krk_integrator
  import krk_pkg::*;
  import krk_integrator_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic           [    CHANNEL_W-1:0] channel_i,
    input  time_info_t                         time_i,
    input  sample_tag_t                        prior_tag_i,
    input  sample_tag_t                        tag_i,
    input  cplx_sample_t                       sample_i,
    input  acq_event_t                         acq_i,
    output logic                               acq_ready_o,
    input  reg_req_t                           weight_req_i,
    output reg_rsp_t                           weight_rsp_o,
    output window_result_t                     result_o,
    input  record_credit_t                     credit_i,
    output error_event_t                       error_o,
    output logic           [   N_CONTEXTS-1:0] context_busy_o,
    output logic           [ORDER_COUNT_W-1:0] order_count_o
);

  localparam int HighW = OPEN_TIME_W - DEADLINE_W;

  // Hold the sample for the multiply stage
  logic signed [MIX_W-1:0] mult_i_q;
  logic signed [MIX_W-1:0] mult_q_q;

  always_ff @(posedge clk_i) begin
    mult_i_q <= sample_i.i;
    mult_q_q <= sample_i.q;
  end

  // Port open one cycle after reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  context_status_t [N_CONTEXTS-1:0] status;
  logic [N_CONTEXTS-1:0] bookable;
  logic [N_CONTEXTS-1:0] book;
  logic [N_CONTEXTS-1:0] head;
  logic [N_CONTEXTS-1:0] pop;
  logic [N_CONTEXTS-1:0] done;
  logic [N_CONTEXTS-1:0] ending;
  window_meta_t [N_CONTEXTS-1:0] meta;
  logic signed [N_CONTEXTS-1:0][ACC_W-1:0] acc_i;
  logic signed [N_CONTEXTS-1:0][ACC_W-1:0] acc_q;

  logic take;
  logic length_ok;
  logic span_ok;
  logic accept;
  logic refuse;
  logic [CONTEXT_W-1:0] pick;
  logic pick_valid;
  logic [ORDER_SEQ_W-1:0] seq_q;
  window_t window;

  // Check the acquire itself
  assign take = acq_i.valid && acq_ready_o;
  assign length_ok = acq_i.payload.length >= LENGTH_W'(WINDOW_MIN) &&
      acq_i.payload.length <= LENGTH_W'(WINDOW_MAX);
  assign span_ok = {2'b00, acq_i.payload.base, 2'b00} + {1'b0, acq_i.payload.length} <=
      (LENGTH_W + 1)'(WEIGHT_DEPTH);

  // Find a context that is free before the deadline sample
  function automatic logic clear_before(deadline_t deadline, deadline_t end_time);
    deadline_t gap;
    gap = deadline - end_time - DEADLINE_W'(BOOK_GAP);
    return !gap[DEADLINE_W-1];
  endfunction

  for (genvar c = 0; c < N_CONTEXTS; c++) begin : g_bookable
    localparam int Other = N_CONTEXTS - 1 - c;
    logic [N_HELD-1:0] older_clear;

    // Older windows of the other context must end in time for ours to open
    for (genvar h = 0; h < N_HELD; h++) begin : g_held
      held_window_t held;
      logic older;
      logic ends_in_time;
      assign held = status[Other].held[h];
      assign older = held.valid && seq_after(status[c].newest_seq, held.seq);
      assign ends_in_time = held.opened && clear_before(acq_i.deadline, held.end_time);
      assign older_clear[h] = !older || ends_in_time;
    end

    assign bookable[c] = status[c].book_free && (!status[c].busy || (time_reached(
        acq_i.deadline, status[c].newest_end
    ) && &older_clear));
  end

  always_comb begin
    pick = '0;
    pick_valid = 1'b1;
    if (!status[0].busy) begin
      pick = CONTEXT_W'(0);
    end else if (!status[1].busy) begin
      pick = CONTEXT_W'(1);
    end else if (bookable[0]) begin
      pick = CONTEXT_W'(0);
    end else if (bookable[1]) begin
      pick = CONTEXT_W'(1);
    end else begin
      pick_valid = 1'b0;
    end
  end

  // An acquire held at the port across a backward load arrives far ahead
  logic stranded;

  assign stranded = take && !time_i.load && far_ahead(acq_i.deadline, time_i.now[DEADLINE_W-1:0]);
  assign accept   = take && length_ok && span_ok && pick_valid && !stranded;
  assign refuse   = take && !accept && !stranded;

  always_comb begin
    window.deadline = acq_i.deadline;
    window.end_time = acq_i.deadline + DEADLINE_W'(acq_i.payload.length);
    window.length   = acq_i.payload.length;
    window.base     = acq_i.payload.base;
    window.serial   = acq_i.payload.serial;
    window.late     = acq_i.late;
    window.seq      = seq_q;
  end

  for (genvar c = 0; c < N_CONTEXTS; c++) begin : g_book
    assign book[c] = accept && pick == CONTEXT_W'(c);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (accept) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // Extend the deadline to the opening time of a refused window
  logic [DEADLINE_W-1:0] now_low;
  logic [HighW-1:0] now_high;
  logic [DEADLINE_W-1:0] deadline_ahead;
  logic [HighW-1:0] deadline_high;

  assign now_low = time_i.now[DEADLINE_W-1:0];
  assign now_high = time_i.now[OPEN_TIME_W-1:DEADLINE_W];
  assign deadline_ahead = acq_i.deadline - now_low;

  always_comb begin
    deadline_high = now_high;
    if (!deadline_ahead[DEADLINE_W-1] && acq_i.deadline < now_low) begin
      deadline_high = now_high + 1'b1;
    end else if (deadline_ahead[DEADLINE_W-1] && acq_i.deadline > now_low) begin
      deadline_high = now_high - 1'b1;
    end
  end

  // The shared tag line holds the load of the last cycle for the retirement check
  logic retire_check;
  deadline_t load_time;

  assign retire_check = prior_tag_i.load;
  assign load_time = prior_tag_i.now[DEADLINE_W-1:0];

  // Keep every acquire taken in order. The store is a register array rather
  // than a FIFO because entries count loads and are retired in place.
  localparam int OrderPtrW = $clog2(ACQ_ORDER_DEPTH);

  order_entry_t push_entry;
  order_entry_t head_entry;
  order_entry_t order_q[ACQ_ORDER_DEPTH];
  order_entry_t order_d[ACQ_ORDER_DEPTH];
  logic [OrderPtrW-1:0] write_ptr_q;
  logic [OrderPtrW-1:0] read_ptr_q;
  logic [ORDER_COUNT_W-1:0] order_count;
  logic head_valid;
  logic head_done;
  logic head_retired_leaves;
  logic [N_CONTEXTS-1:0] retire_run;
  logic [N_CONTEXTS-1:0] retire_book;

  always_comb begin
    push_entry.refused = !accept && !stranded;
    push_entry.retired = stranded;
    push_entry.context_id = pick;
    push_entry.seq = seq_q;
    push_entry.serial = acq_i.payload.serial;
    push_entry.epoch = time_i.epoch;
    push_entry.loads = count_load('0, time_i.load);
    push_entry.open_time = {deadline_high, acq_i.deadline};
  end

  // Count loads in every entry and mark the windows a load retires
  always_comb begin
    for (int e = 0; e < ACQ_ORDER_DEPTH; e++) begin
      order_entry_t entry;
      logic [CONTEXT_W-1:0] context_id;
      entry = order_q[e];
      context_id = entry.context_id;
      order_d[e] = entry;
      order_d[e].loads = count_load(entry.loads, time_i.load);
      if (!entry.refused && ((retire_run[context_id] &&
          entry.seq == status[context_id].held[HELD_RUN].seq) || (retire_book[context_id] &&
          entry.seq == status[context_id].held[HELD_BOOK].seq))) begin
        order_d[e].retired = 1'b1;
      end
      if (take && write_ptr_q == OrderPtrW'(e)) begin
        order_d[e] = push_entry;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    order_q <= order_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      order_count <= '0;
    end else begin
      if (take) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (head_valid && head_done) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      order_count <= order_count + ORDER_COUNT_W'(take) - ORDER_COUNT_W'(head_valid && head_done);
    end
  end

  assign head_valid  = order_count != '0;
  assign head_entry  = order_q[read_ptr_q];
  assign acq_ready_o = alive_q && order_count != ORDER_COUNT_W'(ACQ_ORDER_DEPTH);

  // Report a refused acquire at once and a retired one as it leaves. A
  // retired result waits out a cycle with a refusal, so the error port
  // carries one record per cycle.
  error_event_t error_q;
  error_event_t error_d;

  always_comb begin
    error_d.valid  = refuse || head_retired_leaves;
    error_d.source = '{unit: SRC_INTEGRATOR, index: channel_i};
    error_d.cause  = ERR_ACQUIRE_REFUSED;
    error_d.detail = ERROR_DETAIL_W'({acq_i.payload.serial, acq_i.deadline});
    if (!refuse) begin
      error_d.cause  = ERR_ACQUIRE_RETIRED;
      error_d.detail = ERROR_DETAIL_W'({head_entry.serial, head_entry.open_time[DEADLINE_W-1:0]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      error_q <= error_d;
    end
  end

  assign error_o = error_q;

  // Window contexts and their weight memory
  logic [N_CONTEXTS-1:0] stream_slot;
  logic [N_CONTEXTS-1:0] first_slot;
  logic [N_CONTEXTS-1:0] stream_read;
  logic [N_CONTEXTS-1:0][WORD_ADDR_W-1:0] stream_addr;
  logic [N_CONTEXTS-1:0] first_read;
  logic [N_CONTEXTS-1:0][WORD_ADDR_W-1:0] first_addr;
  logic [N_CONTEXTS-1:0] stream_return;
  logic [N_CONTEXTS-1:0] first_return;
  logic [WORD_W-1:0] rdata;

  krk_integrator_weights u_weights (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stream_slot_o  (stream_slot),
      .first_slot_o   (first_slot),
      .stream_read_i  (stream_read),
      .stream_addr_i  (stream_addr),
      .first_read_i   (first_read),
      .first_addr_i   (first_addr),
      .rdata_o        (rdata),
      .stream_return_o(stream_return),
      .first_return_o (first_return),
      .host_req_i     (weight_req_i),
      .host_rsp_o     (weight_rsp_o)
  );

  for (genvar c = 0; c < N_CONTEXTS; c++) begin : g_context
    assign head[c] = head_valid && !head_entry.refused && !head_entry.retired &&
        head_entry.context_id == CONTEXT_W'(c);
    assign pop[c] = head[c] && done[c];

    krk_integrator_context u_context (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .sample_valid_i (sample_i.valid),
        .sample_taint_i (sample_i.taint),
        .tag_time_i     (tag_i.now),
        .tag_epoch_i    (tag_i.epoch),
        .tag_jump_i     (tag_i.load),
        .retire_check_i (retire_check),
        .load_time_i    (load_time),
        .mult_i_i       (mult_i_q),
        .mult_q_i       (mult_q_q),
        .book_i         (book[c]),
        .window_i       (window),
        .status_o       (status[c]),
        .retire_run_o   (retire_run[c]),
        .retire_book_o  (retire_book[c]),
        .head_i         (head[c]),
        .pop_i          (pop[c]),
        .done_o         (done[c]),
        .ending_o       (ending[c]),
        .meta_o         (meta[c]),
        .acc_i_o        (acc_i[c]),
        .acc_q_o        (acc_q[c]),
        .stream_slot_i  (stream_slot[c]),
        .first_slot_i   (first_slot[c]),
        .stream_read_o  (stream_read[c]),
        .stream_addr_o  (stream_addr[c]),
        .first_read_o   (first_read[c]),
        .first_addr_o   (first_addr[c]),
        .stream_return_i(stream_return[c]),
        .first_return_i (first_return[c]),
        .rdata_i        (rdata)
    );

    assign context_busy_o[c] = status[c].busy;
  end

  // Pace refused and retired results by the records the channel owes to the
  // record path and by the gap since the last result
  logic [OWED_W-1:0] owed_q;
  logic [PACE_GAP_W-1:0] gap_q;
  logic pace_open;
  logic window_waiting;
  logic paced_go;

  assign pace_open = owed_q <= OWED_W'(PACE_OWED) && gap_q == PACE_GAP_W'(PACE_GAP);
  assign window_waiting = |done || |ending;
  assign paced_go = pace_open || window_waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      gap_q  <= PACE_GAP_W'(PACE_GAP);
    end else begin
      owed_q <= owed_q + OWED_W'(result_o.valid) - OWED_W'(credit_i);
      if (result_o.valid) begin
        gap_q <= PACE_GAP_W'(1);
      end else if (gap_q != PACE_GAP_W'(PACE_GAP)) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // Send the oldest result once it is complete. A window result that is
  // complete or nearly so releases the held refused and retired results at once.
  window_meta_t head_meta;
  logic head_paced;

  assign head_paced = head_entry.refused || head_entry.retired;
  assign head_retired_leaves = head_valid && head_entry.retired && !take && paced_go;
  assign head_done = head_entry.retired ? !take && paced_go :
      head_entry.refused ? paced_go : done[head_entry.context_id];
  assign head_meta = meta[head_entry.context_id];

  always_comb begin
    result_o = '0;
    result_o.valid = head_valid && head_done;
    result_o.tag = {channel_i, head_entry.serial};
    result_o.loads = count_load(head_entry.loads, time_i.load);
    if (head_paced) begin
      result_o.epoch = head_entry.epoch;
      result_o.open_time = head_entry.open_time;
      result_o.flags.erasure = 1'b1;
      result_o.flags.refused = 1'b1;
      result_o.flags.sync = head_entry.retired;
    end else begin
      result_o.tag = {channel_i, head_meta.serial};
      result_o.epoch = head_meta.epoch;
      result_o.open_time = head_meta.open_time;
      result_o.flags.taint = head_meta.taint;
      result_o.flags.invalid = head_meta.invalid;
      result_o.flags.sync = head_meta.sync;
      result_o.flags.late = head_meta.late;
      result_o.acc_i = acc_i[head_entry.context_id];
      result_o.acc_q = acc_q[head_entry.context_id];
    end
  end

  assign order_count_o = order_count;

  logic unused_inputs;
  assign unused_inputs = ^{
    acq_i.id, time_i.now[TS_W-1:OPEN_TIME_W], head_entry.seq, prior_tag_i.epoch,
    prior_tag_i.now[OPEN_TIME_W-1:DEADLINE_W]
  };

  // Order store and booking invariants
  logic [1:0] busy_count;
  assign busy_count = 2'(status[0].busy) + 2'(status[1].busy);

  `KRK_ASSERT_KNOWN(acq_valid_known, acq_i.valid, clk_i, rst_ni)
  `KRK_ASSERT(ready_low_when_full, order_count == ORDER_COUNT_W'(ACQ_ORDER_DEPTH) |-> !acq_ready_o,
              clk_i, rst_ni)
  `KRK_ASSERT(busy_contexts_in_order_store, ORDER_COUNT_W'(busy_count) <= order_count, clk_i,
              rst_ni)
  `KRK_ASSERT(
      head_context_busy,
      head_valid && !head_entry.refused && !head_entry.retired |-> status[head_entry.context_id].busy,
      clk_i, rst_ni)
  `KRK_ASSERT(retired_leave_alone, head_retired_leaves |-> !refuse, clk_i, rst_ni)
  `KRK_ASSERT(credit_owed, OWED_W'(credit_i) <= owed_q, clk_i, rst_ni)
  `KRK_ASSERT(owed_bounded, owed_q <= OWED_W'(OWED_MAX), clk_i, rst_ni)
  `KRK_ASSERT(stranded_not_booked, stranded |-> book == '0 && !error_d.valid, clk_i, rst_ni)
  `KRK_ASSERT(loads_saturate, result_o.valid |-> result_o.loads <= load_count_t'(LOAD_COUNT_MAX),
              clk_i, rst_ni)
  `KRK_ASSERT(one_booking, $onehot0(book), clk_i, rst_ni)
  `KRK_ASSERT(refusal_reported, refuse |=> error_o.valid, clk_i, rst_ni)
  `KRK_COVER(both_contexts_busy, status[0].busy && status[1].busy, clk_i, rst_ni)
  `KRK_COVER(refused_for_contexts, take && length_ok && span_ok && !pick_valid, clk_i, rst_ni)
  `KRK_COVER(held_result, done[0] && done[1], clk_i, rst_ni)
  `KRK_COVER(retired_run, |retire_run, clk_i, rst_ni)
  `KRK_COVER(retired_booking, |retire_book, clk_i, rst_ni)
  `KRK_COVER(stranded_retired, stranded, clk_i, rst_ni)
  `KRK_COVER(paced_held, head_valid && head_paced && !paced_go, clk_i, rst_ni)
  `KRK_COVER(paced_released_by_window, head_valid && head_paced && !pace_open && window_waiting,
             clk_i, rst_ni)

  // Result order
`ifndef SYNTHESIS
  logic window_leaves;
  assign window_leaves = head_valid && head_done && !head_entry.refused && !head_entry.retired;
`endif

  `KRK_ASSERT(order_pointers_match_count,
              write_ptr_q == OrderPtrW'(read_ptr_q + OrderPtrW'(order_count)), clk_i, rst_ni)
  `KRK_ASSERT(result_matches_head_entry, !window_leaves || head_meta.serial == head_entry.serial,
              clk_i, rst_ni)

endmodule
