// Record path proof harness

module krk_record_path_formal
  import krk_pkg::*;
#(
    parameter int NumChannels = 2,
    parameter int BufferDepth = 8,
    parameter int Watermark = 6,
    parameter int ErrorDepth = 4,
    localparam int BufferCountW = $clog2(BufferDepth + 1),
    localparam int DropW = $clog2(2 * NumChannels + 2)
) (
    input logic                                  clk_i,
    input logic                                  enable_i,
    input logic                                  soft_reset_i,
    input logic [NumChannels*$bits(result_t)-1:0] local_bits_i,
    input logic [NumChannels*$bits(result_t)-1:0] remote_bits_i,
    input logic [                NumChannels-1:0] remote_enable_i,
    input logic                                  error_valid_i,
    input logic [      $bits(error_record_t)-1:0] error_bits_i,
    input logic [               BufferCountW-1:0] buffer_count_i
);

  localparam int StageDepth = RECORD_STAGE_DEPTH;
  localparam int StageW = $clog2(StageDepth);
  localparam int ErrorCountW = $clog2(ErrorDepth + 1);
  localparam int ErrorPtrW = $clog2(ErrorDepth);

  // Hold reset for the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  result_t local_result[NumChannels];
  result_t remote_result[NumChannels];
  error_record_t error_record;

  for (genvar c = 0; c < NumChannels; c++) begin : g_unpack
    assign local_result[c]  = local_bits_i[c*$bits(result_t)+:$bits(result_t)];
    assign remote_result[c] = remote_bits_i[c*$bits(result_t)+:$bits(result_t)];
  end

  assign error_record = error_bits_i;

  logic push_valid;
  logic [RECORD_W-1:0] push_record;
  logic [DropW-1:0] drop_count;
  logic [DropW-1:0] discard_count;
  logic busy;

  krk_record_path #(
      .NumChannels(NumChannels),
      .BufferDepth(BufferDepth),
      .Watermark  (Watermark),
      .ErrorDepth (ErrorDepth)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .enable_i       (enable_i),
      .soft_reset_i   (soft_reset_i),
      .local_i        (local_result),
      .remote_i       (remote_result),
      .remote_enable_i(remote_enable_i),
      .error_valid_i  (error_valid_i),
      .error_record_i (error_record),
      .buffer_count_i (buffer_count_i),
      .push_valid_o   (push_valid),
      .push_record_o  (push_record),
      .drop_count_o   (drop_count),
      .discard_count_o(discard_count),
      .busy_o         (busy)
  );

  // Error records carry their own record type
  always_comb begin
    assume (error_record.rtype == REC_ERROR);
  end

  // ---------------------------------------------------------------------------
  // Reference staging
  // ---------------------------------------------------------------------------

  // A result is known by its tag and state. The model keeps the results of
  // each source in arrival order and follows the grants of the design, so it
  // checks order, loss and duplication and leaves the arbitration free.
  // Staging keeps only the serial, and the written record takes its channel
  // from the staging it left, whatever the arriving tag held.
  typedef struct packed {
    tag_t tag;
    logic [STATE_W-1:0] state;
  } mark_t;

  function automatic mark_t mark_of(result_t result, int channel);
    mark_t mark;
    mark.tag = {CHANNEL_W'(channel), result.tag[SERIAL_W-1:0]};
    mark.state = result.state;
    return mark;
  endfunction

  logic accepting;
  logic [BufferCountW:0] occupancy;

  assign accepting = enable_i && !soft_reset_i;
  assign occupancy = (BufferCountW + 1)'(buffer_count_i) + (BufferCountW + 1)'(push_valid);

  logic [StageW:0] local_count_q[NumChannels];
  logic [StageW:0] local_count_d[NumChannels];
  mark_t local_mark_q[NumChannels][StageDepth];
  mark_t local_mark_d[NumChannels][StageDepth];
  logic [NumChannels-1:0] remote_held_q;
  logic [NumChannels-1:0] remote_held_d;
  mark_t remote_mark_q[NumChannels];
  mark_t remote_mark_d[NumChannels];
  logic [ErrorCountW-1:0] error_count_q;
  logic [ErrorCountW-1:0] error_count_d;

  logic expect_valid_q;
  logic expect_valid_d;
  record_type_e expect_type_q;
  record_type_e expect_type_d;
  mark_t expect_mark_q;
  mark_t expect_mark_d;
  logic [DropW-1:0] dropped_q;
  logic [DropW-1:0] dropped_d;
  logic [DropW-1:0] discarded_q;
  logic [DropW-1:0] discarded_d;
  logic [31:0] grants;

  always_comb begin
    logic error_accept;
    grants = '0;
    expect_valid_d = 1'b0;
    expect_type_d = REC_NONE;
    expect_mark_d = '0;
    dropped_d = '0;
    discarded_d = '0;

    // Take the granted record off the front of its source
    for (int c = 0; c < NumChannels; c++) begin
      local_count_d[c] = local_count_q[c];
      local_mark_d[c] = local_mark_q[c];
      if (dut.local_grant[c]) begin
        grants++;
        expect_type_d = REC_RESULT;
        expect_mark_d = local_mark_q[c][0];
        local_count_d[c] = local_count_q[c] - 1'b1;
        for (int i = 0; i + 1 < StageDepth; i++) begin
          local_mark_d[c][i] = local_mark_q[c][i+1];
        end
      end
      remote_held_d[c] = remote_held_q[c];
      remote_mark_d[c] = remote_mark_q[c];
      if (dut.remote_grant[c]) begin
        grants++;
        expect_type_d = REC_REMOTE;
        expect_mark_d = remote_mark_q[c];
        remote_held_d[c] = 1'b0;
      end
    end
    expect_valid_d = grants != 0 && !soft_reset_i;

    // Stage each arrival behind the others, or drop it when its source is full
    for (int c = 0; c < NumChannels; c++) begin
      if (local_result[c].valid && accepting) begin
        if (local_count_d[c] < (StageW + 1)'(StageDepth)) begin
          local_mark_d[c][local_count_d[c][StageW-1:0]] = mark_of(local_result[c], c);
          local_count_d[c] = local_count_d[c] + 1'b1;
        end else begin
          dropped_d = dropped_d + 1'b1;
        end
      end
      if (remote_result[c].valid && remote_enable_i[c] && accepting) begin
        if (!remote_held_d[c]) begin
          remote_mark_d[c] = mark_of(remote_result[c], c);
          remote_held_d[c] = 1'b1;
        end else begin
          dropped_d = dropped_d + 1'b1;
        end
      end
    end

    // Error records: a full staging drops the arrival, and the watermark
    // drops the head when its turn comes
    error_accept = error_valid_i && accepting && dut.error_push_ready;
    error_count_d = error_count_q + ErrorCountW'(error_accept) - ErrorCountW'(dut.error_pop);
    if (error_valid_i && accepting && !dut.error_push_ready) begin
      dropped_d = dropped_d + 1'b1;
    end
    if (dut.error_pop && occupancy >= (BufferCountW + 1)'(Watermark)) begin
      dropped_d = dropped_d + 1'b1;
    end

    // Arrivals in software reset are discarded and counted apart
    if (soft_reset_i && enable_i) begin
      for (int c = 0; c < NumChannels; c++) begin
        discarded_d = discarded_d + DropW'(local_result[c].valid) +
            DropW'(remote_result[c].valid && remote_enable_i[c]);
      end
      discarded_d = discarded_d + DropW'(error_valid_i);
    end

    // Software reset empties the staging
    if (soft_reset_i) begin
      for (int c = 0; c < NumChannels; c++) begin
        local_count_d[c] = '0;
        remote_held_d[c] = 1'b0;
      end
      error_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumChannels; c++) begin
        local_count_q[c] <= '0;
      end
      remote_held_q <= '0;
      error_count_q <= '0;
      expect_valid_q <= 1'b0;
      dropped_q <= '0;
      discarded_q <= '0;
    end else begin
      local_count_q <= local_count_d;
      remote_held_q <= remote_held_d;
      error_count_q <= error_count_d;
      expect_valid_q <= expect_valid_d;
      dropped_q <= dropped_d;
      discarded_q <= discarded_d;
    end
  end

  always_ff @(posedge clk_i) begin
    local_mark_q <= local_mark_d;
    remote_mark_q <= remote_mark_d;
    expect_type_q <= expect_type_d;
    expect_mark_q <= expect_mark_d;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic [NumChannels-1:0] local_staged;

  for (genvar c = 0; c < NumChannels; c++) begin : g_staged
    assign local_staged[c] = local_count_q[c] != '0;
  end

  result_record_t pushed;
  logic pushed_result;
  logic pushed_matches;

  assign pushed = push_record;
  assign pushed_result = push_valid && (pushed.rtype == REC_RESULT || pushed.rtype == REC_REMOTE);
  assign pushed_matches = pushed.rtype == expect_type_q && pushed.tag == expect_mark_q.tag &&
      pushed.state == expect_mark_q.state;

  // The record granted last cycle is written now, and it is the oldest of its source
  granted_written :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !expect_valid_q || (push_valid && pushed_matches));

  // No result is written that was not granted, so none is written twice
  written_was_granted :
  assert property (@(posedge clk_i) disable iff (!rst_n) !pushed_result || expect_valid_q);

  // A grant takes a staged record, one source at a time
  grant_from_staged :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      grants <= 1 && (dut.local_grant & ~local_staged) == '0 &&
      (dut.remote_grant & ~remote_held_q) == '0);

  // Every dropped arrival is counted in the drop count of the next cycle.
  // This is the one rule to change when drops move into the overflow record.
  drops_counted :
  assert property (@(posedge clk_i) disable iff (!rst_n) drop_count == dropped_q);

  discards_counted :
  assert property (@(posedge clk_i) disable iff (!rst_n) discard_count == discarded_q);

  no_write_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !push_valid || (BufferCountW + 1)'($past(buffer_count_i)) < (BufferCountW + 1)'(BufferDepth));

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------

  logic stage_matches;
  logic error_matches;

  // Bring a place from below twice the depth back into the staging
  function automatic logic [StageW:0] wrap_place(logic [StageW:0] place);
    return place >= (StageW + 1)'(StageDepth) ? place - (StageW + 1)'(StageDepth) : place;
  endfunction

  always_comb begin
    stage_matches = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      logic [StageW-1:0] place;
      if (local_count_q[c] > (StageW + 1)'(StageDepth) ||
          dut.local_read_q[c] >= StageW'(StageDepth) ||
          dut.local_write_q[c] != StageW'(wrap_place(dut.local_read_q[c] + local_count_q[c]))) begin
        stage_matches = 1'b0;
      end
      place = dut.local_read_q[c];
      for (int i = 0; i < StageDepth; i++) begin
        result_record_t staged;
        staged = dut.local_stage_q[c][place];
        if (dut.local_valid_q[c][place] != ((StageW + 1)'(i) < local_count_q[c])) begin
          stage_matches = 1'b0;
        end
        if ((StageW + 1)'(i) < local_count_q[c] && (staged.rtype != REC_RESULT ||
            staged.tag[SERIAL_W-1:0] != local_mark_q[c][i].tag[SERIAL_W-1:0] ||
            local_mark_q[c][i].tag[TAG_W-1-:CHANNEL_W] != CHANNEL_W'(c) || staged.state != local_mark_q[c][i].state)) begin
          stage_matches = 1'b0;
        end
        place = StageW'(wrap_place(place + 1'b1));
      end
      if (dut.remote_valid_q[c] != remote_held_q[c]) begin
        stage_matches = 1'b0;
      end
      if (remote_held_q[c] && (dut.remote_stage_q[c].rtype != REC_REMOTE ||
          dut.remote_stage_q[c].tag[SERIAL_W-1:0] != remote_mark_q[c].tag[SERIAL_W-1:0] ||
          remote_mark_q[c].tag[TAG_W-1-:CHANNEL_W] != CHANNEL_W'(c) ||
          dut.remote_stage_q[c].state != remote_mark_q[c].state)) begin
        stage_matches = 1'b0;
      end
    end
    error_matches = dut.u_error_fifo.count_q == error_count_q &&
        dut.u_error_fifo.write_ptr_q == ErrorPtrW'(dut.u_error_fifo.read_ptr_q + error_count_q);
    for (int e = 0; e < ErrorDepth; e++) begin
      error_record_t held;
      held = dut.u_error_fifo.entry_q[ErrorPtrW'(dut.u_error_fifo.read_ptr_q + ErrorPtrW'(e))];
      if (ErrorCountW'(e) < error_count_q && held.rtype != REC_ERROR) begin
        error_matches = 1'b0;
      end
    end
    if (push_valid && !expect_valid_q && pushed.rtype != REC_ERROR) begin
      error_matches = 1'b0;
    end
  end

  lemma_stage_matches :
  assert property (@(posedge clk_i) disable iff (!rst_n) stage_matches);
  lemma_error_matches :
  assert property (@(posedge clk_i) disable iff (!rst_n) error_matches);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  cover_local_drop :
  cover property (@(posedge clk_i) disable iff (!rst_n) dropped_q != '0 && local_count_q[0] == (StageW + 1)'(StageDepth));
  cover_order :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      expect_valid_q && expect_type_q == REC_RESULT &&
      local_count_q[0] == (StageW + 1)'(StageDepth - 1));

endmodule
