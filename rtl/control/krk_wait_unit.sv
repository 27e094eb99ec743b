// Request slots of one sequencer

`include "krk_assert.svh"

module krk_wait_unit
  import krk_pkg::*;
#(
    parameter int NumChannels = N_CHANNELS,
    parameter int NumParity = N_PARITY,
    parameter int NumSlots = N_REQ_SLOTS,
    localparam int NumBus = 2 * NumChannels + NumParity,
    localparam int BusIndexW = $clog2(NumBus)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  bus_result_t               kept_i         [  NumBus],
    input  logic         [NumBus-1:0] hidden_i,
    input  epoch_t                    epoch_i,
    input  logic                      link_gap_i,
    input  arm_req_t                  arm_i,
    input  logic                      release_valid_i,
    input  logic         [SLOT_W-1:0] release_slot_i,
    input  logic                      soft_reset_i,
    output slot_status_t              status_o       [NumSlots]
);

  `KRK_ASSERT_INIT(slot_count_fits, NumSlots >= 1 && NumSlots <= N_REQ_SLOTS)
  `KRK_ASSERT_INIT(channel_count_fits, NumChannels >= 1 && NumChannels <= N_CHANNELS)
  `KRK_ASSERT_INIT(parity_count_fits, NumParity >= 1 && NumParity <= N_PARITY)

  // Decode the armed source into a bus index
  logic arm_source_ok;
  logic [BusIndexW-1:0] arm_source;
  logic arm_any_serial;

  always_comb begin
    arm_source_ok = 1'b0;
    arm_source = '0;
    arm_any_serial = 1'b0;
    unique case (arm_i.kind)
      SRC_KIND_LOCAL: begin
        arm_source_ok = 32'(arm_i.index) < NumChannels;
        arm_source = BusIndexW'(arm_i.index);
      end
      SRC_KIND_REMOTE: begin
        arm_source_ok = 32'(arm_i.index) < NumChannels;
        arm_source = BusIndexW'(NumChannels + 32'(arm_i.index));
      end
      SRC_KIND_PARITY: begin
        arm_source_ok = 32'(arm_i.index) < NumParity;
        arm_source = BusIndexW'(2 * NumChannels + 32'(arm_i.index));
        arm_any_serial = 1'b1;
      end
      default: begin
        arm_source_ok = 1'b0;
      end
    endcase
    if (!arm_source_ok) begin
      arm_source = '0;
    end
  end

  // A kept result hidden in the arming cycle does not count for the arm
  logic arm_hidden;
  assign arm_hidden = hidden_i[arm_source];

  // Request slots
  for (genvar k = 0; k < NumSlots; k++) begin : g_slot
    logic armed_d;
    logic armed_q;
    logic source_ok_d;
    logic source_ok_q;
    logic [BusIndexW-1:0] source_d;
    logic [BusIndexW-1:0] source_q;
    logic any_serial_d;
    logic any_serial_q;
    logic [SERIAL_W-1:0] serial_d;
    logic [SERIAL_W-1:0] serial_q;
    epoch_t epoch_d;
    epoch_t epoch_q;
    deadline_t not_before_d;
    deadline_t not_before_q;
    slot_status_t status_d;
    slot_status_t status_q;
    logic arm_hit;
    logic release_hit;
    logic testing;
    bus_result_t candidate;
    logic candidate_match;

    assign arm_hit = arm_i.valid && 32'(arm_i.slot) == k;
    assign release_hit = release_valid_i && 32'(release_slot_i) == k;

    // Test the kept result of the source, which holds the result on the bus
    // this cycle. One multiplexer serves the arm and the wait, because a kept
    // result tested again while waiting gives the same answer as before.
    assign source_d = arm_hit ? arm_source : source_q;
    assign source_ok_d = arm_hit ? arm_source_ok : source_ok_q;
    assign any_serial_d = arm_hit ? arm_any_serial : any_serial_q;
    assign serial_d = arm_hit ? arm_i.serial : serial_q;
    assign epoch_d = arm_hit ? epoch_i : epoch_q;
    assign not_before_d = arm_hit ? arm_i.not_before : not_before_q;
    assign testing = arm_hit ? !arm_hidden : armed_q && !status_q.filled;

    // Select with a one-hot AND-OR tree, which maps to about 40 % fewer cells
    // than an indexed multiplexer over every kept result
    always_comb begin
      candidate = '0;
      for (int b = 0; b < NumBus; b++) begin
        candidate = candidate | (kept_i[b] & {$bits(bus_result_t) {32'(source_d) == b}});
      end
    end
    assign candidate_match = testing
        && source_ok_d
        && candidate.valid
        && (any_serial_d || candidate.serial == serial_d)
        && candidate.epoch == epoch_d
        && candidate.loads != load_count_t'(LOAD_COUNT_MAX)
        && time_reached(
        candidate.open_cycle, not_before_d
    );

    // Arm, fill, remember a gap, release
    always_comb begin
      armed_d  = armed_q;
      status_d = status_q;

      if (soft_reset_i) begin
        armed_d  = 1'b0;
        status_d = '0;
      end else if (arm_hit) begin
        armed_d = 1'b1;
        status_d = '0;
        status_d.flags.link_gap = link_gap_i;
        if (candidate_match) begin
          status_d.filled = 1'b1;
          status_d.state  = candidate.state;
          status_d.flags  = candidate.flags;
        end
      end else if (release_hit) begin
        armed_d  = 1'b0;
        status_d = '0;
      end else if (candidate_match) begin
        status_d.filled = 1'b1;
        status_d.state  = candidate.state;
        status_d.flags  = candidate.flags;
      end else if (armed_q && !status_q.filled && link_gap_i) begin
        status_d.flags.link_gap = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q <= 1'b0;
        status_q <= '0;
        source_ok_q <= 1'b0;
        source_q <= '0;
      end else begin
        armed_q <= armed_d;
        status_q <= status_d;
        source_ok_q <= source_ok_d;
        source_q <= source_d;
      end
    end

    // Request fields are only read while armed
    always_ff @(posedge clk_i) begin
      any_serial_q <= any_serial_d;
      serial_q <= serial_d;
      epoch_q <= epoch_d;
      not_before_q <= not_before_d;
    end

    assign status_o[k] = status_q;

    // Slot invariants
    `KRK_ASSERT(filled_only_when_armed, status_q.filled |-> armed_q, clk_i, rst_ni)
    `KRK_ASSERT(idle_slot_is_clear, !armed_q |-> status_q == '0, clk_i, rst_ni)
    // Check the next state, because Verilator misjudges |=> inside generate blocks
    `KRK_ASSERT(
        filled_slot_holds,
        status_q.filled && !soft_reset_i && !arm_hit && !release_hit |-> status_d == status_q,
        clk_i, rst_ni)
    `KRK_ASSERT(unfilled_state_zero, !status_q.filled |-> status_q.state == '0, clk_i, rst_ni)
  end

  `KRK_ASSERT_KNOWN(arm_valid_known, arm_i.valid, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(release_valid_known, release_valid_i, clk_i, rst_ni)
  `KRK_ASSERT(release_in_range, release_valid_i |-> 32'(release_slot_i) < NumSlots, clk_i, rst_ni)
  `KRK_ASSERT(arm_in_range, arm_i.valid |-> 32'(arm_i.slot) < NumSlots, clk_i, rst_ni)

  // Timeout default and parity sources
  for (genvar k = 0; k < NumSlots; k++) begin : g_default_check
`ifndef SYNTHESIS
    slot_status_t gap_only;

    always_comb begin
      gap_only = '0;
      gap_only.flags.link_gap = g_slot[k].status_q.flags.link_gap;
    end
`endif

    `KRK_ASSERT(missing_source_never_fills, g_slot[k].source_ok_q || !g_slot[k].status_q.filled,
                clk_i, rst_ni)
    `KRK_ASSERT(unfilled_shows_gap_only,
                g_slot[k].status_q.filled || g_slot[k].status_q == gap_only, clk_i, rst_ni)
    `KRK_ASSERT(parity_source_any_serial,
                !g_slot[k].source_ok_q || 32'(g_slot[k].source_q) < 2 * NumChannels ||
                g_slot[k].any_serial_q,
                clk_i, rst_ni)
  end

endmodule
