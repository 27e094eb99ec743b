// Sequencer execute stage and run state

`include "krk_assert.svh"

module krk_seq_control
  import krk_pkg::*;
  import krk_seq_pkg::*;
#(
    parameter int ARM_SETTLE = 2,
    localparam int SettleW = $clog2(ARM_SETTLE + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic         [    SEQ_W-1:0]          index_i,
    input  deadline_t                             now_i,
    input  logic                                  soft_reset_i,
    input  logic                                  start_i,
    input  logic                                  stop_i,
    input  logic         [     PC_W-1:0]          start_pc_i,
    input  logic                                  head_valid_i,
    input  seq_decoded_t                          head_i,
    output logic                                  pop_o,
    output logic                                  fetch_run_o,
    output logic                                  fetch_restart_o,
    output logic                                  fetch_flush_o,
    output logic                                  redirect_o,
    output logic         [     PC_W-1:0]          redirect_pc_o,
    output logic         [  INSTR_W-1:0]          word_o,
    output timestamp_t                            sync_target_o,
    output logic         [REG_SEL_W-1:0]          source_a_index_o,
    output logic         [REG_SEL_W-1:0]          source_b_index_o,
    output alu_func_e                             func_o,
    output logic                                  use_imm_o,
    output logic         [   DATA_W-1:0]          imm_o,
    output branch_cond_e                          cond_o,
    output logic         [         15:0]          cond_mask_o,
    output logic         [         15:0]          cond_value_o,
    input  logic         [  STATE_W-1:0]          pred_source_i,
    input  logic         [   DATA_W-1:0]          source_a_i,
    input  logic         [   DATA_W-1:0]          source_b_i,
    input  logic         [   DATA_W-1:0]          alu_result_i,
    input  logic         [   DATA_W-1:0]          decrement_i,
    input  logic                                  cond_i,
    output logic                                  reg_write_o,
    output logic         [REG_SEL_W-1:0]          reg_write_index_o,
    output logic         [   DATA_W-1:0]          reg_write_data_o,
    output logic                                  host_write_allowed_o,
    input  cursor_t                               cursor_i,
    input  deadline_t                             cursor_sum_i,
    input  logic                                  event_fault_i,
    input  logic                                  advance_fault_i,
    input  logic                                  trigger_ready_i,
    input  logic                                  trigger_empty_i,
    input  logic                                  acquire_ready_i,
    input  logic                                  acquire_empty_i,
    output logic                                  timeline_retire_o,
    output logic                                  timeline_start_o,
    output logic                                  push_trigger_o,
    output logic                                  push_acquire_o,
    output logic                                  barrier_release_o,
    output cursor_t                               barrier_cursor_o,
    output arm_req_t                              arm_o,
    output parity_arm_t                           parity_arm_o,
    output logic                                  release_valid_o,
    output logic         [   SLOT_W-1:0]          release_slot_o,
    input  slot_status_t                          slot_status_i       [N_REQ_SLOTS],
    input  logic         [ N_PARITY-1:0][SEQ_W:0] parity_owner_i,
    output barrier_req_t                          barrier_req_o,
    input  barrier_rsp_t                          barrier_rsp_i,
    output cancel_t                               tq_cancel_o,
    output cancel_t                               aq_cancel_o,
    output seq_status_e                           status_o,
    output logic         [          7:0]          cause_o,
    output logic         [     PC_W-1:0]          pc_o,
    output error_event_t                          error_o,
    output logic                                  done_o,
    output logic                                  halt_o
);

  `KRK_ASSERT_INIT(settle_positive, ARM_SETTLE >= 1)
  `KRK_ASSERT_INIT(masks_fill_register, FORMAT_MASK_W == DATA_W)

  logic [N_SEQUENCERS-1:0] self_mask;

  assign self_mask = N_SEQUENCERS'(1) << index_i;

  seq_status_e state_d;
  seq_status_e state_q;
  logic [7:0] cause_d;
  logic [7:0] cause_q;
  logic [PC_W-1:0] pc_d;
  logic [PC_W-1:0] pc_q;
  logic x_valid_d;
  logic x_valid_q;
  seq_decoded_t x_d;
  seq_decoded_t x_q;

  logic running;
  logic start_accept;

  assign running = state_q == SEQ_RUNNING;
  assign start_accept = start_i && !soft_reset_i && (state_q == SEQ_IDLE || state_q == SEQ_DONE);

  // Instruction fields in execute
  opcode_e op;
  instr_u  instr;

  assign instr = x_q.word;
  assign op = instr.jump.op;

  assign word_o = x_q.word;
  assign sync_target_o = x_q.sync_target;
  assign source_a_index_o = x_q.source_a;
  assign source_b_index_o = x_q.source_b;
  assign func_o = instr.alu.func;
  assign use_imm_o = op == OP_ALUI;
  assign imm_o = instr.alui.imm;
  assign cond_o = instr.branch.cond;
  assign cond_mask_o = instr.branch.mask;
  assign cond_value_o = instr.branch.value;

  // Wait for a request slot. Slot status is ignored for a few cycles after
  // this sequencer arms or releases the slot, until the router shows it.
  logic [N_REQ_SLOTS-1:0][SettleW-1:0] settle_d;
  logic [N_REQ_SLOTS-1:0][SettleW-1:0] settle_q;
  logic wait_active_d;
  logic wait_active_q;
  deadline_t wait_deadline_d;
  deadline_t wait_deadline_q;
  slot_status_t wait_status;
  logic wait_settled;
  logic wait_filled;
  logic wait_timeout;
  logic wait_done;
  result_flags_t timeout_flags;
  logic [DATA_W-1:0] wait_word;

  assign wait_status = slot_status_i[instr.wait_for.slot];
  assign wait_settled = settle_q[instr.wait_for.slot] == '0;
  assign wait_filled = wait_settled && wait_status.filled;
  assign wait_timeout = wait_settled && wait_active_q && time_reached(now_i, wait_deadline_q);
  assign wait_done = wait_filled || wait_timeout;

  always_comb begin
    timeout_flags = '0;
    timeout_flags.timeout = 1'b1;
    timeout_flags.link_gap = wait_status.flags.link_gap;
    if (wait_filled) begin
      wait_word = DATA_W'({wait_status.flags, wait_status.state});
    end else begin
      wait_word = DATA_W'({timeout_flags, instr.wait_for.default_state});
    end
  end

  // Wait at a barrier
  logic barrier_active_d;
  logic barrier_active_q;
  logic barrier_done;
  logic barrier_broken;

  assign barrier_done   = barrier_active_q && (barrier_rsp_i.release_now || barrier_rsp_i.broken);
  assign barrier_broken = barrier_rsp_i.broken;

  // Check the parity unit owner
  logic [SEQ_W:0] owner;
  logic owner_ok;

  assign owner = parity_owner_i[instr.arm_parity.unit];
  assign owner_ok = owner[SEQ_W] && owner[SEQ_W-1:0] == index_i;

  // Read the parity and barrier masks from rs and rt
  logic [FORMAT_MASK_W-1:0] local_mask;
  logic [FORMAT_MASK_W-1:0] remote_mask;
  logic [FORMAT_MASK_W-1:0] barrier_mask;
  logic parity_mask_absent;
  logic barrier_mask_absent;

  assign local_mask = source_a_i[FORMAT_MASK_W-1:0];
  assign remote_mask = source_b_i[FORMAT_MASK_W-1:0];
  assign barrier_mask = source_a_i[FORMAT_MASK_W-1:0];
  assign parity_mask_absent = ((local_mask | remote_mask) & ABSENT_CHANNELS) != '0;
  assign barrier_mask_absent = (barrier_mask & ABSENT_SEQUENCERS) != '0;

  // Evaluate the play predicate
  logic play_push;

  assign play_push = !instr.play.pred_enable
      || ((pred_source_i == instr.play.pred_state) != instr.play.pred_negate);

  // Find faults met in execute
  logic exec_fault;
  error_cause_e exec_cause;

  always_comb begin
    exec_fault = 1'b0;
    exec_cause = ERR_TIMELINE;
    unique case (op)
      OP_ADVANCE_R: exec_fault = advance_fault_i;
      OP_PLAY: exec_fault = play_push && event_fault_i;
      OP_ACQUIRE: exec_fault = event_fault_i;
      OP_ARM_PARITY: begin
        exec_fault = parity_mask_absent || !owner_ok;
        exec_cause = parity_mask_absent ? ERR_ILLEGAL_OPCODE : ERR_NOT_OWNER;
      end
      OP_BARRIER: begin
        exec_fault = barrier_mask_absent;
        exec_cause = ERR_ILLEGAL_OPCODE;
      end
      default: begin
      end
    endcase
  end

  // Decide whether the instruction in execute completes
  logic x_active;
  logic fault_now;
  error_cause_e fault_cause;
  logic op_ready;
  logic retire;
  logic taken;
  logic halt_instr;
  logic abort;

  assign abort = soft_reset_i || stop_i;
  assign x_active = x_valid_q && running && !abort;
  assign fault_now = x_active && (x_q.fault || exec_fault);
  assign fault_cause = x_q.fault ? x_q.cause : exec_cause;

  always_comb begin
    unique case (op)
      OP_PLAY: op_ready = !play_push || trigger_ready_i;
      OP_ACQUIRE: op_ready = acquire_ready_i;
      OP_CANCEL:
      op_ready = (!instr.cancel.cancel_trigger || trigger_empty_i)
          && (!instr.cancel.cancel_acquire || acquire_empty_i);
      OP_WAIT: op_ready = wait_done;
      OP_BARRIER: op_ready = barrier_done;
      default: op_ready = 1'b1;
    endcase
  end

  assign retire = x_active && !fault_now && op_ready;

  always_comb begin
    unique case (op)
      OP_JUMP:   taken = 1'b1;
      OP_BRANCH: taken = cond_i;
      OP_DBNZ:   taken = decrement_i != '0;
      default:   taken = 1'b0;
    endcase
  end

  assign redirect_o = retire && taken;
  assign redirect_pc_o = instr.jump.target;
  assign halt_instr = retire && op == OP_HALT;

  // Move the next instruction into execute
  assign pop_o = head_valid_i && running && !abort && !fault_now && !redirect_o && !halt_instr
      && (!x_valid_q || retire);

  always_comb begin
    x_valid_d = x_valid_q;
    x_d = x_q;
    if (pop_o) begin
      x_valid_d = 1'b1;
      x_d = head_i;
    end else if (retire || !running || abort || fault_now) begin
      x_valid_d = 1'b0;
    end
    if (abort || fault_now || halt_instr) begin
      x_valid_d = 1'b0;
    end
  end

  // Run state
  always_comb begin
    state_d = state_q;
    cause_d = cause_q;
    pc_d = pc_q;
    if (pop_o) begin
      pc_d = head_i.pc;
    end
    if (soft_reset_i) begin
      state_d = SEQ_RESET;
      cause_d = '0;
      pc_d = '0;
    end else begin
      unique case (state_q)
        SEQ_RESET: state_d = SEQ_IDLE;
        SEQ_IDLE, SEQ_DONE: begin
          if (start_accept) begin
            state_d = SEQ_RUNNING;
            cause_d = '0;
            pc_d = start_pc_i;
          end
        end
        SEQ_RUNNING: begin
          if (stop_i || halt_instr) begin
            state_d = SEQ_DONE;
          end else if (fault_now) begin
            state_d = SEQ_HALTED;
            cause_d = fault_cause;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_IDLE;
      cause_q <= '0;
      pc_q <= '0;
      x_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      cause_q <= cause_d;
      pc_q <= pc_d;
      x_valid_q <= x_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    x_q <= x_d;
  end

  assign fetch_run_o = running;
  assign fetch_restart_o = start_accept;
  assign fetch_flush_o = soft_reset_i || (running && (stop_i || fault_now || halt_instr));
  assign timeline_start_o = start_accept;
  assign host_write_allowed_o = state_q != SEQ_RUNNING && !soft_reset_i;

  // Register results
  always_comb begin
    reg_write_o = 1'b0;
    reg_write_index_o = instr.alu.rd;
    reg_write_data_o = alu_result_i;
    unique case (op)
      OP_ALU, OP_ALUI: reg_write_o = retire;
      OP_DBNZ: begin
        reg_write_o = retire;
        reg_write_index_o = instr.dbnz.rs;
        reg_write_data_o = decrement_i;
      end
      OP_WAIT: begin
        reg_write_o = retire;
        reg_write_index_o = instr.wait_for.rd;
        reg_write_data_o = wait_word;
      end
      OP_BARRIER: begin
        reg_write_o = retire;
        reg_write_index_o = instr.barrier.rd;
        reg_write_data_o = DATA_W'(barrier_broken);
      end
      default: begin
      end
    endcase
  end

  // Timeline updates and pushes
  // The cursor and frame instructions wait on nothing and check no event, so
  // the timeline takes their retire without the event check, whose 64-bit
  // compare with the timestamp input would otherwise end in the cursor
  assign timeline_retire_o = x_active && !x_q.fault && !(op == OP_ADVANCE_R && advance_fault_i);
  assign push_trigger_o = retire && op == OP_PLAY && play_push;
  assign push_acquire_o = retire && op == OP_ACQUIRE;
  assign barrier_release_o = retire && op == OP_BARRIER && !barrier_broken;
  assign barrier_cursor_o = '{cycle: barrier_rsp_i.cursor, phase: barrier_rsp_i.cursor_phase};

  // Arms, releases and cancels leave from registers
  arm_req_t arm_d;
  arm_req_t arm_q;
  parity_arm_t parity_arm_d;
  parity_arm_t parity_arm_q;
  logic release_valid_d;
  logic release_valid_q;
  logic [SLOT_W-1:0] release_slot_q;
  cancel_t tq_cancel_d;
  cancel_t tq_cancel_q;
  cancel_t aq_cancel_d;
  cancel_t aq_cancel_q;

  always_comb begin
    arm_d = '0;
    parity_arm_d = '0;
    arm_d.not_before = cursor_sum_i;
    parity_arm_d.not_before = cursor_sum_i;
    if (retire) begin
      unique case (op)
        OP_ARM: begin
          arm_d.valid  = 1'b1;
          arm_d.slot   = instr.arm.slot;
          arm_d.kind   = instr.arm.kind;
          arm_d.index  = instr.arm.index;
          arm_d.serial = instr.arm.serial;
        end
        OP_ARM_PARITY: begin
          arm_d.valid = 1'b1;
          arm_d.slot = instr.arm_parity.slot;
          arm_d.kind = SRC_KIND_PARITY;
          arm_d.index = CHANNEL_W'(instr.arm_parity.unit);
          parity_arm_d.valid = 1'b1;
          parity_arm_d.unit = instr.arm_parity.unit;
          parity_arm_d.local_mask = local_mask[N_CHANNELS-1:0];
          parity_arm_d.remote_mask = remote_mask[N_CHANNELS-1:0];
        end
        OP_ACQUIRE: begin
          arm_d.valid  = instr.acquire.arm_enable;
          arm_d.slot   = instr.acquire.arm_slot;
          arm_d.kind   = SRC_KIND_LOCAL;
          arm_d.index  = CHANNEL_W'(index_i);
          arm_d.serial = instr.acquire.serial;
        end
        default: begin
        end
      endcase
    end
  end

  assign release_valid_d = retire && op == OP_WAIT;
  assign tq_cancel_d = '{
          valid: retire && op == OP_CANCEL && instr.cancel.cancel_trigger,
          id: instr.cancel.id
      };
  assign aq_cancel_d = '{
          valid: retire && op == OP_CANCEL && instr.cancel.cancel_acquire,
          id: instr.cancel.id
      };

  // Count down the settling time of each slot
  always_comb begin
    for (int k = 0; k < N_REQ_SLOTS; k++) begin
      settle_d[k] = settle_q[k] == '0 ? '0 : settle_q[k] - 1'b1;
      if (arm_d.valid && 32'(arm_d.slot) == k || release_valid_d && 32'(instr.wait_for.slot) == k)
      begin
        settle_d[k] = SettleW'(ARM_SETTLE);
      end
    end
  end

  // Hold the wait deadline, computed in the first execute cycle
  assign wait_active_d   = x_active && op == OP_WAIT && !retire && !fault_now;
  assign wait_deadline_d = wait_active_q ? wait_deadline_q : cursor_sum_i;

  // Present this sequencer to the barrier
  barrier_req_t barrier_req_d;
  barrier_req_t barrier_req_q;

  assign barrier_active_d = x_active && op == OP_BARRIER && !retire && !fault_now;

  always_comb begin
    barrier_req_d = barrier_req_q;
    barrier_req_d.waiting = barrier_active_d;
    barrier_req_d.active = state_d == SEQ_RUNNING;
    barrier_req_d.cursor = cursor_i.cycle;
    barrier_req_d.cursor_phase = cursor_i.phase;
    if (!barrier_active_q) begin
      barrier_req_d.mask = barrier_mask[N_SEQUENCERS-1:0] | self_mask;
      barrier_req_d.timeout_at = now_i + instr.barrier.timeout;
    end
  end

  // Report halts and completion
  error_event_t error_d;
  error_event_t error_q;
  logic done_d;
  logic done_q;
  logic halt_d;
  logic halt_q;

  always_comb begin
    error_d = '0;
    error_d.valid = running && !abort && fault_now;
    error_d.source = '{unit: SRC_SEQUENCER, index: index_i};
    error_d.cause = fault_cause;
    error_d.detail = ERROR_DETAIL_W'({x_q.word[INSTR_W-1-:$bits(opcode_e)], x_q.pc});
  end

  assign halt_d = error_d.valid;
  assign done_d = running && !soft_reset_i && (stop_i || halt_instr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
      wait_active_q <= 1'b0;
      barrier_active_q <= 1'b0;
      arm_q <= '0;
      parity_arm_q <= '0;
      release_valid_q <= 1'b0;
      tq_cancel_q <= '0;
      aq_cancel_q <= '0;
      barrier_req_q <= '0;
      error_q <= '0;
      done_q <= 1'b0;
      halt_q <= 1'b0;
    end else begin
      settle_q <= soft_reset_i ? '0 : settle_d;
      wait_active_q <= wait_active_d;
      barrier_active_q <= barrier_active_d;
      arm_q <= arm_d;
      parity_arm_q <= parity_arm_d;
      release_valid_q <= release_valid_d;
      tq_cancel_q <= tq_cancel_d;
      aq_cancel_q <= aq_cancel_d;
      barrier_req_q <= barrier_req_d;
      error_q <= error_d;
      done_q <= done_d;
      halt_q <= halt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    wait_deadline_q <= wait_deadline_d;
    release_slot_q  <= instr.wait_for.slot;
  end

  assign arm_o = arm_q;
  assign parity_arm_o = parity_arm_q;
  assign release_valid_o = release_valid_q;
  assign release_slot_o = release_slot_q;
  assign tq_cancel_o = tq_cancel_q;
  assign aq_cancel_o = aq_cancel_q;
  assign barrier_req_o = barrier_req_q;
  assign error_o = error_q;
  assign done_o = done_q;
  assign halt_o = halt_q;
  assign cause_o = cause_q;
  assign pc_o = pc_q;

  always_comb begin
    status_o = state_q;
    if (running && wait_active_q) begin
      status_o = SEQ_WAITING;
    end else if (running && barrier_active_q) begin
      status_o = SEQ_BARRIER;
    end
  end

  // The instructions whose retire the timeline takes
`ifndef SYNTHESIS
  logic timeline_op;

  assign timeline_op = op inside {OP_ADVANCE, OP_ADVANCE_R, OP_CURSOR_SYNC, OP_FRAME_ADD,
                                  OP_FRAME_ADD_R};
`endif

  // Execute invariants
  `KRK_ASSERT(execute_only_running, x_valid_q |-> running, clk_i, rst_ni)
  `KRK_ASSERT(retire_or_fault, !(retire && fault_now), clk_i, rst_ni)
  `KRK_ASSERT(timeline_retire_exact, timeline_op |-> timeline_retire_o == retire, clk_i, rst_ni)
  `KRK_ASSERT(pop_into_free_stage, pop_o |-> !x_valid_q || retire, clk_i, rst_ni)
  `KRK_ASSERT(one_wait_or_barrier, !(wait_active_q && barrier_active_q), clk_i, rst_ni)
  `KRK_ASSERT(barrier_waits_when_active, barrier_req_q.waiting |-> barrier_req_q.active, clk_i,
              rst_ni)
  `KRK_ASSERT(halted_has_cause, state_q == SEQ_HALTED |-> cause_q != '0, clk_i, rst_ni)
  `KRK_ASSERT(error_with_halt, error_q.valid |-> state_q == SEQ_HALTED, clk_i, rst_ni)
  `KRK_ASSERT(no_push_when_faulting, fault_now |-> !push_trigger_o && !push_acquire_o, clk_i,
              rst_ni)
  `KRK_ASSERT(parity_arm_present_channels, parity_arm_d.valid |-> !parity_mask_absent && owner_ok,
              clk_i, rst_ni)
  `KRK_ASSERT(barrier_present_members, barrier_active_d |-> !barrier_mask_absent, clk_i, rst_ni)
  `KRK_ASSERT(barrier_mask_held, barrier_active_q |=> $stable(barrier_req_q.mask), clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(retire_known, retire, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(index_known, index_i, clk_i, rst_ni)

endmodule
