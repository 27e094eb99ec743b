// Drive sequencer

`include "krk_assert.svh"

module krk_sequencer
  import krk_pkg::*;
  import krk_seq_pkg::*;
  import krk_event_queue_pkg::*;
#(
    parameter bit FULL_BUILD = 1'b1,
    parameter int ARM_SETTLE = 2
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic           [   SEQ_W-1:0]          index_i,
    input  time_info_t                             time_i,
    input  logic                                   start_i,
    input  reg_req_t                               reg_req_i,
    output reg_rsp_t                               reg_rsp_o,
    input  reg_req_t                               imem_req_i,
    output reg_rsp_t                               imem_rsp_o,
    output logic                                   soft_reset_o,
    output logic                                   late_fire_o,
    output logic                                   tq_push_valid_o,
    input  logic                                   tq_push_ready_i,
    output event_t                                 tq_push_o,
    output cancel_t                                tq_cancel_o,
    output logic                                   tq_flush_o,
    input  queue_status_t                          tq_status_i,
    output queue_control_t                         tq_control_o,
    output logic                                   aq_push_valid_o,
    input  logic                                   aq_push_ready_i,
    output event_t                                 aq_push_o,
    output cancel_t                                aq_cancel_o,
    output logic                                   aq_flush_o,
    input  queue_status_t                          aq_status_i,
    output queue_control_t                         aq_control_o,
    output arm_req_t                               arm_o,
    output parity_arm_t                            parity_arm_o,
    output logic                                   release_valid_o,
    output logic           [  SLOT_W-1:0]          release_slot_o,
    input  slot_status_t                           slot_status_i  [N_REQ_SLOTS],
    input  logic           [N_PARITY-1:0][SEQ_W:0] parity_owner_i,
    output barrier_req_t                           barrier_req_o,
    input  barrier_rsp_t                           barrier_rsp_i,
    output error_event_t                           error_o,
    output logic                                   done_o,
    output logic                                   halt_o
);

  localparam int ImemWidth = INSTR_W + INSTR_PARITY_W;

  // Only the timestamp is used here
  logic unused_time;

  assign unused_time = ^{time_i.epoch, time_i.load, time_i.now[TS_W-1:DEADLINE_W]};

  // Register window and instruction memory port
  logic ctrl_start;
  logic ctrl_stop;
  logic soft_reset;
  logic [PC_W-1:0] start_pc;
  logic imem_en;
  logic imem_we;
  logic [PC_W-1:0] imem_addr;
  logic [ImemWidth-1:0] imem_wdata;
  logic [INSTR_W-1:0] imem_rdata;
  seq_status_e status;
  logic [7:0] cause;
  logic [PC_W-1:0] pc;
  cursor_t cursor;
  logic [N_FRAMES-1:0][FRAME_PHASE_W-1:0] frames;
  logic host_write_allowed;
  logic host_reg_write;
  logic [REG_SEL_W-1:0] host_reg_index;
  logic [DATA_W-1:0] host_reg_wdata;
  logic [DATA_W-1:0] host_reg_rdata;
  cancel_t seq_tq_cancel;
  cancel_t seq_aq_cancel;

  krk_seq_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .reg_req_i           (reg_req_i),
      .reg_rsp_o           (reg_rsp_o),
      .imem_req_i          (imem_req_i),
      .imem_rsp_o          (imem_rsp_o),
      .start_o             (ctrl_start),
      .stop_o              (ctrl_stop),
      .soft_reset_o        (soft_reset),
      .late_fire_o         (late_fire_o),
      .start_pc_o          (start_pc),
      .imem_en_o           (imem_en),
      .imem_we_o           (imem_we),
      .imem_addr_o         (imem_addr),
      .imem_wdata_o        (imem_wdata),
      .imem_rdata_i        (imem_rdata),
      .status_i            (status),
      .cause_i             (cause),
      .pc_i                (pc),
      .cursor_i            (cursor),
      .frames_i            (frames),
      .host_write_allowed_i(host_write_allowed),
      .reg_write_o         (host_reg_write),
      .reg_index_o         (host_reg_index),
      .reg_wdata_o         (host_reg_wdata),
      .reg_rdata_i         (host_reg_rdata),
      .tq_status_i         (tq_status_i),
      .tq_control_o        (tq_control_o),
      .aq_status_i         (aq_status_i),
      .aq_control_o        (aq_control_o),
      .seq_tq_cancel_i     (seq_tq_cancel),
      .seq_aq_cancel_i     (seq_aq_cancel),
      .tq_cancel_o         (tq_cancel_o),
      .aq_cancel_o         (aq_cancel_o),
      .tq_flush_o          (tq_flush_o),
      .aq_flush_o          (aq_flush_o)
  );

  assign soft_reset_o = soft_reset;

  // Fetch and decode
  logic fetch_run;
  logic fetch_restart;
  logic fetch_flush;
  logic redirect;
  logic [PC_W-1:0] redirect_pc;
  logic pop;
  logic head_valid;
  seq_decoded_t head;

  krk_seq_fetch #(
      .FULL_BUILD(FULL_BUILD)
  ) u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .now_i        (time_i.now),
      .run_i        (fetch_run),
      .restart_i    (fetch_restart),
      .start_pc_i   (start_pc),
      .flush_i      (fetch_flush),
      .redirect_i   (redirect),
      .redirect_pc_i(redirect_pc),
      .pop_i        (pop),
      .head_valid_o (head_valid),
      .head_o       (head),
      .host_en_i    (imem_en),
      .host_we_i    (imem_we),
      .host_addr_i  (imem_addr),
      .host_wdata_i (imem_wdata),
      .host_rdata_o (imem_rdata)
  );

  // Execute
  logic [INSTR_W-1:0] execute_word;
  timestamp_t sync_target;
  logic [REG_SEL_W-1:0] source_a_index;
  logic [REG_SEL_W-1:0] source_b_index;
  alu_func_e func;
  logic use_imm;
  logic [DATA_W-1:0] imm;
  branch_cond_e cond;
  logic [15:0] cond_mask;
  logic [15:0] cond_value;
  logic [DATA_W-1:0] source_a;
  logic [DATA_W-1:0] source_b;
  logic [STATE_W-1:0] pred_source;
  logic [DATA_W-1:0] alu_result;
  logic [DATA_W-1:0] decrement;
  logic cond_true;
  logic reg_write;
  logic [REG_SEL_W-1:0] reg_write_index;
  logic [DATA_W-1:0] reg_write_data;
  deadline_t cursor_sum;
  logic event_fault;
  logic advance_fault;
  logic trigger_ready;
  logic trigger_empty;
  logic acquire_ready;
  logic acquire_empty;
  logic timeline_retire;
  logic timeline_start;
  logic push_trigger;
  logic push_acquire;
  logic barrier_release;
  cursor_t barrier_cursor;

  krk_seq_control #(
      .ARM_SETTLE(ARM_SETTLE)
  ) u_control (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .index_i             (index_i),
      .now_i               (time_i.now[DEADLINE_W-1:0]),
      .soft_reset_i        (soft_reset),
      .start_i             (start_i || ctrl_start),
      .stop_i              (ctrl_stop),
      .start_pc_i          (start_pc),
      .head_valid_i        (head_valid),
      .head_i              (head),
      .pop_o               (pop),
      .fetch_run_o         (fetch_run),
      .fetch_restart_o     (fetch_restart),
      .fetch_flush_o       (fetch_flush),
      .redirect_o          (redirect),
      .redirect_pc_o       (redirect_pc),
      .word_o              (execute_word),
      .sync_target_o       (sync_target),
      .source_a_index_o    (source_a_index),
      .source_b_index_o    (source_b_index),
      .func_o              (func),
      .use_imm_o           (use_imm),
      .imm_o               (imm),
      .cond_o              (cond),
      .cond_mask_o         (cond_mask),
      .cond_value_o        (cond_value),
      .pred_source_i       (pred_source),
      .source_a_i          (source_a),
      .source_b_i          (source_b),
      .alu_result_i        (alu_result),
      .decrement_i         (decrement),
      .cond_i              (cond_true),
      .reg_write_o         (reg_write),
      .reg_write_index_o   (reg_write_index),
      .reg_write_data_o    (reg_write_data),
      .host_write_allowed_o(host_write_allowed),
      .cursor_i            (cursor),
      .cursor_sum_i        (cursor_sum),
      .event_fault_i       (event_fault),
      .advance_fault_i     (advance_fault),
      .trigger_ready_i     (trigger_ready),
      .trigger_empty_i     (trigger_empty),
      .acquire_ready_i     (acquire_ready),
      .acquire_empty_i     (acquire_empty),
      .timeline_retire_o   (timeline_retire),
      .timeline_start_o    (timeline_start),
      .push_trigger_o      (push_trigger),
      .push_acquire_o      (push_acquire),
      .barrier_release_o   (barrier_release),
      .barrier_cursor_o    (barrier_cursor),
      .arm_o               (arm_o),
      .parity_arm_o        (parity_arm_o),
      .release_valid_o     (release_valid_o),
      .release_slot_o      (release_slot_o),
      .slot_status_i       (slot_status_i),
      .parity_owner_i      (parity_owner_i),
      .barrier_req_o       (barrier_req_o),
      .barrier_rsp_i       (barrier_rsp_i),
      .tq_cancel_o         (seq_tq_cancel),
      .aq_cancel_o         (seq_aq_cancel),
      .status_o            (status),
      .cause_o             (cause),
      .pc_o                (pc),
      .error_o             (error_o),
      .done_o              (done_o),
      .halt_o              (halt_o)
  );

  // Registers and ALU
  krk_seq_alu u_alu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (soft_reset),
      .source_a_i   (source_a_index),
      .source_b_i   (source_b_index),
      .func_i       (func),
      .use_imm_i    (use_imm),
      .imm_i        (imm),
      .cond_i       (cond),
      .mask_i       (cond_mask),
      .value_i      (cond_value),
      .write_i      (reg_write),
      .write_index_i(reg_write_index),
      .write_data_i (reg_write_data),
      .host_write_i (host_reg_write),
      .host_index_i (host_reg_index),
      .host_wdata_i (host_reg_wdata),
      .host_rdata_o (host_reg_rdata),
      .source_a_o   (source_a),
      .source_b_o   (source_b),
      .pred_source_o(pred_source),
      .result_o     (alu_result),
      .decrement_o  (decrement),
      .cond_o       (cond_true)
  );

  // Cursor, frames and events
  krk_seq_timeline #(
      .FULL_BUILD(FULL_BUILD)
  ) u_timeline (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .now_i            (time_i.now),
      .clear_i          (soft_reset),
      .start_i          (timeline_start),
      .word_i           (execute_word),
      .sync_target_i    (sync_target),
      .source_a_i       (source_a),
      .retire_i         (timeline_retire),
      .barrier_release_i(barrier_release),
      .barrier_cursor_i (barrier_cursor),
      .push_trigger_i   (push_trigger),
      .push_acquire_i   (push_acquire),
      .flush_trigger_i  (tq_flush_o),
      .flush_acquire_i  (aq_flush_o),
      .cursor_o         (cursor),
      .frames_o         (frames),
      .cursor_sum_o     (cursor_sum),
      .event_fault_o    (event_fault),
      .advance_fault_o  (advance_fault),
      .trigger_ready_o  (trigger_ready),
      .trigger_empty_o  (trigger_empty),
      .acquire_ready_o  (acquire_ready),
      .acquire_empty_o  (acquire_empty),
      .tq_push_valid_o  (tq_push_valid_o),
      .tq_push_ready_i  (tq_push_ready_i),
      .tq_push_o        (tq_push_o),
      .aq_push_valid_o  (aq_push_valid_o),
      .aq_push_ready_i  (aq_push_ready_i),
      .aq_push_o        (aq_push_o)
  );

  // Port invariants
  `KRK_ASSERT(no_push_in_reset, soft_reset |=> !tq_push_valid_o && !aq_push_valid_o, clk_i, rst_ni)
  `KRK_ASSERT(arm_or_release_known, !$isunknown({arm_o.valid, release_valid_o}), clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(error_known, error_o.valid, clk_i, rst_ni)

endmodule
