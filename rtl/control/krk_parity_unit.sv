// Parity over a mask of results

`include "krk_assert.svh"

module krk_parity_unit
  import krk_pkg::*;
#(
    parameter  int NumChannels = N_CHANNELS,
    localparam int NumMembers  = 2 * NumChannels
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  bus_result_t member_i   [NumMembers],
    input  bus_result_t last_i     [NumMembers],
    input  logic        arm_valid_i,
    input  parity_arm_t arm_i,
    input  epoch_t      epoch_i,
    input  logic        load_i,
    input  logic        cancel_i,
    output logic        armed_o,
    output bus_result_t result_o
);

  `KRK_ASSERT_INIT(channel_count_fits, NumChannels >= 1 && NumChannels <= N_CHANNELS)

  // The router decodes the valid and unit fields of the arm
  logic unused_arm;
  assign unused_arm = ^{arm_i.valid, arm_i.unit};

  logic armed_d;
  logic armed_q;
  logic [NumMembers-1:0] pending_d;
  logic [NumMembers-1:0] pending_q;
  deadline_t not_before_d;
  deadline_t not_before_q;
  epoch_t epoch_d;
  epoch_t epoch_q;
  load_count_t loads_d;
  load_count_t loads_q;
  logic parity_d;
  logic parity_q;
  logic erasure_d;
  logic erasure_q;
  result_flags_t flags_d;
  result_flags_t flags_q;

  // Qualify each member from its kept result and its current input. After the
  // first armed cycle the kept result only repeats an earlier test, so it needs
  // no first-cycle qualifier.
  logic [NumMembers-1:0] from_last;
  logic [NumMembers-1:0] from_input;
  logic [NumMembers-1:0] take;
  bus_result_t taken[NumMembers];

  for (genvar m = 0; m < NumMembers; m++) begin : g_member
    assign from_last[m] = last_i[m].valid && last_i[m].epoch == epoch_q &&
        last_i[m].loads != load_count_t'(LOAD_COUNT_MAX) && time_reached(
        last_i[m].open_cycle, not_before_q
    );
    assign from_input[m] = member_i[m].valid && member_i[m].epoch == epoch_q &&
        member_i[m].loads != load_count_t'(LOAD_COUNT_MAX) && time_reached(
        member_i[m].open_cycle, not_before_q
    );
    assign take[m] = pending_q[m] && (from_last[m] || from_input[m]);
    assign taken[m] = from_last[m] ? last_i[m] : member_i[m];
  end

  // Fold the members taken this cycle
  logic parity_step;
  logic erasure_step;
  result_flags_t flags_step;
  logic [NumMembers-1:0] remaining;
  logic complete;

  always_comb begin
    parity_step  = parity_q;
    erasure_step = erasure_q;
    flags_step   = flags_q;
    for (int m = 0; m < NumMembers; m++) begin
      if (take[m]) begin
        parity_step ^= taken[m].state == 2'd1;
        erasure_step |= taken[m].state[1] || taken[m].flags.erasure;
        flags_step |= taken[m].flags;
      end
    end
  end

  assign remaining = pending_q & ~take;
  assign complete  = armed_q && remaining == '0 && !cancel_i && !arm_valid_i;

  // Count loads from the arm, the arm cycle included
  function automatic load_count_t count_load(load_count_t loads, logic load);
    if (load && loads != load_count_t'(LOAD_COUNT_MAX)) begin
      return loads + 1'b1;
    end
    return loads;
  endfunction

  // Drive the bus slot for one cycle on completion
  always_comb begin
    result_o = '0;
    result_o.valid = complete;
    result_o.state = {1'b0, parity_step};
    result_o.flags = flags_step;
    result_o.flags.erasure = erasure_step;
    result_o.epoch = epoch_q;
    result_o.loads = count_load(loads_q, load_i);
    result_o.open_cycle = not_before_q;
  end

  // Arm, collect, complete, cancel
  always_comb begin
    armed_d = armed_q;
    pending_d = remaining;
    not_before_d = not_before_q;
    epoch_d = epoch_q;
    loads_d = count_load(loads_q, load_i);
    parity_d = parity_step;
    erasure_d = erasure_step;
    flags_d = flags_step;

    if (cancel_i) begin
      armed_d   = 1'b0;
      pending_d = '0;
    end else if (arm_valid_i) begin
      armed_d = 1'b1;
      pending_d = {arm_i.remote_mask[NumChannels-1:0], arm_i.local_mask[NumChannels-1:0]};
      not_before_d = arm_i.not_before;
      epoch_d = epoch_i;
      loads_d = count_load('0, load_i);
      parity_d = 1'b0;
      erasure_d = 1'b0;
      flags_d = '0;
    end else if (complete) begin
      armed_d   = 1'b0;
      pending_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      pending_q <= '0;
    end else begin
      armed_q   <= armed_d;
      pending_q <= pending_d;
    end
  end

  // Collection fields are only read while armed
  always_ff @(posedge clk_i) begin
    not_before_q <= not_before_d;
    epoch_q <= epoch_d;
    loads_q <= loads_d;
    parity_q <= parity_d;
    erasure_q <= erasure_d;
    flags_q <= flags_d;
  end

  assign armed_o = armed_q;

  // Collection invariants
  `KRK_ASSERT(complete_only_when_armed, result_o.valid |-> armed_q, clk_i, rst_ni)
  `KRK_ASSERT(complete_disarms, result_o.valid |=> !armed_q, clk_i, rst_ni)
  `KRK_ASSERT(arm_restarts, arm_valid_i && !cancel_i |=> armed_q, clk_i, rst_ni)
  `KRK_ASSERT(cancel_disarms, cancel_i |=> !armed_q, clk_i, rst_ni)
  `KRK_ASSERT(result_state_binary, result_o.valid |-> !result_o.state[1], clk_i, rst_ni)

  // Member collection
  `KRK_ASSERT(idle_unit_waits_for_none, armed_q || pending_q == '0, clk_i, rst_ni)
  `KRK_ASSERT(member_taken_once,
              arm_valid_i || ((take & ~pending_q) == '0 && (pending_d & ~pending_q) == '0), clk_i,
              rst_ni)

endmodule
