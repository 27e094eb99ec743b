// Result router

`include "krk_assert.svh"

module krk_router
  import krk_pkg::*;
#(
    parameter int NumChannels = N_CHANNELS,
    parameter int NumSequencers = N_SEQUENCERS,
    parameter int NumParity = N_PARITY,
    parameter int NumSlots = N_REQ_SLOTS
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  time_info_t                       local_time_i,
    input  time_info_t                       remote_time_i,
    input  time_info_t                       parity_time_i,
    input  time_info_t                       wait_time_i,
    input  result_t                          local_i               [  NumChannels],
    input  result_t                          remote_i              [  NumChannels],
    input  logic                             link_gap_i,
    input  arm_req_t                         arm_i                 [NumSequencers],
    input  parity_arm_t                      parity_arm_i          [NumSequencers],
    input  logic         [NumSequencers-1:0] release_valid_i,
    input  logic         [       SLOT_W-1:0] release_slot_i        [NumSequencers],
    input  logic         [NumSequencers-1:0] soft_reset_i,
    output slot_status_t                     slot_status_o         [NumSequencers][NumSlots],
    output logic         [    NumParity-1:0] parity_enable_o,
    output logic         [        SEQ_W-1:0] parity_owner_o        [    NumParity],
    output result_t                          local_o               [  NumChannels],
    output result_t                          remote_o              [  NumChannels],
    output logic         [  NumChannels-1:0] remote_record_enable_o,
    input  reg_req_t                         reg_req_i,
    output reg_rsp_t                         reg_rsp_o
);

  localparam int NumMembers = 2 * NumChannels;
  localparam int NumBus = NumMembers + NumParity;

  `KRK_ASSERT_INIT(sequencer_count_fits, NumSequencers >= 1 && NumSequencers <= N_SEQUENCERS)
  `KRK_ASSERT_INIT(parity_count_fits, NumParity >= 1 && NumParity <= N_PARITY)

  // The bus carries no IQ and only the low cycle bits of the opening time
  function automatic bus_result_t to_bus(result_t result);
    bus_result_t slot;
    logic unused_fields;
    unused_fields = ^{result.i, result.q, result.open_time[OPEN_TIME_W-1:DEADLINE_W], result.tag};
    slot.valid = result.valid;
    slot.serial = result.tag[SERIAL_W-1:0];
    slot.state = result.state;
    slot.flags = result.flags;
    slot.epoch = result.epoch;
    slot.loads = result.loads;
    slot.open_cycle = result.open_time[DEADLINE_W-1:0];
    return slot;
  endfunction

  // Take the time from four identical copies, each driving one share of the
  // kept results, because one register cannot drive the load bit to all 52
  // bus slots of the 24-qubit chip in a cycle
  logic local_load;
  logic remote_load;
  logic parity_load;
  logic wait_load;
  logic unused_time;

  assign local_load = local_time_i.load;
  assign remote_load = remote_time_i.load;
  assign parity_load = parity_time_i.load;
  assign wait_load = wait_time_i.load;
  assign unused_time = ^{local_time_i.now, local_time_i.epoch, remote_time_i.now,
                        remote_time_i.epoch, parity_time_i.now, wait_time_i.now};

  `KRK_ASSERT(
      time_copies_agree,
      local_time_i == remote_time_i && local_time_i == parity_time_i && local_time_i == wait_time_i,
      clk_i, rst_ni)

  // Kept results count the load of the cycle in which they are tested
  function automatic load_count_t count_load(load_count_t loads, logic load);
    if (load && loads != load_count_t'(LOAD_COUNT_MAX)) begin
      return loads + 1'b1;
    end
    return loads;
  endfunction

  // Pass the results on, registered, to the record path and the link
  logic [NumChannels-1:0] local_valid_q;
  logic [NumChannels-1:0] remote_valid_q;
  result_t local_q[NumChannels];
  result_t remote_q[NumChannels];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_valid_q  <= '0;
      remote_valid_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        local_valid_q[c]  <= local_i[c].valid;
        remote_valid_q[c] <= remote_i[c].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    local_q  <= local_i;
    remote_q <= remote_i;
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_stream
    always_comb begin
      local_o[c] = local_q[c];
      local_o[c].valid = local_valid_q[c];
      remote_o[c] = remote_q[c];
      remote_o[c].valid = remote_valid_q[c];
    end
  end

  // Parity results, registered into the kept results like the channel slots
  bus_result_t parity_result[NumParity];
  logic [NumParity-1:0] parity_arm_accept;

  // Keep the last result of every bus slot
  logic [NumChannels-1:0] last_local_valid_d;
  logic [NumChannels-1:0] last_local_valid_q;
  result_t last_local_d[NumChannels];
  result_t last_local_q[NumChannels];
  logic [NumChannels-1:0] last_remote_valid_d;
  logic [NumChannels-1:0] last_remote_valid_q;
  bus_result_t last_remote_d[NumChannels];
  bus_result_t last_remote_q[NumChannels];
  logic [NumParity-1:0] last_parity_valid_d;
  logic [NumParity-1:0] last_parity_valid_q;
  bus_result_t last_parity_d[NumParity];
  bus_result_t last_parity_q[NumParity];

  // A result entering in a load cycle is kept, and everything older is dropped
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      last_local_valid_d[c] = last_local_valid_q[c] && !local_load;
      last_local_d[c] = last_local_q[c];
      if (local_i[c].valid) begin
        last_local_valid_d[c] = 1'b1;
        last_local_d[c] = local_i[c];
      end

      last_remote_valid_d[c] = last_remote_valid_q[c] && !remote_load;
      last_remote_d[c] = last_remote_q[c];
      if (remote_i[c].valid) begin
        last_remote_valid_d[c] = 1'b1;
        last_remote_d[c] = to_bus(remote_i[c]);
      end
    end

    for (int u = 0; u < NumParity; u++) begin
      last_parity_valid_d[u] = last_parity_valid_q[u] && !parity_load && !parity_arm_accept[u];
      last_parity_d[u] = last_parity_q[u];
      if (parity_result[u].valid) begin
        last_parity_valid_d[u] = 1'b1;
        last_parity_d[u] = parity_result[u];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_local_valid_q  <= '0;
      last_remote_valid_q <= '0;
      last_parity_valid_q <= '0;
    end else begin
      last_local_valid_q  <= last_local_valid_d;
      last_remote_valid_q <= last_remote_valid_d;
      last_parity_valid_q <= last_parity_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    last_local_q  <= last_local_d;
    last_remote_q <= last_remote_d;
    last_parity_q <= last_parity_d;
  end

  // Kept results as the wait units and parity units see them. A load hides
  // every kept result from an arm in its own cycle, and an accepted parity arm
  // hides the result of its unit.
  result_t last_local_view[NumChannels];
  bus_result_t kept[NumBus];
  logic [NumBus-1:0] hidden;
  bus_result_t member_last[NumMembers];
  logic [NumMembers-1:0] on_bus;

  assign on_bus = {remote_valid_q, local_valid_q};

  for (genvar c = 0; c < NumChannels; c++) begin : g_kept_channel
    always_comb begin
      last_local_view[c] = last_local_q[c];
      last_local_view[c].valid = last_local_valid_q[c] && !local_load;
      kept[c] = to_bus(last_local_q[c]);
      kept[c].valid = last_local_valid_q[c];
      kept[c].loads = count_load(last_local_q[c].loads, local_load);
      kept[NumChannels+c] = last_remote_q[c];
      kept[NumChannels+c].valid = last_remote_valid_q[c];
      kept[NumChannels+c].loads = count_load(last_remote_q[c].loads, remote_load);
    end
  end

  for (genvar u = 0; u < NumParity; u++) begin : g_kept_parity
    always_comb begin
      kept[NumMembers+u] = last_parity_q[u];
      kept[NumMembers+u].valid = last_parity_valid_q[u];
      kept[NumMembers+u].loads = count_load(last_parity_q[u].loads, parity_load);
    end
    assign hidden[NumMembers+u] = wait_load || parity_arm_accept[u];
  end

  // In a load cycle a parity unit still tests the results on the bus, with the
  // load counted, because a unit armed in the cycle before has not seen them yet
  for (genvar m = 0; m < NumMembers; m++) begin : g_kept_member
    logic member_load;

    assign member_load = m < NumChannels ? local_load : remote_load;
    assign hidden[m]   = wait_load;

    always_comb begin
      member_last[m] = kept[m];
      member_last[m].valid = member_load ? on_bus[m] : kept[m].valid;
    end
  end

  // Members as they enter, for the parity units
  bus_result_t member[NumMembers];

  for (genvar c = 0; c < NumChannels; c++) begin : g_member
    assign member[c] = to_bus(local_i[c]);
    assign member[NumChannels+c] = to_bus(remote_i[c]);
  end

  // Register window
  logic [NumParity-1:0] parity_enable;
  logic [SEQ_W-1:0] parity_owner[NumParity];

  krk_router_regs #(
      .NumChannels(NumChannels),
      .NumParity  (NumParity)
  ) u_regs (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .reg_req_i             (reg_req_i),
      .reg_rsp_o             (reg_rsp_o),
      .last_local_i          (last_local_view),
      .parity_enable_o       (parity_enable),
      .parity_owner_o        (parity_owner),
      .remote_record_enable_o(remote_record_enable_o)
  );

  assign parity_enable_o = parity_enable;
  assign parity_owner_o  = parity_owner;

  // Parity units, armed and cancelled only through their owner
  for (genvar u = 0; u < NumParity; u++) begin : g_parity
    logic bound;
    parity_arm_t owner_arm;
    logic owner_reset;
    logic cancel;
    logic armed;

    assign bound = parity_enable[u] && 32'(parity_owner[u]) < NumSequencers;
    assign owner_arm = bound ? parity_arm_i[SEQ_SEL_W'(parity_owner[u])] : '0;
    assign owner_reset = bound && soft_reset_i[SEQ_SEL_W'(parity_owner[u])];
    assign cancel = owner_reset;
    assign parity_arm_accept[u] = owner_arm.valid && 32'(owner_arm.unit) == u && !owner_reset;

    krk_parity_unit #(
        .NumChannels(NumChannels)
    ) u_parity (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .member_i   (member),
        .last_i     (member_last),
        .arm_valid_i(parity_arm_accept[u]),
        .arm_i      (owner_arm),
        .epoch_i    (parity_time_i.epoch),
        .load_i     (parity_load),
        .cancel_i   (cancel),
        .armed_o    (armed),
        .result_o   (parity_result[u])
    );

    `KRK_ASSERT(result_needs_arm, parity_result[u].valid |-> armed, clk_i, rst_ni)

`ifndef SYNTHESIS
    // Members on the bus in a load cycle, judged by the loads they entered with
    for (genvar m = 0; m < NumMembers; m++) begin : g_load_member
      load_count_t entry_loads;
      logic in_round;
      logic fresh;

      assign entry_loads = m < NumChannels ? last_local_q[m%NumChannels].loads :
          last_remote_q[m%NumChannels].loads;
      assign in_round = parity_load && on_bus[m] && u_parity.pending_q[m] &&
          kept[m].epoch == u_parity.epoch_q && time_reached(
          kept[m].open_cycle, u_parity.not_before_q
      );
      assign fresh = 32'(entry_loads) < LOAD_COUNT_MAX - 1;

      `KRK_ASSERT(fresh_member_joins, in_round && fresh |-> u_parity.take[m], clk_i, rst_ni)
      `KRK_ASSERT(stale_member_skipped, in_round && !fresh |-> !u_parity.from_last[m], clk_i,
                  rst_ni)
    end
`endif
  end

  // Wait units
  for (genvar s = 0; s < NumSequencers; s++) begin : g_wait
    krk_wait_unit #(
        .NumChannels(NumChannels),
        .NumParity  (NumParity),
        .NumSlots   (NumSlots)
    ) u_wait (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .kept_i         (kept),
        .hidden_i       (hidden),
        .epoch_i        (wait_time_i.epoch),
        .link_gap_i     (link_gap_i),
        .arm_i          (arm_i[s]),
        .release_valid_i(release_valid_i[s]),
        .release_slot_i (release_slot_i[s]),
        .soft_reset_i   (soft_reset_i[s]),
        .status_o       (slot_status_o[s])
    );
  end

  // Input checks
  for (genvar c = 0; c < NumChannels; c++) begin : g_input_check
    `KRK_ASSERT_KNOWN(local_valid_known, local_i[c].valid, clk_i, rst_ni)
    `KRK_ASSERT_KNOWN(remote_valid_known, remote_i[c].valid, clk_i, rst_ni)
    `KRK_ASSERT(local_tag_channel, local_i[c].valid |-> 32'(local_i[c].tag[TAG_W-1:SERIAL_W]) == c,
                clk_i, rst_ni)
    `KRK_ASSERT(remote_tag_channel,
                remote_i[c].valid |-> 32'(remote_i[c].tag[TAG_W-1:SERIAL_W]) == c, clk_i, rst_ni)
  end

  `KRK_ASSERT_KNOWN(link_gap_known, link_gap_i, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(load_known, {local_load, remote_load, parity_load, wait_load}, clk_i, rst_ni)

endmodule
