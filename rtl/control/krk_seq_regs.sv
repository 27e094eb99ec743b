// Sequencer register window and instruction memory access

`include "krk_assert.svh"

module krk_seq_regs
  import krk_pkg::*;
  import krk_seq_pkg::*;
  import krk_event_queue_pkg::*;
#(
    localparam int ImemWidth = INSTR_W + INSTR_PARITY_W
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  reg_req_t                                          reg_req_i,
    output reg_rsp_t                                          reg_rsp_o,
    input  reg_req_t                                          imem_req_i,
    output reg_rsp_t                                          imem_rsp_o,
    output logic                                              start_o,
    output logic                                              stop_o,
    output logic                                              soft_reset_o,
    output logic                                              late_fire_o,
    output logic           [     PC_W-1:0]                    start_pc_o,
    output logic                                              imem_en_o,
    output logic                                              imem_we_o,
    output logic           [     PC_W-1:0]                    imem_addr_o,
    output logic           [ImemWidth-1:0]                    imem_wdata_o,
    input  logic           [  INSTR_W-1:0]                    imem_rdata_i,
    input  seq_status_e                                       status_i,
    input  logic           [          7:0]                    cause_i,
    input  logic           [     PC_W-1:0]                    pc_i,
    input  cursor_t                                           cursor_i,
    input  logic           [ N_FRAMES-1:0][FRAME_PHASE_W-1:0] frames_i,
    input  logic                                              host_write_allowed_i,
    output logic                                              reg_write_o,
    output logic           [REG_SEL_W-1:0]                    reg_index_o,
    output logic           [   DATA_W-1:0]                    reg_wdata_o,
    input  logic           [   DATA_W-1:0]                    reg_rdata_i,
    input  queue_status_t                                     tq_status_i,
    output queue_control_t                                    tq_control_o,
    input  queue_status_t                                     aq_status_i,
    output queue_control_t                                    aq_control_o,
    input  cancel_t                                           seq_tq_cancel_i,
    input  cancel_t                                           seq_aq_cancel_i,
    output cancel_t                                           tq_cancel_o,
    output cancel_t                                           aq_cancel_o,
    output logic                                              tq_flush_o,
    output logic                                              aq_flush_o
);

  // Register offsets in the sequencer window
  localparam logic [11:0] OffCtrl = 12'h000;
  localparam logic [11:0] OffStatus = 12'h004;
  localparam logic [11:0] OffPc = 12'h008;
  localparam logic [11:0] OffStartPc = 12'h00c;
  localparam logic [11:0] OffCursorLo = 12'h010;
  localparam logic [11:0] OffCursorHi = 12'h014;
  localparam logic [11:0] OffCursorPhase = 12'h018;
  localparam logic [11:0] OffParityInject = 12'h01c;
  localparam logic [11:0] OffFrame = 12'h020;
  localparam logic [11:0] OffReg = 12'h040;
  localparam logic [11:0] OffTqStatus = 12'h080;
  localparam logic [11:0] OffTqNextDeadline = 12'h084;
  localparam logic [11:0] OffTqLateCount = 12'h088;
  localparam logic [11:0] OffTqCancelMiss = 12'h08c;
  localparam logic [11:0] OffAqStatus = 12'h090;
  localparam logic [11:0] OffAqNextDeadline = 12'h094;
  localparam logic [11:0] OffAqLateCount = 12'h098;
  localparam logic [11:0] OffAqCancelMiss = 12'h09c;
  localparam logic [11:0] OffQueueCancel = 12'h0a0;
  localparam logic [11:0] OffQueueFlush = 12'h0a4;

  localparam int CtrlStart = 0;
  localparam int CtrlStop = 1;
  localparam int CtrlSoftReset = 2;
  localparam int CtrlLateFire = 3;
  localparam int CancelTrigger = 8;
  localparam int CancelAcquire = 9;
  localparam int StatusCauseLsb = 8;
  localparam int QueueHeadValid = 8;
  localparam int QueuePhaseLsb = 16;

  // Register the request before decoding it
  logic req_valid_q;
  logic imem_valid_q;
  reg_req_t req_hold_q;
  reg_req_t imem_hold_q;
  reg_req_t request;
  reg_req_t imem_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      imem_valid_q <= 1'b0;
    end else begin
      req_valid_q  <= reg_req_i.valid;
      imem_valid_q <= imem_req_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_req_i.valid) begin
      req_hold_q <= reg_req_i;
    end
    if (imem_req_i.valid) begin
      imem_hold_q <= imem_req_i;
    end
  end

  always_comb begin
    request = req_hold_q;
    request.valid = req_valid_q;
    imem_request = imem_hold_q;
    imem_request.valid = imem_valid_q;
  end

  // Control registers
  logic soft_reset_d;
  logic soft_reset_q;
  logic late_fire_d;
  logic late_fire_q;
  logic [PC_W-1:0] start_pc_d;
  logic [PC_W-1:0] start_pc_q;
  logic parity_inject_d;
  logic parity_inject_q;
  logic [DATA_W-1:0] staged_low_d;
  logic [DATA_W-1:0] staged_low_q;

  // Host cancels wait for a free cycle of the queue's cancel port
  logic host_tq_cancel_d;
  logic host_tq_cancel_q;
  logic host_aq_cancel_d;
  logic host_aq_cancel_q;
  event_id_t host_cancel_id_d;
  event_id_t host_cancel_id_q;
  logic cancel_ack_d;
  logic cancel_ack_q;

  logic [11:0] offset;
  logic reg_write;
  logic reg_read;
  logic [DATA_W-1:0] wdata;
  logic [DATA_W-1:0] rdata;
  logic mapped;
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;

  assign offset = request.addr[11:0];
  assign reg_write = request.valid && request.write;
  assign reg_read = request.valid && !request.write;
  assign wdata = request.wdata;

  assign reg_index_o = offset[2+:REG_SEL_W];
  assign reg_wdata_o = wdata;
  assign reg_write_o = reg_write && offset[11:6] == OffReg[11:6] && host_write_allowed_i;

  // Read and decode
  always_comb begin
    mapped = 1'b1;
    rdata  = '0;
    if (offset[11:6] == OffReg[11:6]) begin
      rdata = reg_rdata_i;
    end else if (offset[11:4] == OffFrame[11:4]) begin
      rdata = DATA_W'(frames_i[offset[3:2]]);
    end else begin
      unique case (offset)
        OffCtrl: begin
          rdata[CtrlSoftReset] = soft_reset_q;
          rdata[CtrlLateFire]  = late_fire_q;
        end
        OffStatus: begin
          rdata[StatusCauseLsb+:8] = cause_i;
          rdata[$bits(seq_status_e)-1:0] = status_i;
        end
        OffPc: rdata = DATA_W'(pc_i);
        OffStartPc: rdata = DATA_W'(start_pc_q);
        OffCursorLo: rdata = cursor_i.cycle[DATA_W-1:0];
        OffCursorHi: rdata = cursor_i.cycle[TS_W-1:DATA_W];
        OffCursorPhase: rdata = DATA_W'(cursor_i.phase);
        OffParityInject: rdata = DATA_W'(parity_inject_q);
        OffTqStatus: begin
          rdata[QUEUE_COUNT_W-1:0] = tq_status_i.count;
          rdata[QueueHeadValid] = tq_status_i.head_valid;
          rdata[QueuePhaseLsb+:PHASE_W] = tq_status_i.head_phase;
        end
        OffTqNextDeadline: rdata = tq_status_i.head_deadline;
        OffTqLateCount: rdata = tq_status_i.late_count;
        OffTqCancelMiss: rdata = tq_status_i.cancel_miss;
        OffAqStatus: begin
          rdata[QUEUE_COUNT_W-1:0] = aq_status_i.count;
          rdata[QueueHeadValid] = aq_status_i.head_valid;
          rdata[QueuePhaseLsb+:PHASE_W] = aq_status_i.head_phase;
        end
        OffAqNextDeadline: rdata = aq_status_i.head_deadline;
        OffAqLateCount: rdata = aq_status_i.late_count;
        OffAqCancelMiss: rdata = aq_status_i.cancel_miss;
        OffQueueCancel, OffQueueFlush: begin
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  // Apply writes
  logic write_ctrl;
  logic write_cancel;
  logic cancel_pending;

  assign write_ctrl = reg_write && offset == OffCtrl;
  assign write_cancel = reg_write && offset == OffQueueCancel;

  assign start_o = write_ctrl && wdata[CtrlStart] && !wdata[CtrlSoftReset];
  assign stop_o = write_ctrl && wdata[CtrlStop];
  assign tq_control_o.late_clear = reg_write && offset == OffTqLateCount;
  assign tq_control_o.cancel_miss_clear = reg_write && offset == OffTqCancelMiss;
  assign aq_control_o.late_clear = reg_write && offset == OffAqLateCount;
  assign aq_control_o.cancel_miss_clear = reg_write && offset == OffAqCancelMiss;
  assign tq_flush_o = soft_reset_q || reg_write && offset == OffQueueFlush && wdata[0];
  assign aq_flush_o = soft_reset_q || reg_write && offset == OffQueueFlush && wdata[1];

  always_comb begin
    soft_reset_d = soft_reset_q;
    late_fire_d = late_fire_q;
    start_pc_d = start_pc_q;
    parity_inject_d = parity_inject_q;
    if (write_ctrl) begin
      soft_reset_d = wdata[CtrlSoftReset];
      late_fire_d  = wdata[CtrlLateFire];
    end
    if (reg_write && offset == OffStartPc) begin
      start_pc_d = wdata[PC_W-1:0];
    end
    if (reg_write && offset == OffParityInject) begin
      parity_inject_d = wdata[0];
    end
  end

  // Merge host cancels behind the program's own
  assign tq_cancel_o = seq_tq_cancel_i.valid ? seq_tq_cancel_i : '{
          valid: host_tq_cancel_q,
          id: host_cancel_id_q
      };
  assign aq_cancel_o = seq_aq_cancel_i.valid ? seq_aq_cancel_i : '{
          valid: host_aq_cancel_q,
          id: host_cancel_id_q
      };

  always_comb begin
    host_tq_cancel_d = host_tq_cancel_q && seq_tq_cancel_i.valid;
    host_aq_cancel_d = host_aq_cancel_q && seq_aq_cancel_i.valid;
    host_cancel_id_d = host_cancel_id_q;
    if (write_cancel) begin
      host_tq_cancel_d = wdata[CancelTrigger];
      host_aq_cancel_d = wdata[CancelAcquire];
      host_cancel_id_d = wdata[EVENT_ID_W-1:0];
    end
  end

  assign cancel_pending = host_tq_cancel_q || host_aq_cancel_q;
  assign cancel_ack_d   = cancel_ack_q && cancel_pending;

  // Answer register accesses; a queue cancel is answered once it has left
  always_comb begin
    rsp_d = '0;
    if (request.valid && !(write_cancel && (wdata[CancelTrigger] || wdata[CancelAcquire]))) begin
      rsp_d.ack   = 1'b1;
      rsp_d.resp  = mapped ? RESP_OKAY : RESP_DECERR;
      rsp_d.rdata = reg_read && mapped ? rdata : '0;
    end
    if (cancel_ack_q && !cancel_pending) begin
      rsp_d.ack  = 1'b1;
      rsp_d.resp = RESP_OKAY;
    end
  end

  // Instruction memory: the low half is held, the high half writes the word
  logic imem_low;
  logic imem_refused;
  logic imem_access;
  logic [INSTR_W-1:0] imem_word;
  logic imem_read_d;
  logic imem_read_q;
  logic imem_high_q;
  reg_rsp_t imem_rsp_d;
  reg_rsp_t imem_rsp_q;

  assign imem_low = !imem_request.addr[2];
  assign imem_refused = soft_reset_q;
  assign imem_access = imem_request.valid && !imem_refused && !(imem_request.write && imem_low);
  assign imem_word = {imem_request.wdata, staged_low_q};

  assign imem_en_o = imem_access;
  assign imem_we_o = imem_request.write;
  assign imem_addr_o = imem_request.addr[3+:PC_W];
  assign imem_wdata_o = {instr_parity(imem_word) ^ INSTR_PARITY_W'(parity_inject_q), imem_word};

  assign staged_low_d = imem_request.valid && !imem_refused && imem_request.write && imem_low
      ? imem_request.wdata : staged_low_q;
  assign imem_read_d = imem_access && !imem_request.write;

  always_comb begin
    imem_rsp_d = '0;
    if (imem_request.valid && (imem_refused || imem_request.write)) begin
      imem_rsp_d.ack  = 1'b1;
      imem_rsp_d.resp = imem_refused ? RESP_SLVERR : RESP_OKAY;
    end
    if (imem_read_q) begin
      imem_rsp_d.ack   = 1'b1;
      imem_rsp_d.resp  = RESP_OKAY;
      imem_rsp_d.rdata = imem_high_q ? imem_rdata_i[INSTR_W-1:DATA_W] : imem_rdata_i[DATA_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_reset_q <= 1'b0;
      late_fire_q <= 1'b0;
      start_pc_q <= '0;
      parity_inject_q <= 1'b0;
      host_tq_cancel_q <= 1'b0;
      host_aq_cancel_q <= 1'b0;
      cancel_ack_q <= 1'b0;
      rsp_q <= '0;
      imem_read_q <= 1'b0;
      imem_rsp_q <= '0;
    end else begin
      soft_reset_q <= soft_reset_d;
      late_fire_q <= late_fire_d;
      start_pc_q <= start_pc_d;
      parity_inject_q <= parity_inject_d;
      host_tq_cancel_q <= host_tq_cancel_d;
      host_aq_cancel_q <= host_aq_cancel_d;
      cancel_ack_q <= cancel_ack_d || write_cancel && (host_tq_cancel_d || host_aq_cancel_d);
      rsp_q <= rsp_d;
      imem_read_q <= imem_read_d;
      imem_rsp_q <= imem_rsp_d;
    end
  end

  always_ff @(posedge clk_i) begin
    staged_low_q <= staged_low_d;
    host_cancel_id_q <= host_cancel_id_d;
    imem_high_q <= imem_request.addr[2];
  end

  assign reg_rsp_o = rsp_q;
  assign imem_rsp_o = imem_rsp_q;
  assign soft_reset_o = soft_reset_q;
  assign late_fire_o = late_fire_q;
  assign start_pc_o = start_pc_q;

  // One answer per request
  `KRK_ASSERT(one_access_at_a_time, !(reg_req_i.valid && imem_req_i.valid), clk_i, rst_ni)
  `KRK_ASSERT(reg_ack_single, rsp_q.ack |=> !rsp_q.ack, clk_i, rst_ni)
  `KRK_ASSERT(imem_ack_single, imem_rsp_q.ack |=> !imem_rsp_q.ack, clk_i, rst_ni)
  `KRK_ASSERT(
      host_cancel_when_free,
      host_tq_cancel_q && !seq_tq_cancel_i.valid |-> tq_cancel_o.valid && tq_cancel_o.id == host_cancel_id_q,
      clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(reg_ack_known, rsp_q.ack, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(imem_ack_known, imem_rsp_q.ack, clk_i, rst_ni)

endmodule
