// Router tag delivery properties

`include "krk_assert.svh"

module krk_router_check
  import krk_pkg::*;
#(
    parameter int NumChannels = N_CHANNELS,
    parameter int NumSequencers = N_SEQUENCERS,
    parameter int NumSlots = N_REQ_SLOTS
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input time_info_t                       time_i,
    input result_t                          local_i        [  NumChannels],
    input result_t                          remote_i       [  NumChannels],
    input arm_req_t                         arm_i          [NumSequencers],
    input logic         [NumSequencers-1:0] release_valid_i,
    input logic         [       SLOT_W-1:0] release_slot_i [NumSequencers],
    input logic         [NumSequencers-1:0] soft_reset_i,
    input slot_status_t                     slot_status_i  [NumSequencers][NumSlots]
);

  localparam int NumSources = 2 * NumChannels;
  localparam int SourceW = $clog2(NumSources);

  typedef struct packed {
    logic valid;
    logic [SERIAL_W-1:0] serial;
    logic [STATE_W-1:0] state;
    result_flags_t flags;
    epoch_t epoch;
    load_count_t loads;
    deadline_t open_cycle;
  } seen_t;

  function automatic seen_t seen_of(result_t result);
    seen_t seen;
    logic  unused_fields;
    unused_fields = ^{result.tag, result.i, result.q, result.open_time};
    seen.valid = result.valid;
    seen.serial = result.tag[SERIAL_W-1:0];
    seen.state = result.state;
    seen.flags = result.flags;
    seen.epoch = result.epoch;
    seen.loads = result.loads;
    seen.open_cycle = result.open_time[DEADLINE_W-1:0];
    return seen;
  endfunction

  function automatic logic qualifies(seen_t seen, logic [SERIAL_W-1:0] serial, epoch_t epoch,
                                     deadline_t not_before);
    deadline_t distance;
    distance = seen.open_cycle - not_before;
    return seen.valid && seen.serial == serial && seen.epoch == epoch &&
        seen.loads != load_count_t'(LOAD_COUNT_MAX) && !distance[DEADLINE_W-1];
  endfunction

  logic unused_time;
  assign unused_time = ^time_i.now;

  // Results as the wait units see them, one cycle after the router input,
  // counting a load in that cycle
  seen_t arrived_q[NumSources];
  seen_t arrived  [NumSources];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '{default: '0};
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        arrived_q[c] <= seen_of(local_i[c]);
        arrived_q[NumChannels+c] <= seen_of(remote_i[c]);
      end
    end
  end

  // Kept result of each source, including one arriving now, dropped by a load
  seen_t kept_q[NumSources];
  seen_t kept  [NumSources];

  always_comb begin
    for (int src = 0; src < NumSources; src++) begin
      arrived[src] = arrived_q[src];
      if (time_i.load && arrived_q[src].loads != load_count_t'(LOAD_COUNT_MAX)) begin
        arrived[src].loads = arrived_q[src].loads + 1'b1;
      end
      kept[src] = arrived_q[src].valid ? arrived_q[src] : kept_q[src];
      if (time_i.load) begin
        kept[src] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '{default: '0};
    end else begin
      kept_q <= kept;
    end
  end

  // Shadow of every request slot armed on a local or remote channel
  for (genvar s = 0; s < NumSequencers; s++) begin : g_sequencer
    logic arm_tracked;
    logic [SourceW-1:0] arm_source;

    always_comb begin
      arm_tracked = 32'(arm_i[s].index) < NumChannels
          && (arm_i[s].kind == SRC_KIND_LOCAL || arm_i[s].kind == SRC_KIND_REMOTE);
      arm_source = '0;
      if (arm_tracked) begin
        arm_source = SourceW'(arm_i[s].index);
        if (arm_i[s].kind == SRC_KIND_REMOTE) begin
          arm_source = SourceW'(NumChannels + 32'(arm_i[s].index));
        end
      end
    end

    for (genvar k = 0; k < NumSlots; k++) begin : g_slot
      logic armed_q;
      logic tracked_q;
      logic [SourceW-1:0] source_q;
      logic [SERIAL_W-1:0] serial_q;
      epoch_t epoch_q;
      deadline_t not_before_q;
      logic filled_q;
      logic [STATE_W-1:0] state_q;
      result_flags_t flags_q;
      logic arm_hit;
      logic release_hit;
      logic disturbed;
      logic waiting;
      slot_status_t status;

      assign status = slot_status_i[s][k];
      assign arm_hit = arm_i[s].valid && 32'(arm_i[s].slot) == k;
      assign release_hit = release_valid_i[s] && 32'(release_slot_i[s]) == k;
      assign disturbed = soft_reset_i[s] || arm_hit || release_hit;
      assign waiting = armed_q && tracked_q && !filled_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          armed_q <= 1'b0;
          tracked_q <= 1'b0;
          source_q <= '0;
          serial_q <= '0;
          epoch_q <= '0;
          not_before_q <= '0;
          filled_q <= 1'b0;
          state_q <= '0;
          flags_q <= '0;
        end else if (soft_reset_i[s]) begin
          armed_q   <= 1'b0;
          tracked_q <= 1'b0;
          filled_q  <= 1'b0;
        end else if (arm_hit) begin
          armed_q <= 1'b1;
          tracked_q <= arm_tracked;
          source_q <= arm_source;
          serial_q <= arm_i[s].serial;
          epoch_q <= time_i.epoch;
          not_before_q <= arm_i[s].not_before;
          filled_q <= arm_tracked && qualifies(
              kept[arm_source], arm_i[s].serial, time_i.epoch, arm_i[s].not_before
          );
          state_q <= kept[arm_source].state;
          flags_q <= kept[arm_source].flags;
        end else if (release_hit) begin
          armed_q   <= 1'b0;
          tracked_q <= 1'b0;
          filled_q  <= 1'b0;
        end else if (waiting && qualifies(arrived[source_q], serial_q, epoch_q, not_before_q)) begin
          filled_q <= 1'b1;
          state_q  <= arrived[source_q].state;
          flags_q  <= arrived[source_q].flags;
        end
      end

      // Previous status, because Verilator misjudges sampled values in generate blocks
      slot_status_t status_q;
      logic hold_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          status_q <= '0;
          hold_q   <= 1'b0;
        end else begin
          status_q <= status;
          hold_q   <= status.filled && !disturbed;
        end
      end

`ifdef FORMAL
      // A qualifying result is captured
      captured :
      assert property (@(posedge clk_i) !rst_ni || !(tracked_q && filled_q) || status.filled);
      // A filled slot holds a qualifying result, and only the first one
      qualified :
      assert property (@(posedge clk_i) !rst_ni || !(tracked_q && status.filled) || filled_q);
      first_result :
      assert property (@(posedge clk_i) !rst_ni || !(tracked_q && status.filled)
          || (status.state == state_q && status.flags == flags_q));
      // A filled slot changes only by release, re-arm or software reset
      holds :
      assert property (@(posedge clk_i) !rst_ni || !hold_q || status == status_q);
      // An unarmed slot shows nothing
      idle_clear :
      assert property (@(posedge clk_i) !rst_ni || armed_q || status.filled == 1'b0);
`else
      `KRK_ASSERT(captured, tracked_q && filled_q |-> status.filled, clk_i, rst_ni)
      `KRK_ASSERT(qualified, tracked_q && status.filled |-> filled_q, clk_i, rst_ni)
      `KRK_ASSERT(first_result,
                  tracked_q && status.filled |-> status.state == state_q && status.flags == flags_q,
                  clk_i, rst_ni)
      `KRK_ASSERT(holds, hold_q |-> status == status_q, clk_i, rst_ni)
      `KRK_ASSERT(idle_clear, !armed_q |-> !status.filled, clk_i, rst_ni)
      `KRK_COVER(filled_from_bus, waiting && qualifies(
                 arrived[source_q], serial_q, epoch_q, not_before_q) && !disturbed, clk_i, rst_ni)
      `KRK_COVER(filled_at_arm, arm_hit && !soft_reset_i[s] && arm_tracked && qualifies(
                 kept[arm_source], arm_i[s].serial, time_i.epoch, arm_i[s].not_before), clk_i,
                 rst_ni)
`endif
    end
  end

endmodule
