// Integrator order store proof harness

module krk_integrator_formal
  import krk_pkg::*;
  import krk_integrator_pkg::*;
(
    input logic                          clk_i,
    input logic [ $bits(time_info_t)-1:0] time_bits_i,
    input logic [$bits(sample_tag_t)-1:0] tag_bits_i,
    input logic [$bits(cplx_sample_t)-1:0] sample_bits_i,
    input logic [ $bits(acq_event_t)-1:0] acq_bits_i,
    input logic [   $bits(reg_req_t)-1:0] weight_req_bits_i,
    input logic [$bits(record_credit_t)-1:0] credit_bits_i
);

  localparam int Depth = ACQ_ORDER_DEPTH;
  localparam int PtrW = $clog2(Depth);
  localparam int Held = 3;

  // Hold reset for the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  time_info_t time_info;
  sample_tag_t tag;
  cplx_sample_t sample;
  acq_event_t acq;
  reg_req_t weight_req;

  assign time_info = time_bits_i;
  assign tag = tag_bits_i;
  assign sample = sample_bits_i;
  assign acq = acq_bits_i;
  assign weight_req = weight_req_bits_i;

  logic acq_ready;
  reg_rsp_t weight_rsp;
  window_result_t result;
  error_event_t error;
  logic [N_CONTEXTS-1:0] context_busy;
  logic [ORDER_COUNT_W-1:0] order_count;

  // The first stage of the shared tag line holds the timestamp and load of
  // the last cycle. Credits are free, up to the records the channel owes.
  sample_tag_t prior_tag;
  record_credit_t credit;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      prior_tag.load <= 1'b0;
    end else begin
      prior_tag.load <= time_info.load;
    end
  end

  always_ff @(posedge clk_i) begin
    prior_tag.now   <= time_info.now[OPEN_TIME_W-1:0];
    prior_tag.epoch <= '0;
  end

  assign credit = record_credit_t'(credit_bits_i);

  credit_owed :
  assume property (@(posedge clk_i) disable iff (!rst_n) OWED_W'(credit) <= dut.owed_q);

  krk_integrator dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .channel_i     (CHANNEL_W'(5)),
      .time_i        (time_info),
      .prior_tag_i   (prior_tag),
      .tag_i         (tag),
      .sample_i      (sample),
      .acq_i         (acq),
      .acq_ready_o   (acq_ready),
      .weight_req_i  (weight_req),
      .weight_rsp_o  (weight_rsp),
      .result_o      (result),
      .credit_i      (credit),
      .error_o       (error),
      .context_busy_o(context_busy),
      .order_count_o (order_count)
  );

  // ---------------------------------------------------------------------------
  // Reference order
  // ---------------------------------------------------------------------------

  // Every acquire taken joins the back of a ring, and every result must
  // carry the serial at its front. Refusal comes from the design, because
  // booking is not what this proof checks.
  typedef struct packed {
    logic [SERIAL_W-1:0] serial;
    logic refused;
    logic stranded;
  } taken_t;

  logic take;
  logic [ORDER_COUNT_W-1:0] count_q;
  logic [PtrW-1:0] front_q;
  logic [PtrW-1:0] back_q;
  taken_t [Depth-1:0] ring_q;
  taken_t front;

  assign take  = acq.valid && acq_ready;
  assign front = ring_q[front_q];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      front_q <= '0;
      back_q  <= '0;
    end else begin
      count_q <= count_q + ORDER_COUNT_W'(take) - ORDER_COUNT_W'(result.valid);
      if (take) back_q <= back_q + 1'b1;
      if (result.valid) front_q <= front_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      ring_q[back_q] <= '{serial: acq.payload.serial, refused: dut.refuse, stranded: dut.stranded};
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // One result per acquire taken, for the oldest one without a result
  result_for_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !result.valid || (count_q != '0 && result.tag == {CHANNEL_W'(5), front.serial}));

  // A refused acquire yields a flagged result
  refused_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !result.valid || !front.refused || (result.flags.refused && result.flags.erasure));

  // The store holds every acquire taken and not yet answered
  store_holds_all :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      order_count == count_q && count_q <= ORDER_COUNT_W'(Depth) &&
      (acq_ready == 1'b0 || count_q != ORDER_COUNT_W'(Depth)));

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic valid;
    logic [ORDER_SEQ_W-1:0] seq;
    logic [SERIAL_W-1:0] serial;
  } held_view_t;

  held_view_t held[N_CONTEXTS][Held];
  logic [N_CONTEXTS-1:0] pipeline_ok;
  logic store_ok;
  logic [N_CONTEXTS-1:0] contexts_ok;

  for (genvar c = 0; c < N_CONTEXTS; c++) begin : g_view
    assign held[c][0] = '{
            valid: dut.g_context[c].u_context.pend_valid_q,
            seq: dut.g_context[c].u_context.pend_seq_q,
            serial: dut.g_context[c].u_context.pend_meta_q.serial
        };
    assign held[c][1] = '{
            valid: dut.g_context[c].u_context.run_valid_q,
            seq: dut.g_context[c].u_context.run_q.seq,
            serial: dut.g_context[c].u_context.run_q.serial
        };
    assign held[c][2] = '{
            valid: dut.g_context[c].u_context.book_valid_q,
            seq: dut.g_context[c].u_context.book_q.seq,
            serial: dut.g_context[c].u_context.book_q.serial
        };

    // An ended window sits in exactly one stage between its last sample and
    // its result, and a window that opened behind it runs long enough for
    // that result to leave first
    always_comb begin
      logic mult_last;
      logic acc_last;
      logic done;
      logic pend;
      logic run_open;
      logic [LENGTH_W-1:0] remaining;
      logic head_is_pend;
      order_entry_t first;
      mult_last = dut.g_context[c].u_context.mult_valid_q && dut.g_context[c].u_context.mult_last_q;
      acc_last = dut.g_context[c].u_context.acc_valid_q && dut.g_context[c].u_context.acc_last_q;
      done = dut.g_context[c].u_context.done_q;
      pend = dut.g_context[c].u_context.pend_valid_q;
      run_open = dut.g_context[c].u_context.run_valid_q && dut.g_context[c].u_context.run_open_q;
      remaining = dut.g_context[c].u_context.remaining_q;
      first = dut.order_q[dut.read_ptr_q];
      head_is_pend = dut.order_count != '0 && !first.refused && !first.retired &&
          first.context_id == CONTEXT_W'(c) && first.seq == dut.g_context[c].u_context.pend_seq_q;
      pipeline_ok[c] = pend == (32'(mult_last) + 32'(acc_last) + 32'(done) == 1) &&
          (32'(mult_last) + 32'(acc_last) + 32'(done) <= 1) &&
          (!dut.g_context[c].u_context.mult_last_q || dut.g_context[c].u_context.mult_valid_q) &&
          (!dut.g_context[c].u_context.acc_last_q || dut.g_context[c].u_context.acc_valid_q) &&
          (!dut.g_context[c].u_context.book_valid_q || dut.g_context[c].u_context.run_valid_q) &&
          (!dut.g_context[c].u_context.run_valid_q ||
           dut.g_context[c].u_context.run_q.length >= LENGTH_W'(WINDOW_MIN)) &&
          (!dut.g_context[c].u_context.book_valid_q ||
           dut.g_context[c].u_context.book_q.length >= LENGTH_W'(WINDOW_MIN)) &&
          (!run_open ||
           dut.g_context[c].u_context.run_meta_q.serial == dut.g_context[c].u_context.run_q.serial) &&
          (!(pend && run_open) || (head_is_pend &&
              remaining >= LENGTH_W'(done ? 40 : acc_last ? 41 : 42)));
    end
  end

  // The store matches the reference ring, accepted entries carry consecutive
  // sequence numbers, and the live entries of each context are its held
  // windows, which sit in the order of their sequence numbers
  logic [Depth-1:0] in_store;
  logic [Depth-1:0] accepted;
  logic [PtrW-1:0] place[Depth];

  for (genvar e = 0; e < Depth; e++) begin : g_place
    assign place[e] = PtrW'(PtrW'(e) - dut.read_ptr_q);
    assign in_store[e] = ORDER_COUNT_W'(place[e]) < count_q;
    assign accepted[e] = in_store[e] && !dut.order_q[e].refused && !ring_q[e].stranded;
  end

  always_comb begin
    store_ok = dut.order_count == count_q && count_q <= ORDER_COUNT_W'(Depth) &&
        dut.write_ptr_q == back_q && dut.read_ptr_q == front_q &&
        back_q == PtrW'(front_q + count_q[PtrW-1:0]);
    for (int e = 0; e < Depth; e++) begin
      logic [ORDER_SEQ_W-1:0] newer;
      newer = '0;
      for (int f = 0; f < Depth; f++) begin
        if (accepted[f] && place[f] >= place[e]) newer = newer + 1'b1;
      end
      if (in_store[e] && (dut.order_q[e].serial != ring_q[e].serial ||
          dut.order_q[e].refused != ring_q[e].refused ||
          (ring_q[e].stranded && !dut.order_q[e].retired))) begin
        store_ok = 1'b0;
      end
      if (accepted[e] && dut.order_q[e].seq != ORDER_SEQ_W'(dut.seq_q - newer)) begin
        store_ok = 1'b0;
      end
    end
  end

  // Follow the store entry of every held window as it moves from the
  // booking slot to the run slot and on to the ended slot of its context
  for (genvar c = 0; c < N_CONTEXTS; c++) begin : g_context_lemma
    logic [PtrW-1:0] entry_q[Held];
    logic [PtrW-1:0] entry_d[Held];

    always_comb begin
      logic run_free;
      run_free = !dut.g_context[c].u_context.run_valid_q;
      entry_d = entry_q;
      if (dut.g_context[c].u_context.last) begin
        entry_d[0] = entry_q[1];
        entry_d[1] = entry_q[2];
        run_free = !dut.g_context[c].u_context.book_valid_q;
      end
      if (dut.g_context[c].u_context.retire_run) begin
        entry_d[1] = entry_q[2];
        run_free = !dut.g_context[c].u_context.book_valid_q ||
            dut.g_context[c].u_context.retire_book;
      end else if (dut.g_context[c].u_context.retire_book && dut.g_context[c].u_context.last) begin
        run_free = 1'b1;
      end
      if (dut.book[c]) begin
        if (run_free) begin
          entry_d[1] = dut.write_ptr_q;
        end else begin
          entry_d[2] = dut.write_ptr_q;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      entry_q <= entry_d;
    end

    always_comb begin
      contexts_ok[c] = 1'b1;
      for (int h = 0; h < Held; h++) begin
        order_entry_t entry;
        entry = dut.order_q[entry_q[h]];
        if (held[c][h].valid && (!accepted[entry_q[h]] || entry.retired ||
            entry.context_id != CONTEXT_W'(c) || entry.seq != held[c][h].seq ||
            entry.serial != held[c][h].serial)) begin
          contexts_ok[c] = 1'b0;
        end
        for (int g = h + 1; g < Held; g++) begin
          if (held[c][h].valid && held[c][g].valid && place[entry_q[h]] >= place[entry_q[g]]) begin
            contexts_ok[c] = 1'b0;
          end
        end
      end
      for (int e = 0; e < Depth; e++) begin
        logic pointed;
        pointed = 1'b0;
        for (int h = 0; h < Held; h++) begin
          if (held[c][h].valid && entry_q[h] == PtrW'(e)) pointed = 1'b1;
        end
        if (accepted[e] && !dut.order_q[e].retired && dut.order_q[e].context_id == CONTEXT_W'(c) &&
            !pointed) begin
          contexts_ok[c] = 1'b0;
        end
      end
    end
  end

  // A waiting window that a load keeps lies at most ACQ_LEAD cycles ahead of
  // the load timestamp or has reached it, and a due bit belongs to a held
  // window that may open on the sample at hand
  logic [N_CONTEXTS-1:0] kept_ok;
  logic [N_CONTEXTS-1:0] due_ok;

  function automatic logic kept_at_load(deadline_t deadline, deadline_t load_time);
    deadline_t ahead;
    ahead = deadline - load_time;
    return ahead <= DEADLINE_W'(ACQ_LEAD) || ahead > DEADLINE_HALF;
  endfunction

  for (genvar c = 0; c < N_CONTEXTS; c++) begin : g_due
    logic run_waiting;
    logic book_held;
    assign run_waiting = dut.g_context[c].u_context.run_valid_q &&
        !dut.g_context[c].u_context.run_open_q;
    assign book_held = dut.g_context[c].u_context.book_valid_q;
    assign kept_ok[c] = !dut.retire_check ||
        ((!run_waiting || dut.retire_run[c] ||
          kept_at_load(dut.g_context[c].u_context.run_q.deadline, dut.load_time)) &&
         (!book_held || dut.retire_book[c] ||
          kept_at_load(dut.g_context[c].u_context.book_q.deadline, dut.load_time)));
    assign due_ok[c] = (!dut.g_context[c].u_context.run_due_q ||
        (run_waiting && dut.g_context[c].u_context.run_age_q >= AGE_W'(OPEN_AGE))) &&
        (!dut.g_context[c].u_context.book_due_q ||
         (book_held && dut.g_context[c].u_context.book_age_q >= AGE_W'(OPEN_AGE)));
  end

  kept_near_or_behind :
  assert property (@(posedge clk_i) disable iff (!rst_n) &kept_ok);
  due_only_held :
  assert property (@(posedge clk_i) disable iff (!rst_n) &due_ok);

  lemma_store :
  assert property (@(posedge clk_i) disable iff (!rst_n) store_ok);
  lemma_contexts :
  assert property (@(posedge clk_i) disable iff (!rst_n) &contexts_ok);
  lemma_pipeline :
  assert property (@(posedge clk_i) disable iff (!rst_n) &pipeline_ok);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  cover_refused_result :
  cover property (@(posedge clk_i) disable iff (!rst_n) result.valid && result.flags.refused);
  cover_full_store :
  cover property (@(posedge clk_i) disable iff (!rst_n) count_q == ORDER_COUNT_W'(Depth));
  cover_both_busy :
  cover property (@(posedge clk_i) disable iff (!rst_n) context_busy == 2'b11);
  cover_booking_due :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      dut.g_context[0].u_context.book_due_d);

endmodule
