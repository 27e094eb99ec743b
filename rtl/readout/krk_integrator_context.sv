// Integrator window context

`include "krk_assert.svh"

module krk_integrator_context
  import krk_pkg::*;
  import krk_integrator_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              sample_valid_i,
    input  logic                              sample_taint_i,
    input  open_time_t                        tag_time_i,
    input  epoch_t                            tag_epoch_i,
    input  logic                              tag_jump_i,
    input  logic                              retire_check_i,
    input  deadline_t                         load_time_i,
    input  logic signed     [      MIX_W-1:0] mult_i_i,
    input  logic signed     [      MIX_W-1:0] mult_q_i,
    input  logic                              book_i,
    input  window_t                           window_i,
    output context_status_t                   status_o,
    output logic                              retire_run_o,
    output logic                              retire_book_o,
    input  logic                              head_i,
    input  logic                              pop_i,
    output logic                              done_o,
    output logic                              ending_o,
    output window_meta_t                      meta_o,
    output logic signed     [      ACC_W-1:0] acc_i_o,
    output logic signed     [      ACC_W-1:0] acc_q_o,
    input  logic                              stream_slot_i,
    input  logic                              first_slot_i,
    output logic                              stream_read_o,
    output logic            [WORD_ADDR_W-1:0] stream_addr_o,
    output logic                              first_read_o,
    output logic            [WORD_ADDR_W-1:0] first_addr_o,
    input  logic                              stream_return_i,
    input  logic                              first_return_i,
    input  logic            [     WORD_W-1:0] rdata_i
);

  localparam int WeightBits = 2 * WEIGHT_W;

  function automatic logic signed [ACC_W-1:0] widen(logic signed [PRODUCT_W-1:0] product);
    return {{(ACC_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product};
  endfunction

  function automatic logic [AGE_W-1:0] age_step(logic [AGE_W-1:0] age);
    return age >= AGE_W'(OPEN_AGE) ? age : age + 1'b1;
  endfunction

  // Run slot: the window being integrated, or the next one waiting to open
  logic run_valid_q, run_valid_d;
  logic run_open_q, run_open_d;
  window_t run_q, run_d;
  logic [AGE_W-1:0] run_age_q, run_age_d;
  logic run_sync_q, run_sync_d;
  logic run_due_q, run_due_d;
  window_meta_t run_meta_q, run_meta_d;
  logic [LENGTH_W-1:0] remaining_q, remaining_d;
  logic [LANE_W-1:0] lane_q, lane_d;

  // Booking slot
  logic book_valid_q, book_valid_d;
  window_t book_q, book_d;
  logic [AGE_W-1:0] book_age_q, book_age_d;
  logic book_sync_q, book_sync_d;
  logic book_due_q, book_due_d;

  // Ended window whose result has not left
  logic pend_valid_q, pend_valid_d;
  logic [ORDER_SEQ_W-1:0] pend_seq_q, pend_seq_d;
  deadline_t pend_end_q, pend_end_d;
  window_meta_t pend_meta_q, pend_meta_d;

  // Weight words
  logic [WORD_W-1:0] first_word_q, first_word_d;
  logic first_valid_q, first_valid_d;
  logic [WORD_W-1:0] next_word_q, next_word_d;
  logic next_valid_q, next_valid_d;
  logic [WORD_W-1:0] word_q, word_d;
  logic [WORD_ADDR_W-1:0] fetch_addr_q, fetch_addr_d;
  logic [WORD_ADDR_W-1:0] fetch_left_q, fetch_left_d;

  // Multiply and accumulate stages
  logic mult_valid_q, mult_first_q, mult_last_q;
  logic [LANE_W-1:0] mult_lane_q;
  logic acc_valid_q, acc_first_q, acc_last_q;
  logic signed [PRODUCT_W-1:0] prod_ii_q, prod_qq_q, prod_iq_q, prod_qi_q;
  logic signed [PRODUCT_W-1:0] prod_ii_d, prod_qq_d, prod_iq_d, prod_qi_d;
  logic signed [MIX_W+WEIGHT_W-1:0] full_ii, full_qq, full_iq, full_qi;
  logic signed [ACC_W-1:0] acc_i_q, acc_i_d;
  logic signed [ACC_W-1:0] acc_q_q, acc_q_d;
  logic done_q, done_d;

  deadline_t tag_cycle;
  logic run_waiting;
  logic run_reached;
  logic book_reached;
  logic open_allowed;
  logic open_now;
  logic take;
  logic last;
  logic next_word_use;
  logic [LANE_W-1:0] lane;
  window_meta_t window_meta;
  logic enter_run;
  logic [BASE_W-1:0] entering_base;
  logic [LENGTH_W-1:0] entering_length;
  logic first_target_valid;
  logic retire_run;
  logic retire_book;
  weight_t weight;

  // Retire waiting windows that a backward load left far ahead
  assign retire_run = retire_check_i && run_valid_q && !run_open_q && far_ahead(
      run_q.deadline, load_time_i
  );
  assign retire_book = retire_check_i && book_valid_q && far_ahead(book_q.deadline, load_time_i);

  assign tag_cycle = tag_time_i[DEADLINE_W-1:0];

  // Hold a deadline as reached from the first sample that may open the
  // window and has reached it. A window kept at a load can lie just under
  // 2^31 cycles behind the new timestamp, and without the due bit its
  // deadline would read as not reached again after a few cycles.
  assign run_reached = run_due_q || (run_age_q >= AGE_W'(OPEN_AGE) && time_reached(
      tag_cycle, run_q.deadline
  ));
  assign book_reached = book_due_q || (book_age_q >= AGE_W'(OPEN_AGE) && time_reached(
      tag_cycle, book_q.deadline
  ));

  // Decide whether the waiting window opens on this sample. A booking that a
  // retirement moves up has no first word yet and opens once the word is back.
  assign run_waiting = run_valid_q && !run_open_q;
  assign open_allowed = run_waiting && run_reached && (!pend_valid_q || head_i) && !retire_run;
  assign open_now = open_allowed && first_valid_q;
  assign take = (run_valid_q && run_open_q) || open_now;
  assign last = run_valid_q && run_open_q && remaining_q == LENGTH_W'(1);
  assign next_word_use = run_valid_q && run_open_q && lane_q == '0;
  assign lane = open_now ? '0 : lane_q;

  // Collect the window flags up to and including this sample
  always_comb begin
    if (open_now) begin
      window_meta.serial    = run_q.serial;
      window_meta.epoch     = tag_epoch_i;
      window_meta.open_time = tag_time_i;
      window_meta.taint     = sample_taint_i;
      window_meta.invalid   = !sample_valid_i;
      window_meta.sync      = run_sync_q || tag_jump_i;
      window_meta.late      = run_q.late || tag_cycle != run_q.deadline;
    end else begin
      window_meta = run_meta_q;
      window_meta.taint = run_meta_q.taint || sample_taint_i;
      window_meta.invalid = run_meta_q.invalid || !sample_valid_i;
      window_meta.sync = run_meta_q.sync || tag_jump_i;
    end
  end

  // Advance the run and booking slots
  always_comb begin
    run_valid_d = run_valid_q;
    run_open_d = run_open_q || open_now;
    run_d = run_q;
    run_age_d = age_step(run_age_q);
    run_sync_d = run_sync_q || (tag_jump_i && run_age_q >= AGE_W'(OPEN_AGE));
    run_due_d = run_waiting && run_reached && !open_now;
    run_meta_d = take ? window_meta : run_meta_q;
    remaining_d = remaining_q;
    lane_d = take ? lane + 1'b1 : lane_q;
    book_valid_d = book_valid_q;
    book_d = book_q;
    book_age_d = age_step(book_age_q);
    book_sync_d = book_sync_q || (tag_jump_i && book_age_q >= AGE_W'(OPEN_AGE));
    book_due_d = book_valid_q && book_reached && !retire_book;
    enter_run = 1'b0;
    entering_base = window_i.base;
    entering_length = window_i.length;

    if (open_now) begin
      run_d.end_time = tag_cycle + DEADLINE_W'(run_q.length);
      remaining_d = run_q.length - 1'b1;
    end else if (take) begin
      remaining_d = remaining_q - 1'b1;
    end

    // Move the booked window up when the run window takes its last sample
    if (last) begin
      run_valid_d = book_valid_q;
      run_open_d = 1'b0;
      run_d = book_q;
      run_age_d = book_age_d;
      run_sync_d = book_sync_d;
      run_due_d = book_due_d;
      book_valid_d = 1'b0;
      book_due_d = 1'b0;
      enter_run = book_valid_q;
      entering_base = book_q.base;
      entering_length = book_q.length;
    end

    // Drop retired windows, moving a booking that stays up into the run slot
    if (retire_run) begin
      run_valid_d = book_valid_q && !retire_book;
      run_open_d = 1'b0;
      run_d = book_q;
      run_age_d = book_age_d;
      run_sync_d = book_sync_d;
      run_due_d = book_due_d;
      book_valid_d = 1'b0;
      book_due_d = 1'b0;
      enter_run = book_valid_q && !retire_book;
      entering_base = book_q.base;
      entering_length = book_q.length;
    end else if (retire_book) begin
      book_valid_d = 1'b0;
      if (last) begin
        run_valid_d = 1'b0;
        enter_run   = 1'b0;
      end
    end

    // Place a new booking
    if (book_i) begin
      if (!run_valid_d) begin
        run_valid_d = 1'b1;
        run_open_d = 1'b0;
        run_d = window_i;
        run_age_d = AGE_W'(1);
        run_sync_d = 1'b0;
        run_due_d = 1'b0;
        enter_run = 1'b1;
        entering_base = window_i.base;
        entering_length = window_i.length;
      end else begin
        book_valid_d = 1'b1;
        book_d = window_i;
        book_age_d = AGE_W'(1);
        book_sync_d = 1'b0;
        book_due_d = 1'b0;
      end
    end
  end

  // Keep the ended window until its result leaves
  always_comb begin
    pend_valid_d = pend_valid_q && !pop_i;
    pend_seq_d   = pend_seq_q;
    pend_end_d   = pend_end_q;
    pend_meta_d  = pend_meta_q;
    if (last) begin
      pend_valid_d = 1'b1;
      pend_seq_d   = run_q.seq;
      pend_end_d   = run_q.end_time;
      pend_meta_d  = window_meta;
    end
  end

  // Fetch the first word of the next window to open. No read starts in a
  // retiring cycle, and a word for a retired window is dropped.
  assign first_target_valid = run_waiting || book_valid_q;
  assign first_read_o = first_slot_i && first_target_valid && !first_valid_q && !retire_run &&
      !retire_book;
  assign first_addr_o = run_waiting ? run_q.base : book_q.base;

  always_comb begin
    first_word_d  = first_word_q;
    first_valid_d = first_valid_q;
    if (first_return_i) begin
      first_word_d  = rdata_i;
      first_valid_d = 1'b1;
    end
    if (open_now || retire_run || (retire_book && !run_waiting)) begin
      first_valid_d = 1'b0;
    end
  end

  // Stream the following words, one ahead of the word in use
  assign stream_read_o = stream_slot_i && run_valid_q && fetch_left_q != '0 &&
      (!next_valid_q || next_word_use) && !retire_run;
  assign stream_addr_o = fetch_addr_q;

  always_comb begin
    fetch_addr_d = fetch_addr_q;
    fetch_left_d = fetch_left_q;
    if (stream_read_o) begin
      fetch_addr_d = fetch_addr_q + 1'b1;
      fetch_left_d = fetch_left_q - 1'b1;
    end
    if (enter_run) begin
      fetch_addr_d = entering_base + 1'b1;
      fetch_left_d = WORD_ADDR_W'((entering_length - 1'b1) >> LANE_W);
    end
  end

  // Load the word for the multiplier, bypassing a word that returns just in time
  always_comb begin
    next_word_d  = next_word_q;
    next_valid_d = next_valid_q;
    word_d       = word_q;
    if (stream_return_i) begin
      if (next_word_use && !next_valid_q) begin
        word_d = rdata_i;
      end else begin
        next_word_d  = rdata_i;
        next_valid_d = 1'b1;
        if (next_word_use) begin
          word_d = next_word_q;
        end
      end
    end else if (next_word_use) begin
      word_d = next_word_q;
      next_valid_d = 1'b0;
    end
    if (open_now) begin
      word_d = first_word_q;
    end
    if (retire_run) begin
      next_valid_d = 1'b0;
    end
  end

  // Multiply the sample by its weight and drop the mixer's fraction bits
  assign weight = word_q[mult_lane_q*WeightBits+:WeightBits];
  assign full_ii = mult_i_i * weight.i;
  assign full_qq = mult_q_i * weight.q;
  assign full_iq = mult_i_i * weight.q;
  assign full_qi = mult_q_i * weight.i;
  assign prod_ii_d = PRODUCT_W'(full_ii >>> MIX_FRACTION);
  assign prod_qq_d = PRODUCT_W'(full_qq >>> MIX_FRACTION);
  assign prod_iq_d = PRODUCT_W'(full_iq >>> MIX_FRACTION);
  assign prod_qi_d = PRODUCT_W'(full_qi >>> MIX_FRACTION);

  // Accumulate, starting afresh on the first sample. The dropped fractions of
  // a difference cancel on average, while those of a sum lose one LSB on
  // average, so the sum gets it back.
  always_comb begin
    acc_i_d = acc_i_q;
    acc_q_d = acc_q_q;
    if (acc_valid_q) begin
      acc_i_d = (acc_first_q ? '0 : acc_i_q) + widen(prod_ii_q) - widen(prod_qq_q);
      acc_q_d = (acc_first_q ? '0 : acc_q_q) + widen(prod_iq_q) + widen(prod_qi_q) + ACC_W'(1);
    end
  end

  assign done_d = (done_q && !pop_i) || (acc_valid_q && acc_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      run_open_q <= 1'b0;
      run_age_q <= '0;
      run_sync_q <= 1'b0;
      run_due_q <= 1'b0;
      remaining_q <= '0;
      lane_q <= '0;
      book_valid_q <= 1'b0;
      book_age_q <= '0;
      book_sync_q <= 1'b0;
      book_due_q <= 1'b0;
      pend_valid_q <= 1'b0;
      first_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      fetch_addr_q <= '0;
      fetch_left_q <= '0;
      mult_valid_q <= 1'b0;
      mult_first_q <= 1'b0;
      mult_last_q <= 1'b0;
      mult_lane_q <= '0;
      acc_valid_q <= 1'b0;
      acc_first_q <= 1'b0;
      acc_last_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      run_valid_q <= run_valid_d;
      run_open_q <= run_open_d;
      run_age_q <= run_age_d;
      run_sync_q <= run_sync_d;
      run_due_q <= run_due_d;
      remaining_q <= remaining_d;
      lane_q <= lane_d;
      book_valid_q <= book_valid_d;
      book_age_q <= book_age_d;
      book_sync_q <= book_sync_d;
      book_due_q <= book_due_d;
      pend_valid_q <= pend_valid_d;
      first_valid_q <= first_valid_d;
      next_valid_q <= next_valid_d;
      fetch_addr_q <= fetch_addr_d;
      fetch_left_q <= fetch_left_d;
      mult_valid_q <= take;
      mult_first_q <= open_now;
      mult_last_q <= last;
      mult_lane_q <= lane;
      acc_valid_q <= mult_valid_q;
      acc_first_q <= mult_first_q;
      acc_last_q <= mult_last_q;
      done_q <= done_d;
    end
  end

  always_ff @(posedge clk_i) begin
    run_q <= run_d;
    run_meta_q <= run_meta_d;
    book_q <= book_d;
    pend_seq_q <= pend_seq_d;
    pend_end_q <= pend_end_d;
    pend_meta_q <= pend_meta_d;
    first_word_q <= first_word_d;
    next_word_q <= next_word_d;
    word_q <= word_d;
    prod_ii_q <= prod_ii_d;
    prod_qq_q <= prod_qq_d;
    prod_iq_q <= prod_iq_d;
    prod_qi_q <= prod_qi_d;
    acc_i_q <= acc_i_d;
    acc_q_q <= acc_q_d;
  end

  // Report state to the booking logic
  assign status_o.busy = pend_valid_q || run_valid_q;
  assign status_o.book_free = !book_valid_q;
  assign status_o.newest_end = book_valid_q ? book_q.end_time :
      run_valid_q ? run_q.end_time : pend_end_q;
  assign status_o.newest_seq = book_valid_q ? book_q.seq : run_valid_q ? run_q.seq : pend_seq_q;
  assign status_o.held[HELD_PEND] = '{
          valid: pend_valid_q,
          opened: 1'b1,
          seq: pend_seq_q,
          end_time: pend_end_q
      };
  assign status_o.held[HELD_RUN] = '{
          valid: run_valid_q,
          opened: run_open_q,
          seq: run_q.seq,
          end_time: run_q.end_time
      };
  assign status_o.held[HELD_BOOK] = '{
          valid: book_valid_q,
          opened: 1'b0,
          seq: book_q.seq,
          end_time: book_q.end_time
      };
  assign retire_run_o = retire_run;
  assign retire_book_o = retire_book;

  assign done_o = done_q;
  assign ending_o = (run_valid_q && run_open_q && remaining_q <= LENGTH_W'(PACE_AHEAD)) ||
      mult_last_q || acc_last_q;
  assign meta_o = pend_meta_q;
  assign acc_i_o = acc_i_q;
  assign acc_q_o = acc_q_q;

  // First word read again after a retirement
`ifndef SYNTHESIS
  logic refetch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refetch_q <= 1'b0;
    end else if (retire_run) begin
      refetch_q <= enter_run;
    end else if (first_return_i) begin
      refetch_q <= 1'b0;
    end
  end
`endif

  // Slot, word and result invariants
  `KRK_ASSERT(book_only_when_free, book_i |-> !book_valid_q, clk_i, rst_ni)
  `KRK_ASSERT(book_needs_run, book_valid_q |-> run_valid_q, clk_i, rst_ni)
  `KRK_ASSERT(first_word_ready_at_open, open_allowed |-> first_valid_q || refetch_q, clk_i, rst_ni)
  `KRK_ASSERT(open_holds_first_word, open_now |-> first_valid_q && !refetch_q, clk_i, rst_ni)
  `KRK_ASSERT(next_word_ready, next_word_use |-> next_valid_q || stream_return_i, clk_i, rst_ni)
  `KRK_ASSERT(next_word_not_lost, stream_return_i |-> !next_valid_q || next_word_use, clk_i, rst_ni)
  `KRK_ASSERT(first_word_not_lost, first_return_i |-> !first_valid_q && first_target_valid, clk_i,
              rst_ni)
  `KRK_ASSERT(fetch_done_at_end, last |-> fetch_left_q == '0, clk_i, rst_ni)
  `KRK_ASSERT(one_pending_result, last |-> !pend_valid_q, clk_i, rst_ni)
  `KRK_ASSERT(pop_only_done, pop_i |-> done_q && pend_valid_q, clk_i, rst_ni)
  `KRK_ASSERT(result_not_overwritten, acc_valid_q && acc_last_q |-> !done_q, clk_i, rst_ni)
  `KRK_ASSERT(accumulator_free_at_open, acc_valid_q && acc_first_q |-> !done_q || pop_i, clk_i,
              rst_ni)
  `KRK_ASSERT(retire_only_waiting, retire_run |-> !open_now && !last, clk_i, rst_ni)
  `KRK_COVER(retire_with_booking_kept, retire_run && book_valid_q && !retire_book, clk_i, rst_ni)
  `KRK_COVER(open_late, open_now && tag_cycle != run_q.deadline, clk_i, rst_ni)
  `KRK_COVER(open_behind_pending, open_now && pend_valid_q, clk_i, rst_ni)
  `KRK_COVER(open_waits_for_result, run_waiting && run_reached && pend_valid_q && !head_i, clk_i,
             rst_ni)
  `KRK_COVER(word_bypass, next_word_use && stream_return_i && !next_valid_q, clk_i, rst_ni)
  `KRK_COVER(open_waits_for_word, open_allowed && !first_valid_q, clk_i, rst_ni)

  // Due deadlines after a load
`ifndef SYNTHESIS
  logic run_due_waiting;
  logic book_due_held;
  assign run_due_waiting = run_waiting && run_due_q;
  assign book_due_held   = book_valid_q && book_due_q;

  function automatic logic kept_at_load(deadline_t deadline);
    deadline_t ahead;
    ahead = deadline - load_time_i;
    return ahead <= DEADLINE_W'(ACQ_LEAD) || ahead > DEADLINE_HALF;
  endfunction
`endif

  `KRK_ASSERT(run_kept_near_or_behind,
              retire_check_i && run_waiting && !retire_run |-> kept_at_load(run_q.deadline), clk_i,
              rst_ni)
  `KRK_ASSERT(booking_kept_near_or_behind,
              retire_check_i && book_valid_q && !retire_book |-> kept_at_load(book_q.deadline),
              clk_i, rst_ni)
  `KRK_ASSERT(run_due_only_waiting, run_due_q |-> run_waiting && run_age_q >= AGE_W'(OPEN_AGE),
              clk_i, rst_ni)
  `KRK_ASSERT(booking_due_only_held, book_due_q |-> book_valid_q && book_age_q >= AGE_W'(OPEN_AGE),
              clk_i, rst_ni)
  `KRK_ASSERT(run_due_until_open, run_due_waiting && !retire_run && !open_now |=> run_due_waiting,
              clk_i, rst_ni)
  `KRK_ASSERT(booking_due_carried,
              book_due_held && !retire_book |=> book_due_held || run_due_waiting, clk_i, rst_ni)
  `KRK_ASSERT(
      due_window_opens_when_free,
      run_due_waiting && (!pend_valid_q || head_i) && first_valid_q && !retire_run |-> open_now,
      clk_i, rst_ni)
  `KRK_COVER(retire_half_range,
             retire_check_i && run_waiting && run_q.deadline - load_time_i == DEADLINE_HALF, clk_i,
             rst_ni)
  `KRK_COVER(open_due_after_lapse, open_now && !time_reached(tag_cycle, run_q.deadline), clk_i,
             rst_ni)
  `KRK_COVER(booking_due_carried_up, book_due_held && last, clk_i, rst_ni)

  // Ended window
`ifndef SYNTHESIS
  logic [2:0] ended_stage;
  assign ended_stage = {mult_valid_q && mult_last_q, acc_valid_q && acc_last_q, done_q};
`endif

  `KRK_ASSERT(ended_window_in_one_stage, pend_valid_q == $onehot(ended_stage), clk_i, rst_ni)
  `KRK_ASSERT(
      ended_window_leaves_first,
      !(pend_valid_q && run_valid_q && run_open_q) || (head_i && remaining_q > LENGTH_W'(3)),
      clk_i, rst_ni)

endmodule
