// Lookup-table decoder

`include "krk_assert.svh"

module krk_decoder
  import krk_pkg::*;
  import krk_decoder_pkg::*;
#(
    parameter  int NumChannels = N_CHANNELS,
    localparam int NumMembers  = 2 * NumChannels
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  bus_result_t                      member_i         [NumMembers],
    input  bus_result_t                      last_i           [NumMembers],
    input  decoder_config_t                  config_i,
    input  logic                             arm_valid_i,
    input  decode_arm_t                      arm_i,
    input  epoch_t                           epoch_i,
    input  logic                             load_i,
    input  logic                             cancel_i,
    input  logic                             clear_reference_i,
    input  table_request_t                   table_i,
    output logic                             table_ready_o,
    output logic                             table_done_o,
    output logic            [REG_DATA_W-1:0] table_rdata_o,
    output logic                             armed_o,
    output logic                             busy_o,
    output decoder_slot_t                    slot_o,
    output decode_event_t                    decode_o,
    output syndrome_t                        reference_o
);

  `KRK_ASSERT_INIT(channel_count_fits, NumChannels >= 1 && NumChannels <= N_CHANNELS)

  localparam correction_t PresentPairs = present_pairs();

  // Count loads from the arm, the arm cycle included
  function automatic load_count_t count_load(load_count_t loads, logic load);
    if (load && loads != load_count_t'(LOAD_COUNT_MAX)) begin
      return loads + 1'b1;
    end
    return loads;
  endfunction

  // A source names local channel c as member c and remote channel c as
  // member NumChannels + c
  function automatic logic names_member(logic remote, logic [CHANNEL_W-1:0] channel, int member);
    if (member < NumChannels) begin
      return !remote && 32'(channel) == member;
    end
    return remote && 32'(channel) == member - NumChannels;
  endfunction

  logic armed_d;
  logic armed_q;
  logic [SYNDROME_W-1:0] pending_d;
  logic [SYNDROME_W-1:0] pending_q;
  logic [SERIAL_W-1:0] serial_d;
  logic [SERIAL_W-1:0] serial_q;
  logic first_round_d;
  logic first_round_q;
  deadline_t not_before_d;
  deadline_t not_before_q;
  epoch_t epoch_d;
  epoch_t epoch_q;
  load_count_t loads_d;
  load_count_t loads_q;
  syndrome_t syndrome_d;
  syndrome_t syndrome_q;
  logic erasure_d;
  logic erasure_q;
  result_flags_t flags_d;
  result_flags_t flags_q;
  syndrome_t reference_d;
  syndrome_t reference_q;

  // Qualify every member once, from its kept result and its current input,
  // and take the kept result when both qualify
  logic [NumMembers-1:0] from_last;
  logic [NumMembers-1:0] from_input;
  decode_member_t candidate[NumMembers];

  for (genvar m = 0; m < NumMembers; m++) begin : g_member
    logic [STATE_W-1:0] state;
    result_flags_t flags;

    assign from_last[m] = last_i[m].valid && last_i[m].serial == serial_q &&
        last_i[m].epoch == epoch_q && last_i[m].loads != load_count_t'(LOAD_COUNT_MAX) &&
        time_reached(
        last_i[m].open_cycle, not_before_q
    );
    assign from_input[m] = member_i[m].valid && member_i[m].serial == serial_q &&
        member_i[m].epoch == epoch_q && member_i[m].loads != load_count_t'(LOAD_COUNT_MAX) &&
        time_reached(
        member_i[m].open_cycle, not_before_q
    );
    assign state = from_last[m] ? last_i[m].state : member_i[m].state;
    assign flags = from_last[m] ? last_i[m].flags : member_i[m].flags;

    always_comb begin
      candidate[m].qualified = from_last[m] || from_input[m];
      candidate[m].one = state == STATE_W'(1);
      candidate[m].erased = state[1] || flags.erasure;
      candidate[m].flags = flags;
    end
  end

  // Select the member of each source with a one-hot AND-OR over the members
  logic [SYNDROME_W-1:0] enabled;
  logic [SYNDROME_W-1:0] take;
  decode_member_t selected[SYNDROME_W];

  for (genvar b = 0; b < SYNDROME_W; b++) begin : g_source
    always_comb begin
      selected[b] = '0;
      for (int m = 0; m < NumMembers; m++) begin
        if (names_member(config_i.sources[b].remote, config_i.sources[b].channel, m)) begin
          selected[b] = selected[b] | candidate[m];
        end
      end
    end

    assign enabled[b] = config_i.sources[b].enable;
    assign take[b] = pending_q[b] && selected[b].qualified;
  end

  // Fold the results taken this cycle
  syndrome_t syndrome_step;
  logic erasure_step;
  result_flags_t flags_step;
  logic [SYNDROME_W-1:0] remaining;
  logic complete;
  logic stop;

  always_comb begin
    syndrome_step = syndrome_q;
    erasure_step  = erasure_q;
    flags_step    = flags_q;
    for (int b = 0; b < SYNDROME_W; b++) begin
      if (take[b]) begin
        syndrome_step[b] = selected[b].one;
        erasure_step |= selected[b].erased;
        flags_step |= selected[b].flags;
      end
    end
  end

  assign stop = cancel_i || arm_valid_i;
  assign remaining = pending_q & ~take;
  assign complete = armed_q && remaining == '0 && !stop;

  // Arm, collect, complete, cancel
  always_comb begin
    armed_d = armed_q;
    pending_d = remaining;
    serial_d = serial_q;
    first_round_d = first_round_q;
    not_before_d = not_before_q;
    epoch_d = epoch_q;
    loads_d = count_load(loads_q, load_i);
    syndrome_d = syndrome_step;
    erasure_d = erasure_step;
    flags_d = flags_step;

    if (cancel_i) begin
      armed_d   = 1'b0;
      pending_d = '0;
    end else if (arm_valid_i) begin
      armed_d = 1'b1;
      pending_d = enabled;
      serial_d = arm_i.serial;
      first_round_d = arm_i.first_round;
      not_before_d = arm_i.not_before;
      epoch_d = epoch_i;
      loads_d = count_load('0, load_i);
      syndrome_d = '0;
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
    serial_q <= serial_d;
    first_round_q <= first_round_d;
    not_before_q <= not_before_d;
    epoch_q <= epoch_d;
    loads_q <= loads_d;
    syndrome_q <= syndrome_d;
    erasure_q <= erasure_d;
    flags_q <= flags_d;
  end

  // Table address of the syndrome
  syndrome_t address;

  always_comb begin
    address = syndrome_step;
    if (config_i.difference && first_round_q) begin
      address = syndrome_step & config_i.first_mask;
    end else if (config_i.difference) begin
      address = syndrome_step ^ reference_q;
    end
  end

  // Lookup pipeline: address in r + 1, row in r + 2, bus slot in r + 3. A
  // cancel or re-arm up to r + 2 drops the decode.
  logic lookup_valid_q;
  logic select_valid_q;
  logic slot_valid_q;
  decode_stage_t lookup_d;
  decode_stage_t lookup_q;
  decode_stage_t select_d;
  decode_stage_t select_q;
  decode_stage_t slot_d;
  decode_stage_t slot_q;
  correction_t correction_d;
  correction_t correction_q;
  logic update_reference;

  always_comb begin
    lookup_d = '0;
    lookup_d.syndrome = syndrome_step;
    lookup_d.address = address;
    lookup_d.flags = flags_step;
    lookup_d.flags.erasure = erasure_step;
    lookup_d.epoch = epoch_q;
    lookup_d.loads = count_load(loads_q, load_i);
    lookup_d.not_before = not_before_q;
  end

  always_comb begin
    select_d = lookup_q;
    select_d.loads = count_load(lookup_q.loads, load_i);
    slot_d = select_q;
    slot_d.loads = count_load(select_q.loads, load_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      select_valid_q <= 1'b0;
      slot_valid_q   <= 1'b0;
    end else begin
      lookup_valid_q <= complete;
      select_valid_q <= lookup_valid_q && !stop;
      slot_valid_q   <= select_valid_q && !stop;
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_q <= lookup_d;
    select_q <= select_d;
    slot_q <= slot_d;
    correction_q <= correction_d;
  end

  // Correction and flip tables
  syndrome_t entry_flip;

  krk_decoder_table u_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_valid_i(lookup_valid_q),
      .lookup_row_i  (lookup_q.address[SYNDROME_W-1:TABLE_ENTRY_SEL_W]),
      .select_place_i(select_q.address[TABLE_ENTRY_SEL_W-1:0]),
      .correction_o  (correction_d),
      .flip_o        (entry_flip),
      .table_i       (table_i),
      .table_ready_o (table_ready_o),
      .table_done_o  (table_done_o),
      .table_rdata_o (table_rdata_o)
  );

  // Reference: syndrome XOR flip after a difference decode without erasure
  assign update_reference = select_valid_q && !stop && config_i.difference &&
      !select_q.flags.erasure;

  always_comb begin
    reference_d = reference_q;
    if (clear_reference_i) begin
      reference_d = '0;
    end else if (update_reference) begin
      reference_d = select_q.syndrome ^ entry_flip;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q <= '0;
    end else begin
      reference_q <= reference_d;
    end
  end

  // Status and bus slot
  assign armed_o = armed_q;
  assign busy_o = lookup_valid_q || select_valid_q;
  assign reference_o = reference_q;

  always_comb begin
    slot_o = '0;
    slot_o.valid = slot_valid_q;
    slot_o.correction = correction_q;
    slot_o.flags = slot_q.flags;
    slot_o.epoch = slot_q.epoch;
    slot_o.loads = count_load(slot_q.loads, load_i);
    slot_o.open_cycle = slot_q.not_before;
  end

  always_comb begin
    decode_o = '0;
    decode_o.valid = slot_valid_q;
    decode_o.syndrome = slot_q.syndrome;
    decode_o.address = slot_q.address;
    decode_o.correction = correction_q;
    decode_o.flags = slot_q.flags;
    decode_o.epoch = slot_q.epoch;
    decode_o.not_before = slot_q.not_before;
  end

  // Inputs
  `KRK_ASSERT_KNOWN(arm_valid_known, arm_valid_i, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(cancel_known, cancel_i, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(load_known, load_i, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(clear_reference_known, clear_reference_i, clk_i, rst_ni)

  for (genvar b = 0; b < SYNDROME_W; b++) begin : g_source_check
    `KRK_ASSERT(source_channel_present,
                config_i.sources[b].enable |-> 32'(config_i.sources[b].channel) < NumChannels,
                clk_i, rst_ni)
  end

  // Collection and pipeline
  `KRK_ASSERT(complete_only_when_armed, complete |-> armed_q, clk_i, rst_ni)
  `KRK_ASSERT(complete_disarms, complete |=> !armed_q, clk_i, rst_ni)
  `KRK_ASSERT(cancel_disarms, cancel_i |=> !armed_q && !busy_o, clk_i, rst_ni)
  `KRK_ASSERT(idle_decoder_waits_for_none, armed_q || pending_q == '0, clk_i, rst_ni)
  `KRK_ASSERT(armed_or_busy, !(armed_q && busy_o), clk_i, rst_ni)
  `KRK_ASSERT(slot_absent_pairs_zero, slot_o.valid |-> (slot_o.correction & ~PresentPairs) == '0,
              clk_i, rst_ni)

  // Table port
  `KRK_ASSERT(table_idle_while_decoding, table_i.valid |-> !armed_q && !busy_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Shadow of the decode rules: an arm not cancelled since, the slot of the
  // current arm, and the first qualifying result of each source by direct
  // member index
  logic live_q;
  logic slot_given_q;
  logic [SYNDROME_W-1:0] delivered_q;
  syndrome_t shadow_syndrome_q;
  logic shadow_erasure_q;
  result_flags_t shadow_flags_q;
  logic [SYNDROME_W-1:0] first;
  logic [SYNDROME_W-1:0] delivered_now;
  syndrome_t shadow_syndrome_now;
  logic shadow_erasure_now;
  result_flags_t shadow_flags_now;
  result_flags_t first_flags[SYNDROME_W];
  logic [SYNDROME_W-1:0] first_erased;

  for (genvar b = 0; b < SYNDROME_W; b++) begin : g_shadow
    int member;
    bus_result_t kept;
    bus_result_t entering;
    logic [STATE_W-1:0] state;
    result_flags_t flags;
    logic kept_ok;
    logic entering_ok;

    assign member = config_i.sources[b].remote ? NumChannels + int'(config_i.sources[b].channel) :
        int'(config_i.sources[b].channel);
    assign kept = member < NumMembers ? last_i[member] : '0;
    assign entering = member < NumMembers ? member_i[member] : '0;
    assign kept_ok = kept.valid && kept.serial == serial_q && kept.epoch == epoch_q &&
        int'(kept.loads) < LOAD_COUNT_MAX && time_reached(
        kept.open_cycle, not_before_q
    );
    assign entering_ok = entering.valid && entering.serial == serial_q &&
        entering.epoch == epoch_q && int'(entering.loads) < LOAD_COUNT_MAX && time_reached(
        entering.open_cycle, not_before_q
    );
    assign state = kept_ok ? kept.state : entering.state;
    assign flags = kept_ok ? kept.flags : entering.flags;
    assign first[b] = armed_q && config_i.sources[b].enable && !delivered_q[b] &&
        (kept_ok || entering_ok);
    assign delivered_now[b] = delivered_q[b] || first[b];
    assign shadow_syndrome_now[b] = first[b] ? state == STATE_W'(1) : shadow_syndrome_q[b];
    assign first_erased[b] = first[b] && (state[1] || flags.erasure);
    assign first_flags[b] = first[b] ? flags : '0;
  end

  always_comb begin
    shadow_erasure_now = shadow_erasure_q || first_erased != '0;
    shadow_flags_now   = shadow_flags_q;
    for (int b = 0; b < SYNDROME_W; b++) begin
      shadow_flags_now |= first_flags[b];
    end
    shadow_flags_now.erasure = shadow_erasure_now;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      slot_given_q <= 1'b0;
      delivered_q <= '0;
      shadow_syndrome_q <= '0;
      shadow_erasure_q <= 1'b0;
      shadow_flags_q <= '0;
    end else begin
      if (cancel_i) begin
        live_q <= 1'b0;
      end else if (arm_valid_i) begin
        live_q <= 1'b1;
      end
      if (arm_valid_i) begin
        slot_given_q <= 1'b0;
      end else if (slot_o.valid) begin
        slot_given_q <= 1'b1;
      end
      if (arm_valid_i) begin
        delivered_q <= '0;
        shadow_syndrome_q <= '0;
        shadow_erasure_q <= 1'b0;
        shadow_flags_q <= '0;
      end else begin
        delivered_q <= delivered_now;
        shadow_syndrome_q <= shadow_syndrome_now;
        shadow_erasure_q <= shadow_erasure_now;
        shadow_flags_q <= shadow_flags_now;
      end
    end
  end

  // Every enabled source delivered, and the syndrome holds the first results
  `KRK_ASSERT(enabled_sources_delivered, complete |-> (enabled & ~delivered_now) == '0, clk_i,
              rst_ni)
  `KRK_ASSERT(syndrome_of_first_results, complete |-> syndrome_step == shadow_syndrome_now, clk_i,
              rst_ni)
  `KRK_ASSERT(flags_of_first_results, complete |-> lookup_d.flags == shadow_flags_now, clk_i,
              rst_ni)

  // One slot per arm, three cycles after a completion that nothing cancelled
  `KRK_ASSERT(one_slot_per_arm, slot_o.valid |-> !slot_given_q, clk_i, rst_ni)
  `KRK_ASSERT(slot_after_live_arm, slot_o.valid |-> $past(live_q, 3) && $past(complete, 3) && $past
                                   (!stop, 2) && $past(!stop, 1), clk_i, rst_ni)

  // The reference changes only on a clear or a difference decode without
  // erasure, and is in force with its slot
  `KRK_ASSERT(reference_held, reference_o != $past(reference_o) |-> $past(clear_reference_i)
                              || (slot_o.valid && config_i.difference && !slot_o.flags.erasure),
              clk_i, rst_ni)
`endif

endmodule
