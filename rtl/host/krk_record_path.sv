// Result and error record path

`include "krk_assert.svh"

module krk_record_path
  import krk_pkg::*;
#(
    parameter int NumChannels = N_CHANNELS,
    parameter int BufferDepth = 128,
    parameter int Watermark = 96,
    parameter int ErrorDepth = 4,
    localparam int BufferCountW = $clog2(BufferDepth + 1),
    localparam int DropW = $clog2(2 * NumChannels + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic enable_i,
    input logic soft_reset_i,

    input  result_t                          local_i        [NumChannels],
    output record_credit_t [NumChannels-1:0] local_credit_o,
    input  result_t                          remote_i       [NumChannels],
    input  logic           [NumChannels-1:0] remote_enable_i,

    input logic          error_valid_i,
    input error_record_t error_record_i,

    // Record buffer write port and occupancy
    input  logic [BufferCountW-1:0] buffer_count_i,
    output logic                    push_valid_o,
    output logic [    RECORD_W-1:0] push_record_o,

    output logic [DropW-1:0] drop_count_o,
    output logic [DropW-1:0] discard_count_o,
    output logic             busy_o
);

  localparam int StageDepth = RECORD_STAGE_DEPTH;
  localparam int StageW = $clog2(StageDepth);
  localparam int ErrorCountW = $clog2(ErrorDepth + 1);

  `KRK_ASSERT_INIT(watermark_below_depth, Watermark > 0 && Watermark < BufferDepth)

  typedef logic [NumChannels-1:0] channel_mask_t;
  typedef logic [StageW-1:0] stage_place_t;

  // Wrap at the depth, which need not be a power of two
  function automatic stage_place_t stage_next(stage_place_t place);
    return place == stage_place_t'(StageDepth - 1) ? '0 : place + 1'b1;
  endfunction

  // Result to record, field by field. The channel is left out, because the
  // place in the staging gives it.
  function automatic result_record_t to_record(result_t result, record_type_e rtype);
    result_record_t record;
    logic unused_fields;
    unused_fields = ^{result.valid, result};
    record = '0;
    record.rtype = rtype;
    record.tag[SERIAL_W-1:0] = result.tag[SERIAL_W-1:0];
    record.state = result.state;
    record.flags = result.flags;
    record.epoch = result.epoch;
    record.i = result.i;
    record.q = result.q;
    record.open_time = result.open_time;

    // Keep only the fields that each source can set, so that synthesis keeps
    // no staging flops for the others. A remote result carries no IQ and only
    // the flags of its link entry, and a local result is never remote, timed
    // out or behind a link gap.
    if (rtype == REC_REMOTE) begin
      record.flags.refused = 1'b0;
      record.flags.timeout = 1'b0;
      record.flags.link_gap = 1'b0;
      record.flags.remote = 1'b1;
      record.i = '0;
      record.q = '0;
    end else begin
      record.flags.timeout  = 1'b0;
      record.flags.link_gap = 1'b0;
      record.flags.remote   = 1'b0;
    end
    return record;
  endfunction

  logic accepting;
  logic [BufferCountW:0] occupancy;
  logic buffer_space;
  logic below_watermark;

  assign accepting = enable_i && !soft_reset_i;
  assign occupancy = (BufferCountW + 1)'(buffer_count_i) + (BufferCountW + 1)'(push_valid_o);
  assign buffer_space = occupancy < (BufferCountW + 1)'(BufferDepth);
  assign below_watermark = occupancy < (BufferCountW + 1)'(Watermark);

  // Local staging per channel
  logic [NumChannels-1:0][StageDepth-1:0] local_valid_q;
  stage_place_t [NumChannels-1:0] local_write_q;
  stage_place_t [NumChannels-1:0] local_read_q;
  result_record_t [NumChannels-1:0][StageDepth-1:0] local_stage_q;

  channel_mask_t local_pending;
  channel_mask_t local_arrive;
  channel_mask_t local_accept;
  channel_mask_t local_drop;
  channel_mask_t local_grant;
  channel_mask_t local_above_q;

  // Remote staging, one record per channel
  channel_mask_t remote_valid_q;
  result_record_t [NumChannels-1:0] remote_stage_q;

  channel_mask_t remote_arrive;
  channel_mask_t remote_accept;
  channel_mask_t remote_drop;
  channel_mask_t remote_grant;
  channel_mask_t remote_above_q;

  // Error records in arrival order
  logic error_push;
  logic error_push_ready;
  logic error_head_valid;
  logic error_pop;
  logic error_drop_head;
  logic error_drop_arrival;
  error_record_t error_head;
  logic [ErrorCountW-1:0] unused_error_count;

  // Stage arrivals
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      local_pending[c] = local_valid_q[c] != '0;
      local_arrive[c]  = local_i[c].valid && accepting;
      local_accept[c]  = local_arrive[c] && (local_valid_q[c] != '1 || local_grant[c]);
      remote_arrive[c] = remote_i[c].valid && remote_enable_i[c] && accepting;
      remote_accept[c] = remote_arrive[c] && (!remote_valid_q[c] || remote_grant[c]);
    end
  end

  assign local_drop  = local_arrive & ~local_accept;
  assign remote_drop = remote_arrive & ~remote_accept;

  // Choose one record per cycle, local results first
  logic local_turn;
  logic remote_turn;
  logic error_turn;

  assign local_turn  = local_pending != '0 && buffer_space;
  assign remote_turn = local_pending == '0 && remote_valid_q != '0 && buffer_space;
  assign error_turn  = local_pending == '0 && remote_valid_q == '0 && error_head_valid;

  channel_mask_t local_pick;
  channel_mask_t local_above_d;
  channel_mask_t remote_pick;
  channel_mask_t remote_above_d;

  krk_rr_pick #(
      .WIDTH(NumChannels)
  ) u_local_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(local_pending),
      .above_i  (local_above_q),
      .grant_o  (local_pick),
      .above_o  (local_above_d)
  );

  krk_rr_pick #(
      .WIDTH(NumChannels)
  ) u_remote_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(remote_valid_q),
      .above_i  (remote_above_q),
      .grant_o  (remote_pick),
      .above_o  (remote_above_d)
  );

  assign local_grant = local_turn ? local_pick : '0;
  assign remote_grant = remote_turn ? remote_pick : '0;

  // Drop an error record at the head past the watermark instead of holding it
  assign error_pop = error_turn;
  assign error_drop_head = !below_watermark;
  assign error_push = error_valid_i && accepting;
  assign error_drop_arrival = error_push && !error_push_ready;

  krk_fifo #(
      .T    (error_record_t),
      .DEPTH(ErrorDepth)
  ) u_error_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (soft_reset_i),
      .push_valid_i(error_push),
      .push_ready_o(error_push_ready),
      .push_data_i (error_record_i),
      .pop_valid_o (error_head_valid),
      .pop_ready_i (error_pop),
      .pop_data_o  (error_head),
      .count_o     (unused_error_count)
  );

  // Select the granted record
  logic push_valid_d;
  logic [RECORD_W-1:0] push_record_d;

  always_comb begin
    result_record_t staged;
    push_valid_d  = 1'b0;
    push_record_d = '0;
    for (int c = 0; c < NumChannels; c++) begin
      staged = '0;
      if (local_grant[c]) begin
        staged = local_stage_q[c][local_read_q[c]];
      end
      if (remote_grant[c]) begin
        staged = remote_stage_q[c];
      end
      if (local_grant[c] || remote_grant[c]) begin
        staged.tag[TAG_W-1-:CHANNEL_W] = CHANNEL_W'(c);
      end
      push_record_d = push_record_d | staged;
    end
    if (local_turn || remote_turn) begin
      push_valid_d = 1'b1;
    end else if (error_pop && !error_drop_head) begin
      push_valid_d  = 1'b1;
      push_record_d = error_head;
    end
    if (soft_reset_i) begin
      push_valid_d = 1'b0;
    end
  end

  // Count drops and discarded arrivals
  logic [DropW-1:0] drop_count_d;
  logic [DropW-1:0] discard_count_d;

  always_comb begin
    drop_count_d = DropW'(error_drop_arrival) + DropW'(error_pop && error_drop_head);
    discard_count_d = '0;
    for (int c = 0; c < NumChannels; c++) begin
      drop_count_d = drop_count_d + DropW'(local_drop[c]) + DropW'(remote_drop[c]);
      if (soft_reset_i && enable_i) begin
        discard_count_d = discard_count_d + DropW'(local_i[c].valid) +
            DropW'(remote_i[c].valid && remote_enable_i[c]);
      end
    end
    if (soft_reset_i && enable_i) begin
      discard_count_d = discard_count_d + DropW'(error_valid_i);
    end
  end

  // Return a credit for every local result that leaves its staging or is not
  // staged, so that each integrator knows how many of its records are owed
  record_credit_t [NumChannels-1:0] local_credit_d;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      local_credit_d[c] = record_credit_t'(local_i[c].valid && !local_accept[c]);
      if (soft_reset_i) begin
        local_credit_d[c] = local_credit_d[c] + record_credit_t'($countones(local_valid_q[c]));
      end else begin
        local_credit_d[c] = local_credit_d[c] + record_credit_t'(local_grant[c]);
      end
    end
  end

  // Staging control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_valid_q <= '0;
      local_write_q <= '0;
      local_read_q <= '0;
      local_above_q <= '0;
      remote_valid_q <= '0;
      remote_above_q <= '0;
      push_valid_o <= 1'b0;
      drop_count_o <= '0;
      discard_count_o <= '0;
      local_credit_o <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (local_grant[c]) begin
          local_valid_q[c][local_read_q[c]] <= 1'b0;
          local_read_q[c] <= stage_next(local_read_q[c]);
        end
        if (local_accept[c]) begin
          local_valid_q[c][local_write_q[c]] <= 1'b1;
          local_write_q[c] <= stage_next(local_write_q[c]);
        end
        if (remote_accept[c]) begin
          remote_valid_q[c] <= 1'b1;
        end else if (remote_grant[c]) begin
          remote_valid_q[c] <= 1'b0;
        end
      end
      if (local_turn) begin
        local_above_q <= local_above_d;
      end
      if (remote_turn) begin
        remote_above_q <= remote_above_d;
      end
      if (soft_reset_i) begin
        local_valid_q  <= '0;
        local_write_q  <= '0;
        local_read_q   <= '0;
        remote_valid_q <= '0;
      end
      push_valid_o <= push_valid_d;
      local_credit_o <= local_credit_d;
      drop_count_o <= drop_count_d;
      discard_count_o <= discard_count_d;
    end
  end

  // Staged records
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (local_accept[c]) begin
        local_stage_q[c][local_write_q[c]] <= to_record(local_i[c], REC_RESULT);
      end
      if (remote_accept[c]) begin
        remote_stage_q[c] <= to_record(remote_i[c], REC_REMOTE);
      end
    end
    push_record_o <= push_record_d;
  end

  assign busy_o = local_pending != '0 || remote_valid_q != '0 || error_head_valid || push_valid_o;

  // A local result is dropped only when its channel's staging is full
  for (genvar c = 0; c < NumChannels; c++) begin : g_stage_check
    `KRK_ASSERT(local_drop_only_when_full,
                local_drop[c] |-> local_valid_q[c] == '1 && !local_grant[c], clk_i, rst_ni)
  end

  // Count the turns that a staged local record of each channel waits. The
  // round-robin order serves every other channel at most once before it.
  for (genvar c = 0; c < NumChannels; c++) begin : g_pick_check
`ifndef SYNTHESIS
    int passed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q <= 0;
      end else if (soft_reset_i || local_grant[c] || !local_pending[c]) begin
        passed_q <= 0;
      end else if (local_turn) begin
        passed_q <= passed_q + 1;
      end
    end
`endif

    `KRK_ASSERT(local_picked_within_channels, passed_q < NumChannels, clk_i, rst_ni)
  end

  `KRK_ASSERT(one_source_per_cycle, $onehot0({local_turn, remote_turn, error_pop}), clk_i, rst_ni)
  `KRK_ASSERT(local_grant_one_hot, $onehot0(local_grant), clk_i, rst_ni)
  `KRK_ASSERT(remote_grant_one_hot, $onehot0(remote_grant), clk_i, rst_ni)
  `KRK_ASSERT(no_push_when_full, push_valid_d |-> buffer_space, clk_i, rst_ni)
  `KRK_ASSERT(no_push_in_reset, soft_reset_i |=> !push_valid_o, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(push_valid_known, push_valid_o, clk_i, rst_ni)
  `KRK_COVER(local_burst, $countones(local_arrive) == NumChannels, clk_i, rst_ni)
  `KRK_COVER(error_dropped_at_watermark, error_pop && error_drop_head, clk_i, rst_ni)
  `KRK_COVER(local_dropped, local_drop != '0, clk_i, rst_ni)

  // Staging order
  for (genvar c = 0; c < NumChannels; c++) begin : g_order_check
`ifndef SYNTHESIS
    logic [StageDepth-1:0] span;
    stage_place_t span_end;

    // Valid places run from the read pointer up to the write pointer
    always_comb begin
      stage_place_t place;
      span = '0;
      span_end = local_read_q[c];
      place = local_read_q[c];
      for (int i = 0; i < StageDepth; i++) begin
        if (local_valid_q[c][place]) begin
          span[i]  = 1'b1;
          span_end = stage_next(place);
        end
        place = stage_next(place);
      end
    end
`endif

    `KRK_ASSERT(local_stage_contiguous,
                (span & (span + 1'b1)) == '0 && (span == '1 || span_end == local_write_q[c]), clk_i,
                rst_ni)
    `KRK_ASSERT(local_pointers_in_range,
                local_read_q[c] < StageW'(StageDepth) && local_write_q[c] < StageW'(StageDepth),
                clk_i, rst_ni)
    `KRK_ASSERT(local_grant_takes_oldest, !local_grant[c] || local_valid_q[c][local_read_q[c]],
                clk_i, rst_ni)
    `KRK_ASSERT(remote_grant_takes_staged, !remote_grant[c] || remote_valid_q[c], clk_i, rst_ni)
  end

endmodule
