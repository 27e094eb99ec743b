// Router proof harness

module krk_router_formal
  import krk_pkg::*;
#(
    parameter int NumChannels = 2,
    parameter int NumSequencers = 2,
    parameter int NumParity = 1,
    parameter int NumSlots = 2
) (
    input logic                                         clk_i,
    input logic [               $bits(time_info_t)-1:0] time_bits_i,
    input logic [      NumChannels*$bits(result_t)-1:0] local_bits_i,
    input logic [      NumChannels*$bits(result_t)-1:0] remote_bits_i,
    input logic                                         link_gap_i,
    input logic [   NumSequencers*$bits(arm_req_t)-1:0] arm_bits_i,
    input logic [NumSequencers*$bits(parity_arm_t)-1:0] parity_arm_bits_i,
    input logic [                    NumSequencers-1:0] release_valid_i,
    input logic [             NumSequencers*SLOT_W-1:0] release_slot_bits_i,
    input logic [                    NumSequencers-1:0] soft_reset_i,
    input logic [                 $bits(reg_req_t)-1:0] reg_req_bits_i
);

  // Hold reset for the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  time_info_t time_info;
  result_t local_result[NumChannels];
  result_t remote_result[NumChannels];
  arm_req_t arm[NumSequencers];
  parity_arm_t parity_arm[NumSequencers];
  logic [SLOT_W-1:0] release_slot[NumSequencers];
  reg_req_t reg_req;

  assign time_info = time_bits_i;
  assign reg_req   = reg_req_bits_i;

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign local_result[c]  = local_bits_i[c*$bits(result_t)+:$bits(result_t)];
    assign remote_result[c] = remote_bits_i[c*$bits(result_t)+:$bits(result_t)];
  end

  for (genvar s = 0; s < NumSequencers; s++) begin : g_sequencer
    assign arm[s] = arm_bits_i[s*$bits(arm_req_t)+:$bits(arm_req_t)];
    assign parity_arm[s] = parity_arm_bits_i[s*$bits(parity_arm_t)+:$bits(parity_arm_t)];
    assign release_slot[s] = release_slot_bits_i[s*SLOT_W+:SLOT_W];
  end

  slot_status_t slot_status[NumSequencers][NumSlots];
  logic [NumParity-1:0] parity_enable;
  logic [SEQ_W-1:0] parity_owner[NumParity];
  result_t local_out[NumChannels];
  result_t remote_out[NumChannels];
  logic [NumChannels-1:0] remote_record_enable;
  reg_rsp_t reg_rsp;

  krk_router #(
      .NumChannels  (NumChannels),
      .NumSequencers(NumSequencers),
      .NumParity    (NumParity),
      .NumSlots     (NumSlots)
  ) u_router (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .local_time_i          (time_info),
      .remote_time_i         (time_info),
      .parity_time_i         (time_info),
      .wait_time_i           (time_info),
      .local_i               (local_result),
      .remote_i              (remote_result),
      .link_gap_i            (link_gap_i),
      .arm_i                 (arm),
      .parity_arm_i          (parity_arm),
      .release_valid_i       (release_valid_i),
      .release_slot_i        (release_slot),
      .soft_reset_i          (soft_reset_i),
      .slot_status_o         (slot_status),
      .parity_enable_o       (parity_enable),
      .parity_owner_o        (parity_owner),
      .local_o               (local_out),
      .remote_o              (remote_out),
      .remote_record_enable_o(remote_record_enable),
      .reg_req_i             (reg_req),
      .reg_rsp_o             (reg_rsp)
  );

  krk_router_check #(
      .NumChannels  (NumChannels),
      .NumSequencers(NumSequencers),
      .NumSlots     (NumSlots)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .time_i         (time_info),
      .local_i        (local_result),
      .remote_i       (remote_result),
      .arm_i          (arm),
      .release_valid_i(release_valid_i),
      .release_slot_i (release_slot),
      .soft_reset_i   (soft_reset_i),
      .slot_status_i  (slot_status)
  );

  // ---------------------------------------------------------------------------
  // Parity units
  // ---------------------------------------------------------------------------

  // Each unit is followed from the ports: the arm of its bound owner, the
  // members as they enter and as they are kept, and the loads. The unit must
  // fold each masked member once, the first time it qualifies, and put the
  // same result on its bus slot.
  localparam int NumMembers = 2 * NumChannels;

  function automatic logic joins(logic valid, epoch_t epoch, load_count_t loads,
                                 deadline_t open_cycle, epoch_t want_epoch,
                                 deadline_t not_before);
    return valid && epoch == want_epoch && loads != load_count_t'(LOAD_COUNT_MAX) &&
        time_reached(open_cycle, not_before);
  endfunction

  function automatic load_count_t add_load(load_count_t loads, logic load);
    if (load && loads != load_count_t'(LOAD_COUNT_MAX)) begin
      return loads + 1'b1;
    end
    return loads;
  endfunction

  bus_result_t entering[NumMembers];
  bus_result_t kept_member[NumMembers];

  for (genvar c = 0; c < NumChannels; c++) begin : g_member_view
    always_comb begin
      entering[c] = '0;
      entering[c].valid = local_result[c].valid;
      entering[c].state = local_result[c].state;
      entering[c].flags = local_result[c].flags;
      entering[c].epoch = local_result[c].epoch;
      entering[c].loads = local_result[c].loads;
      entering[c].open_cycle = local_result[c].open_time[DEADLINE_W-1:0];
      entering[NumChannels+c] = '0;
      entering[NumChannels+c].valid = remote_result[c].valid;
      entering[NumChannels+c].state = remote_result[c].state;
      entering[NumChannels+c].flags = remote_result[c].flags;
      entering[NumChannels+c].epoch = remote_result[c].epoch;
      entering[NumChannels+c].loads = remote_result[c].loads;
      entering[NumChannels+c].open_cycle = remote_result[c].open_time[DEADLINE_W-1:0];
    end
  end

  // The checker's kept results are those the parity units test. A load drops
  // them, but the results on the bus in its cycle are still tested, with the
  // load counted, as the request slots test them.
  for (genvar m = 0; m < NumMembers; m++) begin : g_kept_view
    always_comb begin
      kept_member[m] = '0;
      if (time_info.load) begin
        kept_member[m].valid = u_check.arrived[m].valid;
        kept_member[m].state = u_check.arrived[m].state;
        kept_member[m].flags = u_check.arrived[m].flags;
        kept_member[m].epoch = u_check.arrived[m].epoch;
        kept_member[m].loads = u_check.arrived[m].loads;
        kept_member[m].open_cycle = u_check.arrived[m].open_cycle;
      end else begin
        kept_member[m].valid = u_check.kept[m].valid;
        kept_member[m].state = u_check.kept[m].state;
        kept_member[m].flags = u_check.kept[m].flags;
        kept_member[m].epoch = u_check.kept[m].epoch;
        kept_member[m].loads = u_check.kept[m].loads;
        kept_member[m].open_cycle = u_check.kept[m].open_cycle;
      end
    end
  end

  logic [NumParity-1:0] unit_accept;
  bus_result_t unit_expected[NumParity];

  for (genvar u = 0; u < NumParity; u++) begin : g_unit
    logic bound;
    logic [SEQ_W-1:0] owner;
    parity_arm_t owner_arm;
    logic cancel;
    logic accept;
    logic armed_q;
    logic [NumMembers-1:0] pending_q;
    deadline_t not_before_q;
    epoch_t epoch_q;
    load_count_t loads_q;
    logic parity_q;
    logic erasure_q;
    result_flags_t flags_q;
    logic [NumMembers-1:0] take;
    logic [NumMembers-1:0] remaining;
    logic parity_step;
    logic erasure_step;
    result_flags_t flags_step;
    logic complete;
    bus_result_t expected;

    assign owner = parity_owner[u];
    assign bound = parity_enable[u] && 32'(owner) < NumSequencers;
    assign owner_arm = bound ? parity_arm[owner] : '0;
    assign cancel = bound && soft_reset_i[owner];
    assign accept = owner_arm.valid && 32'(owner_arm.unit) == u && !cancel;
    assign unit_accept[u] = accept;

    // Fold the members that qualify this cycle, kept ones first
    always_comb begin
      parity_step  = parity_q;
      erasure_step = erasure_q;
      flags_step   = flags_q;
      for (int m = 0; m < NumMembers; m++) begin
        bus_result_t chosen;
        logic from_kept;
        logic from_entering;
        from_kept = joins(kept_member[m].valid, kept_member[m].epoch, kept_member[m].loads,
                          kept_member[m].open_cycle, epoch_q, not_before_q);
        from_entering = joins(entering[m].valid, entering[m].epoch, entering[m].loads,
                              entering[m].open_cycle, epoch_q, not_before_q);
        take[m] = armed_q && pending_q[m] && (from_kept || from_entering);
        chosen = from_kept ? kept_member[m] : entering[m];
        if (take[m]) begin
          parity_step ^= chosen.state == 2'd1;
          erasure_step |= chosen.state[1] || chosen.flags.erasure;
          flags_step |= chosen.flags;
        end
      end
    end

    assign remaining = pending_q & ~take;
    assign complete = armed_q && remaining == '0 && !cancel && !accept;

    always_comb begin
      expected = '0;
      expected.valid = complete;
      expected.state = {1'b0, parity_step};
      expected.flags = flags_step;
      expected.flags.erasure = erasure_step;
      expected.epoch = epoch_q;
      expected.loads = add_load(loads_q, time_info.load);
      expected.open_cycle = not_before_q;
    end

    assign unit_expected[u] = expected;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        armed_q   <= 1'b0;
        pending_q <= '0;
      end else if (cancel) begin
        armed_q   <= 1'b0;
        pending_q <= '0;
      end else if (accept) begin
        armed_q   <= 1'b1;
        pending_q <= {owner_arm.remote_mask[NumChannels-1:0], owner_arm.local_mask[NumChannels-1:0]};
      end else if (complete) begin
        armed_q   <= 1'b0;
        pending_q <= '0;
      end else begin
        pending_q <= remaining;
      end
    end

    always_ff @(posedge clk_i) begin
      if (accept) begin
        not_before_q <= owner_arm.not_before;
        epoch_q <= time_info.epoch;
        loads_q <= add_load('0, time_info.load);
        parity_q <= 1'b0;
        erasure_q <= 1'b0;
        flags_q <= '0;
      end else begin
        loads_q <= add_load(loads_q, time_info.load);
        parity_q <= parity_step;
        erasure_q <= erasure_step;
        flags_q <= flags_step;
      end
    end

    bus_result_t actual;
    logic result_matches;

    assign actual = u_router.parity_result[u];
    assign result_matches = actual.valid == expected.valid && (!expected.valid ||
        (actual.state == expected.state && actual.flags == expected.flags &&
         actual.epoch == expected.epoch && actual.loads == expected.loads &&
         actual.open_cycle == expected.open_cycle));

    // Every masked member once, only from the bound owner's arm
    parity_result_expected :
    assert property (@(posedge clk_i) disable iff (!rst_n) result_matches);

    // The unit's collection state, which the induction needs
    lemma_parity_state :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        u_router.g_parity[u].u_parity.armed_q == armed_q &&
        u_router.g_parity[u].u_parity.pending_q == pending_q && (armed_q || pending_q == '0) &&
        (!armed_q ||
        (u_router.g_parity[u].u_parity.not_before_q == not_before_q &&
         u_router.g_parity[u].u_parity.epoch_q == epoch_q &&
         u_router.g_parity[u].u_parity.loads_q == loads_q &&
         u_router.g_parity[u].u_parity.parity_q == parity_q &&
         u_router.g_parity[u].u_parity.erasure_q == erasure_q &&
         u_router.g_parity[u].u_parity.flags_q == flags_q)));
  end

  // Parity results on the bus and kept as the request slots see them. A load
  // or an accepted arm of the unit drops the kept result in its own cycle.
  bus_result_t unit_bus_q[NumParity];
  bus_result_t unit_kept_q[NumParity];
  bus_result_t unit_kept[NumParity];
  logic [NumParity-1:0] unit_hidden;

  always_comb begin
    for (int u = 0; u < NumParity; u++) begin
      unit_kept[u] = unit_bus_q[u].valid ? unit_bus_q[u] : unit_kept_q[u];
      unit_kept[u].loads = add_load(unit_kept[u].loads, time_info.load);
      unit_hidden[u] = time_info.load || unit_accept[u];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      unit_bus_q  <= '{default: '0};
      unit_kept_q <= '{default: '0};
    end else begin
      for (int u = 0; u < NumParity; u++) begin
        unit_bus_q[u] <= unit_expected[u];
        unit_kept_q[u] <= unit_bus_q[u].valid ? unit_bus_q[u] : unit_kept_q[u];
        if (unit_hidden[u]) begin
          unit_kept_q[u].valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request slots on parity units and on no source
  // ---------------------------------------------------------------------------

  // A slot armed on a parity unit fills with the first qualifying parity
  // result. A slot armed on a source that does not exist never fills, so its
  // wait ends with the timeout default. An unfilled slot shows only the link
  // gap seen while it was armed.
  for (genvar s = 0; s < NumSequencers; s++) begin : g_slots
    logic on_parity;
    logic no_source;
    logic [SEQ_W-1:0] arm_unit;

    assign on_parity = arm[s].kind == SRC_KIND_PARITY && 32'(arm[s].index) < NumParity;
    assign no_source = arm[s].kind == SRC_KIND_PARITY ? 32'(arm[s].index) >= NumParity :
        arm[s].kind == SRC_KIND_LOCAL || arm[s].kind == SRC_KIND_REMOTE ?
        32'(arm[s].index) >= NumChannels : 1'b1;
    assign arm_unit = SEQ_W'(arm[s].index);

    for (genvar k = 0; k < NumSlots; k++) begin : g_slot
      logic arm_hit;
      logic release_hit;
      logic armed_q;
      logic parity_q;
      logic none_q;
      logic [SEQ_W-1:0] unit_q;
      epoch_t epoch_q;
      deadline_t not_before_q;
      logic filled_q;
      logic gap_q;
      logic [STATE_W-1:0] state_q;
      result_flags_t flags_q;
      bus_result_t arm_candidate;
      bus_result_t wait_candidate;
      logic arm_fill;
      logic wait_fill;
      slot_status_t status;

      assign status = slot_status[s][k];
      assign arm_hit = arm[s].valid && 32'(arm[s].slot) == k;
      assign release_hit = release_valid_i[s] && 32'(release_slot[s]) == k;
      assign arm_candidate = unit_kept[arm_unit];
      assign wait_candidate = unit_kept[unit_q];
      assign arm_fill = on_parity && !unit_hidden[arm_unit] && joins(
          arm_candidate.valid, arm_candidate.epoch, arm_candidate.loads,
          arm_candidate.open_cycle, time_info.epoch, arm[s].not_before);
      assign wait_fill = armed_q && parity_q && !filled_q && joins(
          wait_candidate.valid, wait_candidate.epoch, wait_candidate.loads,
          wait_candidate.open_cycle, epoch_q, not_before_q);

      always_ff @(posedge clk_i or negedge rst_n) begin
        if (!rst_n) begin
          armed_q <= 1'b0;
          parity_q <= 1'b0;
          none_q <= 1'b0;
          unit_q <= '0;
          epoch_q <= '0;
          not_before_q <= '0;
          filled_q <= 1'b0;
          gap_q <= 1'b0;
          state_q <= '0;
          flags_q <= '0;
        end else if (soft_reset_i[s]) begin
          armed_q  <= 1'b0;
          parity_q <= 1'b0;
          none_q   <= 1'b0;
          filled_q <= 1'b0;
          gap_q    <= 1'b0;
        end else if (arm_hit) begin
          armed_q <= 1'b1;
          parity_q <= on_parity;
          none_q <= no_source;
          unit_q <= arm_unit;
          epoch_q <= time_info.epoch;
          not_before_q <= arm[s].not_before;
          filled_q <= arm_fill;
          gap_q <= link_gap_i;
          state_q <= arm_candidate.state;
          flags_q <= arm_candidate.flags;
        end else if (release_hit) begin
          armed_q  <= 1'b0;
          parity_q <= 1'b0;
          none_q   <= 1'b0;
          filled_q <= 1'b0;
          gap_q    <= 1'b0;
        end else if (wait_fill) begin
          filled_q <= 1'b1;
          state_q  <= wait_candidate.state;
          flags_q  <= wait_candidate.flags;
        end else if (armed_q && link_gap_i) begin
          gap_q <= 1'b1;
        end
      end

      slot_status_t unfilled;

      always_comb begin
        unfilled = '0;
        unfilled.flags.link_gap = gap_q;
      end

      parity_captured :
      assert property (@(posedge clk_i) disable iff (!rst_n)
          !(parity_q && filled_q) || (status.filled && status.state == state_q &&
                                      status.flags == flags_q));
      parity_qualified :
      assert property (@(posedge clk_i) disable iff (!rst_n)
          !(parity_q && status.filled) || filled_q);
      cover_parity_filled :
      cover property (@(posedge clk_i) disable iff (!rst_n) parity_q && status.filled);
      cover_gap_remembered :
      cover property (@(posedge clk_i) disable iff (!rst_n) none_q && status.flags.link_gap);

      no_source_never_fills :
      assert property (@(posedge clk_i) disable iff (!rst_n) !(none_q && status.filled));
      unfilled_shows_gap :
      assert property (@(posedge clk_i) disable iff (!rst_n)
          !armed_q || filled_q || u_check.g_sequencer[s].g_slot[k].filled_q || status == unfilled);
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------

  function automatic logic serial_joins(bus_result_t kept, logic [SERIAL_W-1:0] serial,
                                        epoch_t epoch, deadline_t not_before);
    return kept.serial == serial &&
        joins(kept.valid, kept.epoch, kept.loads, kept.open_cycle, epoch, not_before);
  endfunction

  // The kept results of the router are those of the shadows
  logic kept_ok;

  always_comb begin
    kept_ok = 1'b1;
    for (int m = 0; m < NumMembers; m++) begin
      bus_result_t raw;
      raw = u_check.arrived_q[m].valid ? bus_result_t'(u_check.arrived_q[m]) :
          bus_result_t'(u_check.kept_q[m]);
      if (u_router.kept[m].valid != raw.valid) kept_ok = 1'b0;
      if (raw.valid && (u_router.kept[m].serial != raw.serial ||
          u_router.kept[m].state != raw.state || u_router.kept[m].flags != raw.flags ||
          u_router.kept[m].epoch != raw.epoch ||
          u_router.kept[m].loads != add_load(raw.loads, time_info.load) ||
          u_router.kept[m].open_cycle != raw.open_cycle)) begin
        kept_ok = 1'b0;
      end
    end
    for (int u = 0; u < NumParity; u++) begin
      bus_result_t rtl_kept;
      rtl_kept = u_router.kept[NumMembers+u];
      if (rtl_kept.valid != unit_kept[u].valid) kept_ok = 1'b0;
      if (unit_kept[u].valid && (rtl_kept.state != unit_kept[u].state ||
          rtl_kept.flags != unit_kept[u].flags || rtl_kept.epoch != unit_kept[u].epoch ||
          rtl_kept.loads != unit_kept[u].loads ||
          rtl_kept.open_cycle != unit_kept[u].open_cycle)) begin
        kept_ok = 1'b0;
      end
    end
  end

  lemma_kept :
  assert property (@(posedge clk_i) disable iff (!rst_n) kept_ok);

  // Every request slot agrees with its shadow, and an unfilled one has seen
  // no qualifying kept result
  for (genvar s = 0; s < NumSequencers; s++) begin : g_slot_lemma
    for (genvar k = 0; k < NumSlots; k++) begin : g_slot
      logic slot_ok;

      always_comb begin
        logic armed;
        logic tracked;
        logic on_parity;
        logic none;
        slot_status_t status;
        bus_result_t candidate;
        armed = g_slots[s].g_slot[k].armed_q;
        tracked = u_check.g_sequencer[s].g_slot[k].tracked_q;
        on_parity = g_slots[s].g_slot[k].parity_q;
        none = g_slots[s].g_slot[k].none_q;
        status = u_router.g_wait[s].u_wait.g_slot[k].status_q;
        slot_ok = u_router.g_wait[s].u_wait.g_slot[k].armed_q == armed &&
            u_check.g_sequencer[s].g_slot[k].armed_q == armed &&
            (!armed || 32'(tracked) + 32'(on_parity) + 32'(none) == 1) &&
            (armed || (!tracked && !on_parity && !none && status == '0));
        if (tracked) begin
          candidate = u_router.kept[u_check.g_sequencer[s].g_slot[k].source_q];
          if (!u_router.g_wait[s].u_wait.g_slot[k].source_ok_q ||
              u_router.g_wait[s].u_wait.g_slot[k].any_serial_q ||
              32'(u_router.g_wait[s].u_wait.g_slot[k].source_q) !=
              32'(u_check.g_sequencer[s].g_slot[k].source_q) ||
              u_router.g_wait[s].u_wait.g_slot[k].serial_q !=
              u_check.g_sequencer[s].g_slot[k].serial_q ||
              u_router.g_wait[s].u_wait.g_slot[k].epoch_q !=
              u_check.g_sequencer[s].g_slot[k].epoch_q ||
              u_router.g_wait[s].u_wait.g_slot[k].not_before_q !=
              u_check.g_sequencer[s].g_slot[k].not_before_q ||
              status.filled != u_check.g_sequencer[s].g_slot[k].filled_q) begin
            slot_ok = 1'b0;
          end
          if (!u_check.g_sequencer[s].g_slot[k].filled_q &&
              !u_check.arrived_q[u_check.g_sequencer[s].g_slot[k].source_q].valid &&
              serial_joins(candidate, u_check.g_sequencer[s].g_slot[k].serial_q,
                           u_check.g_sequencer[s].g_slot[k].epoch_q,
                           u_check.g_sequencer[s].g_slot[k].not_before_q)) begin
            slot_ok = 1'b0;
          end
        end
        if (on_parity) begin
          candidate = unit_kept[g_slots[s].g_slot[k].unit_q];
          if (32'(g_slots[s].g_slot[k].unit_q) >= NumParity ||
              !u_router.g_wait[s].u_wait.g_slot[k].source_ok_q ||
              !u_router.g_wait[s].u_wait.g_slot[k].any_serial_q ||
              32'(u_router.g_wait[s].u_wait.g_slot[k].source_q) !=
              NumMembers + 32'(g_slots[s].g_slot[k].unit_q) ||
              u_router.g_wait[s].u_wait.g_slot[k].epoch_q != g_slots[s].g_slot[k].epoch_q ||
              u_router.g_wait[s].u_wait.g_slot[k].not_before_q !=
              g_slots[s].g_slot[k].not_before_q ||
              status.filled != g_slots[s].g_slot[k].filled_q) begin
            slot_ok = 1'b0;
          end
          if (!g_slots[s].g_slot[k].filled_q &&
              !unit_bus_q[g_slots[s].g_slot[k].unit_q].valid &&
              joins(candidate.valid, candidate.epoch, candidate.loads, candidate.open_cycle,
                    g_slots[s].g_slot[k].epoch_q, g_slots[s].g_slot[k].not_before_q)) begin
            slot_ok = 1'b0;
          end
        end
        if (none && (u_router.g_wait[s].u_wait.g_slot[k].source_ok_q || status.filled)) begin
          slot_ok = 1'b0;
        end
      end

      lemma_slot :
      assert property (@(posedge clk_i) disable iff (!rst_n) slot_ok);
    end
  end

endmodule
