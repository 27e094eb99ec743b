// Lookup-table decoder properties

`include "krk_assert.svh"

module krk_decoder_check
  import krk_pkg::*;
  import krk_decoder_pkg::*;
#(
    parameter  int NumChannels = N_CHANNELS,
    localparam int NumMembers  = 2 * NumChannels
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input bus_result_t                      member_i         [NumMembers],
    input bus_result_t                      last_i           [NumMembers],
    input decoder_config_t                  config_i,
    input logic                             arm_valid_i,
    input decode_arm_t                      arm_i,
    input epoch_t                           epoch_i,
    input logic                             load_i,
    input logic                             cancel_i,
    input logic                             clear_reference_i,
    input table_request_t                   table_i,
    input logic                             table_ready_i,
    input logic                             table_done_i,
    input logic            [REG_DATA_W-1:0] table_rdata_i,
    input logic                             armed_i,
    input decoder_slot_t                    slot_i,
    input decode_event_t                    decode_i,
    input syndrome_t                        reference_i
);

  function automatic logic qualifies(bus_result_t result, logic [SERIAL_W-1:0] serial,
                                     epoch_t epoch, deadline_t not_before);
    logic unused_fields;
    unused_fields = ^{result.state, result.flags};
    return result.valid && result.serial == serial && result.epoch == epoch &&
        result.loads != load_count_t'(LOAD_COUNT_MAX) && time_reached(
        result.open_cycle, not_before
    );
  endfunction

  function automatic load_count_t add_load(load_count_t loads, logic load);
    if (load && loads != load_count_t'(LOAD_COUNT_MAX)) begin
      return loads + 1'b1;
    end
    return loads;
  endfunction

  localparam int MemberW = $clog2(NumMembers);

  // Member and use of each syndrome bit
  logic [SYNDROME_W-1:0] source_used;
  logic [MemberW-1:0] source_member[SYNDROME_W];
  logic [NumMembers-1:0] wanted;

  always_comb begin
    wanted = '0;
    for (int b = 0; b < SYNDROME_W; b++) begin
      source_used[b] = config_i.sources[b].enable && 32'(config_i.sources[b].channel) < NumChannels;
      source_member[b] = '0;
      if (source_used[b]) begin
        source_member[b] = MemberW'(32'(config_i.sources[b].channel) +
                                    (config_i.sources[b].remote ? NumChannels : 0));
        wanted[source_member[b]] = 1'b1;
      end
    end
  end

  // Pairs of the sequencers that the chip lacks
  correction_t absent_pairs;

  always_comb begin
    for (int s = 0; s < FORMAT_UNITS; s++) begin
      absent_pairs[PAIR_W*s+:PAIR_W] = {PAIR_W{ABSENT_SEQUENCERS[s]}};
    end
  end

  logic disturbed;
  logic arm_taken;

  assign disturbed = arm_valid_i || cancel_i;
  assign arm_taken = arm_valid_i && !cancel_i;

  // Arm in force
  logic arm_seen_q;
  logic [SERIAL_W-1:0] serial_q;
  logic first_round_q;
  epoch_t epoch_q;
  deadline_t not_before_q;
  load_count_t loads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_seen_q <= 1'b0;
      serial_q <= '0;
      first_round_q <= 1'b0;
      epoch_q <= '0;
      not_before_q <= '0;
      loads_q <= '0;
    end else if (arm_taken) begin
      arm_seen_q <= 1'b1;
      serial_q <= arm_i.serial;
      first_round_q <= arm_i.first_round;
      epoch_q <= epoch_i;
      not_before_q <= arm_i.not_before;
      loads_q <= add_load('0, load_i);
    end else begin
      loads_q <= add_load(loads_q, load_i);
    end
  end

  // Qualifying results on each member this cycle, the kept one first
  logic [NumMembers-1:0] from_last;
  logic [NumMembers-1:0] from_member;
  bus_result_t candidate[NumMembers];

  always_comb begin
    for (int m = 0; m < NumMembers; m++) begin
      from_last[m]   = qualifies(last_i[m], serial_q, epoch_q, not_before_q);
      from_member[m] = qualifies(member_i[m], serial_q, epoch_q, not_before_q);
      candidate[m]   = from_last[m] ? last_i[m] : member_i[m];
    end
  end

  // Collection from x + 1 to r
  logic collecting_q;
  logic [NumMembers-1:0] pending_q;
  logic [NumMembers-1:0] one_q;
  result_flags_t flags_q;
  logic erasure_q;
  logic [NumMembers-1:0] take;
  logic [NumMembers-1:0] one_step;
  result_flags_t flags_step;
  logic erasure_step;
  logic complete;

  always_comb begin
    one_step = one_q;
    flags_step = flags_q;
    erasure_step = erasure_q;
    for (int m = 0; m < NumMembers; m++) begin
      take[m] = collecting_q && pending_q[m] && (from_last[m] || from_member[m]);
      if (take[m]) begin
        one_step[m] = candidate[m].state == 2'd1;
        flags_step |= candidate[m].flags;
        erasure_step |= candidate[m].state[1] || candidate[m].flags.erasure;
      end
    end
  end

  assign complete = collecting_q && (pending_q & ~take) == '0 && !disturbed;

  // Syndrome of the completed collection
  syndrome_t syndrome_step;

  always_comb begin
    for (int b = 0; b < SYNDROME_W; b++) begin
      syndrome_step[b] = source_used[b] && one_step[source_member[b]];
    end
  end

  result_flags_t done_flags;

  always_comb begin
    done_flags = flags_step;
    done_flags.erasure = erasure_step;
  end

  // Table address from the syndrome and the reference in force in r
  syndrome_t address_step;

  always_comb begin
    address_step = syndrome_step;
    if (config_i.difference) begin
      address_step = first_round_q ? syndrome_step & config_i.first_mask :
          syndrome_step ^ reference_i;
    end
  end

  // Decode in r + 1 and r + 2, slot due in r + 3
  logic read_q;
  logic select_q;
  logic due_q;
  syndrome_t syndrome_q;
  syndrome_t address_q;
  result_flags_t slot_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collecting_q <= 1'b0;
      pending_q <= '0;
      one_q <= '0;
      flags_q <= '0;
      erasure_q <= 1'b0;
      read_q <= 1'b0;
      select_q <= 1'b0;
      due_q <= 1'b0;
      syndrome_q <= '0;
      address_q <= '0;
      slot_flags_q <= '0;
    end else begin
      collecting_q <= collecting_q && !complete && !cancel_i;
      pending_q <= pending_q & ~take;
      one_q <= one_step;
      flags_q <= flags_step;
      erasure_q <= erasure_step;
      read_q <= complete;
      select_q <= read_q && !disturbed;
      due_q <= select_q && !disturbed;

      if (complete) begin
        syndrome_q   <= syndrome_step;
        address_q    <= address_step;
        slot_flags_q <= done_flags;
      end

      if (cancel_i) begin
        pending_q <= '0;
      end else if (arm_valid_i) begin
        collecting_q <= 1'b1;
        pending_q <= wanted;
        one_q <= '0;
        flags_q <= '0;
        erasure_q <= 1'b0;
      end
    end
  end

  // Members delivered since the arm, as of three cycles back
  logic [NumMembers-1:0] delivered_q;
  logic [NumMembers-1:0] delivered;
  logic [NumMembers-1:0] delivered_late_q[2];

  always_comb begin
    delivered = delivered_q;
    if (arm_seen_q) begin
      delivered |= from_last | from_member;
    end
    if (arm_taken) begin
      delivered = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_q <= '0;
      delivered_late_q <= '{default: '0};
    end else begin
      delivered_q <= delivered;
      delivered_late_q[0] <= delivered_q;
      delivered_late_q[1] <= delivered_late_q[0];
    end
  end

  // Slots since the arm
  logic slot_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_seen_q <= 1'b0;
    end else if (arm_taken) begin
      slot_seen_q <= 1'b0;
    end else if (slot_i.valid) begin
      slot_seen_q <= 1'b1;
    end
  end

  // Reference, which only a difference-mode decode without erasure changes,
  // to the flip of its entry in r + 3. The check skips the cycle of a clear,
  // because the clear is in force only from the next cycle.
  syndrome_t reference_q;
  logic reference_update;

  assign reference_update = due_q && slot_i.valid && config_i.difference && !slot_flags_q.erasure;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q <= '0;
    end else if (clear_reference_i) begin
      reference_q <= '0;
    end else if (reference_update) begin
      reference_q <= reference_i;
    end
  end

  // Host table access from its acceptance to its answer
  logic table_open_q;
  logic table_write_q;
  table_word_e table_word_q;
  logic unused_table;
  logic [REG_DATA_W-1:0] table_absent;
  logic table_answer_ok;

  assign unused_table = ^{table_i.entry, table_i.wdata};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_open_q  <= 1'b0;
      table_write_q <= 1'b0;
      table_word_q  <= TABLE_WORD_LOW;
    end else if (table_i.valid && table_ready_i) begin
      table_open_q  <= 1'b1;
      table_write_q <= table_i.write;
      table_word_q  <= table_i.word;
    end else if (table_done_i) begin
      table_open_q <= 1'b0;
    end
  end

  always_comb begin
    table_absent = '0;
    table_answer_ok = 1'b1;
    case (table_word_q)
      TABLE_WORD_LOW: table_absent = absent_pairs[REG_DATA_W-1:0];
      TABLE_WORD_HIGH: table_absent = absent_pairs[2*REG_DATA_W-1:REG_DATA_W];
      TABLE_WORD_FLIP: table_absent = ~REG_DATA_W'((1 << SYNDROME_W) - 1);
      default: table_absent = '1;
    endcase
    if (table_write_q) begin
      table_absent = '1;
    end
    if ((table_rdata_i & table_absent) != '0) begin
      table_answer_ok = 1'b0;
    end
  end

  logic slot_matches;
  logic event_matches;
  load_count_t slot_loads;

  assign slot_loads = add_load(loads_q, load_i);
  assign slot_matches = slot_i.flags == slot_flags_q && slot_i.epoch == epoch_q &&
      slot_i.loads == slot_loads && slot_i.open_cycle == not_before_q;
  assign event_matches = decode_i.valid == slot_i.valid && (!slot_i.valid ||
      (decode_i.correction == slot_i.correction && decode_i.flags == slot_i.flags &&
       decode_i.epoch == slot_i.epoch && decode_i.not_before == slot_i.open_cycle));

`ifdef FORMAL
  // At most one slot per arm
  one_slot_per_arm :
  assert property (@(posedge clk_i) !rst_ni || !(slot_i.valid && slot_seen_q));
  // Only from the current arm, in r + 3, with no cancel or re-arm from x to r + 2
  slot_only_when_due :
  assert property (@(posedge clk_i) !rst_ni || !slot_i.valid || due_q);
  // Only after every enabled source delivered a qualifying result by r
  slot_after_delivery :
  assert property (@(posedge clk_i) !rst_ni || !slot_i.valid ||
      (wanted & ~delivered_late_q[1]) == '0);
  // The syndrome of the first qualifying results
  syndrome_of_first_results :
  assert property (@(posedge clk_i) !rst_ni || !(due_q && decode_i.valid) ||
      decode_i.syndrome == syndrome_q);
  // Exactly DECODE_LATENCY cycles after the last member
  slot_when_due :
  assert property (@(posedge clk_i) !rst_ni || !due_q || slot_i.valid);
  // Slot fields and the decode event
  slot_fields :
  assert property (@(posedge clk_i) !rst_ni || !(due_q && slot_i.valid) || slot_matches);
  event_with_slot :
  assert property (@(posedge clk_i) !rst_ni || event_matches);
  absent_pairs_zero :
  assert property (@(posedge clk_i) !rst_ni || !slot_i.valid ||
      (slot_i.correction & absent_pairs) == '0);
  // Address and reference
  address_of_syndrome :
  assert property (@(posedge clk_i) !rst_ni || !(due_q && decode_i.valid) ||
      decode_i.address == address_q);
  reference_held :
  assert property (@(posedge clk_i) !rst_ni || reference_update || clear_reference_i ||
      reference_i == reference_q);
  // One answer per accepted table access, not ready until then
  table_done_once :
  assert property (@(posedge clk_i) !rst_ni || !table_done_i || table_open_q);
  table_ready_held :
  assert property (@(posedge clk_i) !rst_ni || !table_open_q || table_done_i || !table_ready_i);
  // Writes, word 3, flip bits above 9 and absent pairs answer zero
  table_answer_zero :
  assert property (@(posedge clk_i) !rst_ni || !table_done_i || table_answer_ok);
  // Armed from x + 1 to r
  armed_while_collecting :
  assert property (@(posedge clk_i) !rst_ni || armed_i == collecting_q);
`else
  `KRK_ASSERT(one_slot_per_arm, slot_i.valid |-> !slot_seen_q, clk_i, rst_ni)
  `KRK_ASSERT(slot_only_when_due, slot_i.valid |-> due_q, clk_i, rst_ni)
  `KRK_ASSERT(slot_after_delivery, slot_i.valid |-> (wanted & ~delivered_late_q[1]) == '0, clk_i,
              rst_ni)
  `KRK_ASSERT(syndrome_of_first_results,
              due_q && decode_i.valid |-> decode_i.syndrome == syndrome_q, clk_i, rst_ni)
  `KRK_ASSERT(slot_when_due, due_q |-> slot_i.valid, clk_i, rst_ni)
  `KRK_ASSERT(slot_fields, due_q && slot_i.valid |-> slot_matches, clk_i, rst_ni)
  `KRK_ASSERT(event_with_slot, event_matches, clk_i, rst_ni)
  `KRK_ASSERT(absent_pairs_zero, slot_i.valid |-> (slot_i.correction & absent_pairs) == '0, clk_i,
              rst_ni)
  `KRK_ASSERT(address_of_syndrome, due_q && decode_i.valid |-> decode_i.address == address_q,
              clk_i, rst_ni)
  `KRK_ASSERT(reference_held,
              !reference_update && !clear_reference_i |-> reference_i == reference_q, clk_i, rst_ni)
  `KRK_ASSERT(table_done_once, table_done_i |-> table_open_q, clk_i, rst_ni)
  `KRK_ASSERT(table_ready_held, table_open_q && !table_done_i |-> !table_ready_i, clk_i, rst_ni)
  `KRK_ASSERT(table_answer_zero, table_done_i |-> table_answer_ok, clk_i, rst_ni)
  `KRK_ASSERT(armed_while_collecting, armed_i == collecting_q, clk_i, rst_ni)
  `KRK_COVER(decode_with_every_source, due_q && source_used == '1, clk_i, rst_ni)
  `KRK_COVER(decode_cancelled_late, select_q && disturbed, clk_i, rst_ni)
`endif

endmodule
