// Cross-sequencer barrier

`include "krk_assert.svh"

module krk_barrier
  import krk_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  time_info_t   time_i,
    input  barrier_req_t req_i  [N_SEQUENCERS],
    output barrier_rsp_t rsp_o  [N_SEQUENCERS],
    output error_event_t error_o
);

  localparam int NumSeq = N_SEQUENCERS;
  localparam int IndexW = SEQ_SEL_W;
  localparam int KeyW = TS_W + PHASE_W;
  localparam int Levels = $clog2(NumSeq);
  localparam int TreeWidth = 2 ** Levels;

  `KRK_ASSERT_INIT(two_or_more_members, NumSeq >= 2)
  `KRK_ASSERT_INIT(tree_holds_members, TreeWidth >= NumSeq && TreeWidth < 2 * NumSeq)
  `KRK_ASSERT_INIT(mask_fits_detail, NumSeq <= FORMAT_MASK_W && FORMAT_MASK_W <= ERROR_DETAIL_W)

  typedef logic [NumSeq-1:0] member_mask_t;
  typedef logic [KeyW-1:0] key_t;

  // Only the low timestamp bits are compared with the timeouts
  logic unused_time;

  assign unused_time = ^{time_i.epoch, time_i.load, time_i.now[TS_W-1:DEADLINE_W]};

  // A member answered in the last cycle still shows its old request
  member_mask_t responded_q;
  member_mask_t requested;
  member_mask_t waiting;
  member_mask_t active;
  member_mask_t timed_out;
  member_mask_t same_mask[NumSeq];
  key_t key[NumSeq];

  for (genvar s = 0; s < NumSeq; s++) begin : g_member
    assign requested[s] = req_i[s].waiting;
    assign waiting[s] = requested[s] && !responded_q[s];
    assign active[s] = req_i[s].active;
    assign timed_out[s] = time_reached(time_i.now[DEADLINE_W-1:0], req_i[s].timeout_at);
    assign key[s] = {req_i[s].cursor, req_i[s].cursor_phase};
    for (genvar t = 0; t < NumSeq; t++) begin : g_pair
      assign same_mask[s][t] = req_i[s].mask == req_i[t].mask;
    end
  end

  // Find complete, broken and timed-out groups
  member_mask_t complete;
  member_mask_t broken;
  member_mask_t group_timeout;
  member_mask_t break_now;
  member_mask_t first_of_group;

  always_comb begin
    for (int s = 0; s < NumSeq; s++) begin
      member_mask_t mask;
      member_mask_t partners;
      member_mask_t lower;
      mask = req_i[s].mask;
      partners = waiting & same_mask[s];
      lower = (member_mask_t'(1) << s) - 1'b1;
      complete[s] = waiting[s] && (mask & ~partners) == '0;
      broken[s] = waiting[s] && (mask & (~active | (waiting & ~same_mask[s]))) != '0;
      group_timeout[s] = waiting[s] && (mask & partners & timed_out) != '0;
      break_now[s] = broken[s] || group_timeout[s] && !complete[s];
      first_of_group[s] = break_now[s] && (mask & partners & lower) == '0;
    end
  end

  // Keep one error record per broken group until it is sent
  member_mask_t error_pending_d;
  member_mask_t error_pending_q;
  member_mask_t error_timeout_d;
  member_mask_t error_timeout_q;
  member_mask_t error_mask_d[NumSeq];
  member_mask_t error_mask_q[NumSeq];
  member_mask_t error_send;
  error_event_t error_d;
  error_event_t error_q;

  always_comb begin
    error_send = '0;
    error_d = '0;
    for (int s = NumSeq - 1; s >= 0; s--) begin
      if (error_pending_q[s]) begin
        error_send = member_mask_t'(1) << s;
        error_d.valid = 1'b1;
        error_d.source = '{unit: SRC_BARRIER, index: SEQ_W'(s)};
        error_d.cause = error_timeout_q[s] ? ERR_BARRIER_TIMEOUT : ERR_BARRIER_BROKEN;
        error_d.detail = ERROR_DETAIL_W'(FORMAT_MASK_W'(error_mask_q[s]));
      end
    end

    error_pending_d = error_pending_q & ~error_send;
    error_timeout_d = error_timeout_q;
    error_mask_d = error_mask_q;
    for (int s = 0; s < NumSeq; s++) begin
      if (first_of_group[s]) begin
        error_pending_d[s] = 1'b1;
        error_timeout_d[s] = !broken[s];
        error_mask_d[s] = req_i[s].mask;
      end
    end
  end

  // Pick one complete group per cycle for the cursor maximum. The tree takes
  // one compare per stage and the last one feeds the answer, so a group
  // leaves Levels + 1 cycles after it completes. It must stay complete
  // through every stage. A member count that is not a power of two fills
  // the tree with zero keys, which never exceed a member's key.
  logic stage_valid_d[Levels];
  logic stage_valid_q[Levels];
  logic [IndexW-1:0] stage_index_d[Levels];
  logic [IndexW-1:0] stage_index_q[Levels];
  member_mask_t stage_mask_d[Levels];
  member_mask_t stage_mask_q[Levels];
  key_t stage_key_d[Levels][TreeWidth];
  key_t stage_key_q[Levels][TreeWidth];
  key_t leaf_key[TreeWidth];
  member_mask_t in_flight;
  member_mask_t candidates;

  // Zero the keys of non-members and of the padding
  for (genvar s = 0; s < TreeWidth; s++) begin : g_leaf
    if (s < NumSeq) begin : g_member_leaf
      assign leaf_key[s] = stage_mask_q[0][s] ? key[s] : '0;
    end else begin : g_padding_leaf
      assign leaf_key[s] = '0;
    end
  end

  always_comb begin
    in_flight = responded_q;
    for (int k = 0; k < Levels; k++) begin
      if (stage_valid_q[k]) begin
        in_flight = in_flight | stage_mask_q[k];
      end
    end
    candidates = complete & ~in_flight;
  end

  always_comb begin
    stage_valid_d[0] = candidates != '0;
    stage_index_d[0] = '0;
    for (int s = NumSeq - 1; s >= 0; s--) begin
      if (candidates[s]) begin
        stage_index_d[0] = IndexW'(s);
      end
    end
    stage_mask_d[0] = req_i[stage_index_d[0]].mask;
    stage_key_d[0]  = '{default: '0};

    // Compare pairs of leaves, then pairs of winners
    for (int k = 1; k < Levels; k++) begin
      stage_valid_d[k] = stage_valid_q[k-1] && complete[stage_index_q[k-1]];
      stage_index_d[k] = stage_index_q[k-1];
      stage_mask_d[k]  = stage_mask_q[k-1];
      stage_key_d[k]   = '{default: '0};
      for (int i = 0; i < (TreeWidth >> k); i++) begin
        key_t left;
        key_t right;
        if (k == 1) begin
          left  = leaf_key[2*i];
          right = leaf_key[2*i+1];
        end else begin
          left  = stage_key_q[k-1][2*i];
          right = stage_key_q[k-1][2*i+1];
        end
        stage_key_d[k][i] = left >= right ? left : right;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Levels; k++) begin
        stage_valid_q[k] <= 1'b0;
      end
    end else begin
      for (int k = 0; k < Levels; k++) begin
        stage_valid_q[k] <= stage_valid_d[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_index_q <= stage_index_d;
    stage_mask_q  <= stage_mask_d;
    stage_key_q   <= stage_key_d;
  end

  // Answer every member of a released or broken group
  logic release_group;
  member_mask_t release_mask;
  key_t final_left;
  key_t final_right;
  key_t final_key;
  barrier_rsp_t rsp_d[NumSeq];
  barrier_rsp_t rsp_q[NumSeq];
  member_mask_t responded_d;

  // The last compare feeds the answer register
  assign final_left = Levels == 1 ? leaf_key[0] : stage_key_q[Levels-1][0];
  assign final_right = Levels == 1 ? leaf_key[1] : stage_key_q[Levels-1][1];
  assign final_key = final_left >= final_right ? final_left : final_right;
  assign release_group = stage_valid_q[Levels-1] && complete[stage_index_q[Levels-1]];
  assign release_mask = release_group ? stage_mask_q[Levels-1] : '0;

  always_comb begin
    for (int s = 0; s < NumSeq; s++) begin
      rsp_d[s].release_now = release_mask[s] && waiting[s];
      rsp_d[s].broken = break_now[s];
      rsp_d[s].cursor = final_key[KeyW-1:PHASE_W];
      rsp_d[s].cursor_phase = final_key[PHASE_W-1:0];
      responded_d[s] = rsp_d[s].release_now || rsp_d[s].broken;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      responded_q <= '0;
      error_pending_q <= '0;
      error_q <= '0;
      for (int s = 0; s < NumSeq; s++) begin
        rsp_q[s] <= '0;
      end
    end else begin
      responded_q <= responded_d;
      error_pending_q <= error_pending_d;
      error_q <= error_d;
      for (int s = 0; s < NumSeq; s++) begin
        rsp_q[s] <= rsp_d[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    error_timeout_q <= error_timeout_d;
    error_mask_q <= error_mask_d;
  end

  assign rsp_o   = rsp_q;
  assign error_o = error_q;

  // Group invariants. The answer checks compare the next answer with this
  // cycle, because Verilator misjudges |=> and $past inside generate blocks.
  for (genvar s = 0; s < NumSeq; s++) begin : g_check
    `KRK_ASSERT(answer_only_waiting, responded_d[s] |-> requested[s], clk_i, rst_ni)
    `KRK_ASSERT(release_or_break, !(rsp_q[s].release_now && rsp_q[s].broken), clk_i, rst_ni)
    `KRK_ASSERT(no_answer_twice, responded_q[s] |-> !responded_d[s], clk_i, rst_ni)
    `KRK_ASSERT(waiting_is_active, requested[s] |-> active[s], clk_i, rst_ni)
    `KRK_ASSERT(release_takes_largest, release_mask[s] |-> key[s] <= final_key, clk_i, rst_ni)
  end

  `KRK_ASSERT(release_whole_group, release_group |-> (release_mask & ~waiting) == '0, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(error_known, error_q.valid, clk_i, rst_ni)

endmodule
