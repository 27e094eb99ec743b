// Sequencer time cursor, frames and event builder

`include "krk_assert.svh"

module krk_seq_timeline
  import krk_pkg::*;
  import krk_seq_pkg::*;
#(
    parameter  bit FULL_BUILD = 1'b1,
    localparam int PushDepth  = 2,
    localparam int PushCountW = $clog2(PushDepth + 1)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  timestamp_t                                   now_i,
    input  logic                                         clear_i,
    input  logic                                         start_i,
    input  logic       [ INSTR_W-1:0]                    word_i,
    input  timestamp_t                                   sync_target_i,
    input  logic       [  DATA_W-1:0]                    source_a_i,
    input  logic                                         retire_i,
    input  logic                                         barrier_release_i,
    input  cursor_t                                      barrier_cursor_i,
    input  logic                                         push_trigger_i,
    input  logic                                         push_acquire_i,
    input  logic                                         flush_trigger_i,
    input  logic                                         flush_acquire_i,
    output cursor_t                                      cursor_o,
    output logic       [N_FRAMES-1:0][FRAME_PHASE_W-1:0] frames_o,
    output deadline_t                                    cursor_sum_o,
    output logic                                         event_fault_o,
    output logic                                         advance_fault_o,
    output logic                                         trigger_ready_o,
    output logic                                         trigger_empty_o,
    output logic                                         acquire_ready_o,
    output logic                                         acquire_empty_o,
    output logic                                         tq_push_valid_o,
    input  logic                                         tq_push_ready_i,
    output event_t                                       tq_push_o,
    output logic                                         aq_push_valid_o,
    input  logic                                         aq_push_ready_i,
    output event_t                                       aq_push_o
);

  localparam logic [DATA_W-1:0] PeriodLimit = DATA_W'(1) << PERIOD_W;
  localparam logic [DATA_W-1:0] PlayPeriodMin = DATA_W'(2);
  localparam logic [DATA_W-1:0] AcquirePeriodMin = DATA_W'(ACQUIRE_PERIOD_MIN);

  opcode_e op;
  instr_u instr;
  logic unused_instr;

  assign instr = word_i;
  assign op = instr.jump.op;

  // Each view reads only its own fields
  assign unused_instr = ^instr.raw;

  cursor_t cursor_d;
  cursor_t cursor_q;
  logic [N_FRAMES-1:0][FRAME_PHASE_W-1:0] frames_d;
  logic [N_FRAMES-1:0][FRAME_PHASE_W-1:0] frames_q;

  // Add an offset to the low cursor cycle for events, arms and waits
  logic phase_carry_in;
  logic [DATA_W-1:0] offset;

  assign phase_carry_in = cursor_q.phase != '0;

  always_comb begin
    unique case (op)
      OP_PLAY: offset = DATA_W'(instr.play.offset);
      OP_ACQUIRE: offset = DATA_W'(instr.acquire.offset) + DATA_W'(phase_carry_in);
      OP_ARM: offset = instr.arm.offset;
      OP_ARM_PARITY: offset = DATA_W'($signed(instr.arm_parity.offset));
      default: offset = instr.wait_for.timeout;
    endcase
  end

  assign cursor_sum_o = cursor_q.cycle[DEADLINE_W-1:0] + offset;

  // Check how far ahead of the timestamp an event lies. The three operands are
  // reduced with a carry-save stage so that one 64-bit adder sets the path.
  timestamp_t ahead_sum;
  timestamp_t ahead_carry;
  timestamp_t ahead;
  timestamp_t event_offset;
  logic ahead_fault;

  assign event_offset = TS_W'(offset);

  always_comb begin
    ahead_sum = cursor_q.cycle ^ event_offset ^ ~now_i;
    ahead_carry = {
      (cursor_q.cycle[TS_W-2:0] & event_offset[TS_W-2:0])
          | (cursor_q.cycle[TS_W-2:0] & ~now_i[TS_W-2:0])
          | (event_offset[TS_W-2:0] & ~now_i[TS_W-2:0]),
      1'b1
    };
    ahead = ahead_sum + ahead_carry;
  end

  assign ahead_fault = !ahead[TS_W-1] && ahead[TS_W-2:LOOKAHEAD_LIMIT_LOG2] != '0;

  // Check the period register
  logic period_nonzero;
  logic period_fault;

  assign period_nonzero = source_a_i != '0;

  always_comb begin
    period_fault = 1'b0;
    if (op == OP_ACQUIRE) begin
      period_fault = period_nonzero && (source_a_i < AcquirePeriodMin || source_a_i >= PeriodLimit);
    end else begin
      period_fault = period_nonzero && (source_a_i < PlayPeriodMin || source_a_i >= PeriodLimit);
    end
  end

  assign event_fault_o = ahead_fault || period_fault;

  // Build the two events
  event_t trigger_event;
  event_t acquire_event;
  trigger_payload_t trigger_payload;
  acq_payload_t acquire_payload;

  always_comb begin
    trigger_payload.wave = instr.play.wave;
    trigger_payload.amplitude = instr.play.amplitude;
    trigger_payload.frame_phase = frames_q[instr.play.frame];

    trigger_event.id = instr.play.id;
    trigger_event.deadline = cursor_sum_o;
    trigger_event.phase = cursor_q.phase;
    trigger_event.period = source_a_i[PERIOD_W-1:0];
    trigger_event.payload = trigger_payload;

    acquire_payload.serial = instr.acquire.serial;
    acquire_payload.length = instr.acquire.length;
    acquire_payload.base = instr.acquire.base;

    acquire_event.id = instr.acquire.id;
    acquire_event.deadline = cursor_sum_o;
    acquire_event.phase = '0;
    acquire_event.period = source_a_i[PERIOD_W-1:0];
    acquire_event.payload = EVENT_PAYLOAD_W'(acquire_payload);
  end

  // Advance by an immediate or a register, with a carry out of the phase
  logic [DATA_W-1:0] advance_cycles;
  phase_t advance_phase;
  logic [PHASE_W:0] phase_sum;
  logic phase_carry;
  cursor_t advanced;

  always_comb begin
    if (op == OP_ADVANCE_R) begin
      advance_cycles = DATA_W'(source_a_i[DATA_W-1:PHASE_W]);
      advance_phase  = source_a_i[PHASE_W-1:0];
    end else begin
      advance_cycles = instr.advance.cycles;
      advance_phase  = instr.advance.phase;
    end
    phase_sum = {1'b0, cursor_q.phase} + {1'b0, advance_phase};
    phase_carry = phase_sum >= (PHASE_W + 1)'(PHASES_PER_CYCLE);
    advanced.phase = phase_carry ? PHASE_W'(phase_sum - (PHASE_W + 1)'(PHASES_PER_CYCLE))
        : phase_sum[PHASE_W-1:0];
    advanced.cycle = cursor_q.cycle + TS_W'(advance_cycles) + TS_W'(phase_carry);
  end

  assign advance_fault_o = op == OP_ADVANCE_R && 32'(source_a_i[PHASE_W-1:0]) >= PHASES_PER_CYCLE;

  // Update the cursor
  always_comb begin
    cursor_d = cursor_q;
    if (clear_i) begin
      cursor_d = '0;
    end else if (start_i) begin
      cursor_d.cycle = now_i;
      cursor_d.phase = '0;
    end else if (barrier_release_i) begin
      cursor_d = barrier_cursor_i;
    end else if (retire_i) begin
      unique case (op)
        OP_ADVANCE, OP_ADVANCE_R: cursor_d = advanced;
        OP_CURSOR_SYNC: begin
          if (sync_target_i > cursor_q.cycle) begin
            cursor_d.cycle = sync_target_i;
            cursor_d.phase = '0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Update the frame phases
  always_comb begin
    frames_d = frames_q;
    if (clear_i || start_i) begin
      frames_d = '0;
    end else if (retire_i && op == OP_FRAME_ADD) begin
      frames_d[instr.frame.frame] = frames_q[instr.frame.frame] + instr.frame.imm;
    end else if (retire_i && op == OP_FRAME_ADD_R) begin
      frames_d[instr.frame.frame] = frames_q[instr.frame.frame] + source_a_i[FRAME_PHASE_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q <= '0;
      frames_q <= '0;
    end else begin
      cursor_q <= cursor_d;
      frames_q <= frames_d;
    end
  end

  assign cursor_o = cursor_q;
  assign frames_o = frames_q;

  // Hold pushed events until their queue takes them
  logic [PushCountW-1:0] trigger_count;

  krk_fifo #(
      .T    (event_t),
      .DEPTH(PushDepth)
  ) u_trigger_push (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_trigger_i),
      .push_valid_i(push_trigger_i),
      .push_ready_o(trigger_ready_o),
      .push_data_i (trigger_event),
      .pop_valid_o (tq_push_valid_o),
      .pop_ready_i (tq_push_ready_i),
      .pop_data_o  (tq_push_o),
      .count_o     (trigger_count)
  );

  assign trigger_empty_o = trigger_count == '0;

  if (FULL_BUILD) begin : g_acquire
    logic [PushCountW-1:0] acquire_count;

    krk_fifo #(
        .T    (event_t),
        .DEPTH(PushDepth)
    ) u_acquire_push (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_acquire_i),
        .push_valid_i(push_acquire_i),
        .push_ready_o(acquire_ready_o),
        .push_data_i (acquire_event),
        .pop_valid_o (aq_push_valid_o),
        .pop_ready_i (aq_push_ready_i),
        .pop_data_o  (aq_push_o),
        .count_o     (acquire_count)
    );

    assign acquire_empty_o = acquire_count == '0;
  end else begin : g_no_acquire
    logic unused_acquire;

    // The drive-only build faults on ACQUIRE before it can push
    assign unused_acquire = ^acquire_event;
    assign acquire_ready_o = 1'b0;
    assign acquire_empty_o = 1'b1;
    assign aq_push_valid_o = 1'b0;
    assign aq_push_o = '0;

    `KRK_ASSERT(no_acquire_push, !push_acquire_i, clk_i, rst_ni)
  end

  // Cursor and push invariants
  `KRK_ASSERT(phase_in_range, 32'(cursor_q.phase) < PHASES_PER_CYCLE, clk_i, rst_ni)
  `KRK_ASSERT(push_trigger_has_room, push_trigger_i |-> trigger_ready_o, clk_i, rst_ni)
  `KRK_ASSERT(push_acquire_has_room, push_acquire_i |-> acquire_ready_o, clk_i, rst_ni)
  `KRK_ASSERT(one_push, !(push_trigger_i && push_acquire_i), clk_i, rst_ni)
  `KRK_ASSERT(pushed_event_checked, push_trigger_i || push_acquire_i |-> !event_fault_o, clk_i,
              rst_ni)
  `KRK_ASSERT(trigger_stable,
              tq_push_valid_o && !tq_push_ready_i |=> flush_trigger_i || tq_push_valid_o && $stable
              (tq_push_o), clk_i, rst_ni)
  `KRK_ASSERT(acquire_stable,
              aq_push_valid_o && !aq_push_ready_i |=> flush_acquire_i || aq_push_valid_o && $stable
              (aq_push_o), clk_i, rst_ni)

endmodule
