// Control subsystem

`include "krk_assert.svh"

module krk_control
  import krk_pkg::*;
  import krk_host_pkg::*;
  import krk_event_queue_pkg::*;
#(
    parameter bit FULL_BUILD = 1'b1,
    localparam int N_READOUT_ERRORS = N_CHANNELS + N_FEEDLINES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic sync_i,

    // AXI4-Lite slave
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    input  logic [REG_DATA_W-1:0] s_axil_wdata_i,
    input  logic [           3:0] s_axil_wstrb_i,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    output logic [           1:0] s_axil_bresp_o,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr_i,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,
    output logic [REG_DATA_W-1:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,

    // AXI4 master of the result DMA, write channels
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [  DMA_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [  DMA_DATA_W-1:0] m_axi_wdata_o,
    output logic [DMA_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [             1:0] m_axi_bresp_i,

    // Feedback link, transmit side idle in the drive-only build
    input  logic              link_rx_valid_i,
    input  logic              link_rx_sop_i,
    input  logic [LINK_W-1:0] link_rx_data_i,
    output logic              link_tx_valid_o,
    output logic              link_tx_sop_o,
    output logic [LINK_W-1:0] link_tx_data_o,

    // Pulse triggers
    output logic [N_SEQUENCERS-1:0]                    trig_valid_o,
    output logic [N_SEQUENCERS-1:0][       WAVE_W-1:0] trig_wave_o,
    output logic [N_SEQUENCERS-1:0][        AMP_W-1:0] trig_amplitude_o,
    output logic [N_SEQUENCERS-1:0][FRAME_PHASE_W-1:0] trig_frame_phase_o,
    output logic [N_SEQUENCERS-1:0][      PHASE_W-1:0] trig_fine_delay_o,
    output logic [N_SEQUENCERS-1:0]                    trig_late_o,

    output logic irq_o,

    // Readout subsystem, unused in the drive-only build
    output time_info_t                            time_o,
    output acq_event_t     [      N_CHANNELS-1:0] acq_event_o,
    input  logic           [      N_CHANNELS-1:0] acq_ready_i,
    input  result_t        [      N_CHANNELS-1:0] local_result_i,
    output record_credit_t [      N_CHANNELS-1:0] local_credit_o,
    input  error_event_t   [N_READOUT_ERRORS-1:0] readout_error_i,
    output reg_req_t       [     N_FEEDLINES-1:0] ingress_req_o,
    input  reg_rsp_t       [     N_FEEDLINES-1:0] ingress_rsp_i,
    output reg_req_t                              nco_req_o,
    input  reg_rsp_t                              nco_rsp_i,
    output reg_req_t                              readout_req_o,
    input  reg_rsp_t                              readout_rsp_i,
    output reg_req_t                              weight_req_o,
    input  reg_rsp_t                              weight_rsp_i,
    output reg_req_t                              capture_req_o,
    input  reg_rsp_t                              capture_rsp_i,
    output reg_req_t                              capture_data_req_o,
    input  reg_rsp_t                              capture_data_rsp_i
);

  localparam target_mask_t TargetPresent = FULL_BUILD ? control_targets() | readout_targets() :
                                                        control_targets();

  // Error sources in collector order
  localparam int ErrSequencer = 0;
  localparam int ErrTriggerQueue = ErrSequencer + N_SEQUENCERS;
  localparam int ErrTimebase = ErrTriggerQueue + N_SEQUENCERS;
  localparam int ErrBarrier = ErrTimebase + 1;
  localparam int ErrLinkRx = ErrBarrier + 1;
  localparam int ErrLinkRxChannel = ErrLinkRx + 1;
  localparam int ErrAcquireQueue = ErrLinkRxChannel + 1;
  localparam int ErrReadout = ErrAcquireQueue + N_SEQUENCERS;
  localparam int ErrLinkTx = ErrReadout + N_READOUT_ERRORS;
  localparam int NumErrorSources = FULL_BUILD ? ErrLinkTx + 1 : ErrAcquireQueue;
  localparam int DropWidth = $clog2(NumErrorSources + 1);
  localparam int ErrorSourcesBySize = FULL_BUILD ? 3 * N_SEQUENCERS + N_READOUT_ERRORS + 5 :
      2 * N_SEQUENCERS + 4;

  time_info_t time_info;
  time_info_t time_d;
  deadline_t time_next;
  error_event_t timebase_error;
  logic timebase_irq;

  reg_req_t [N_TARGETS-1:0] reg_req;
  reg_rsp_t [N_TARGETS-1:0] reg_rsp;

  logic [N_SEQUENCERS-1:0] start;
  logic [N_SEQUENCERS-1:0] seq_done;
  logic [N_SEQUENCERS-1:0] seq_halt;
  logic [N_SEQUENCERS-1:0] soft_reset;
  logic [N_SEQUENCERS-1:0] late_fire;
  error_event_t [N_SEQUENCERS-1:0] seq_error;
  error_event_t [N_SEQUENCERS-1:0] trigger_queue_error;
  error_event_t [N_SEQUENCERS-1:0] acquire_queue_error;
  error_event_t barrier_error;
  error_event_t [NumErrorSources-1:0] error_events;

  arm_req_t arm[N_SEQUENCERS];
  parity_arm_t parity_arm[N_SEQUENCERS];
  logic [N_SEQUENCERS-1:0] release_valid;
  logic [SLOT_W-1:0] release_slot[N_SEQUENCERS];
  slot_status_t slot_status[N_SEQUENCERS][N_REQ_SLOTS];
  logic [N_PARITY-1:0] parity_enable;
  logic [SEQ_W-1:0] parity_owner[N_PARITY];
  logic [N_PARITY-1:0][SEQ_W:0] parity_binding;
  barrier_req_t barrier_req[N_SEQUENCERS];
  barrier_rsp_t barrier_rsp[N_SEQUENCERS];
  result_t router_local[N_CHANNELS];
  result_t router_remote[N_CHANNELS];
  trigger_t [N_SEQUENCERS-1:0] trigger;

  logic record_valid;
  error_record_t record;
  logic [DropWidth-1:0] record_drop;
  logic [N_IRQ_CAUSES-1:0] collector_irq;
  logic [N_IRQ_CAUSES-1:0] dma_irq;
  logic [N_IRQ_CAUSES-1:0] irq_set;

  // Results passed on by the router to the record path
  result_t record_local[N_CHANNELS];
  result_t record_remote[N_CHANNELS];
  logic [N_CHANNELS-1:0] remote_record_enable;

  // Feedback link
  localparam int LinkDropW = $clog2(N_CHANNELS + 1);

  logic link_gap;
  logic link_tx_enable;
  logic link_tx_soft_reset;
  logic [N_CHANNELS-1:0] link_tx_export_mask;
  logic link_tx_packet;
  logic [LinkDropW-1:0] link_tx_drop_count;
  logic [LINK_SEQ_W-1:0] link_tx_sequence;
  error_event_t link_tx_error;
  logic link_rx_enable;
  logic link_rx_soft_reset;
  logic link_rx_packet;
  logic link_rx_crc_error;
  logic link_rx_framing_error;
  logic link_rx_gap;
  logic link_rx_expect_valid;
  logic [LINK_SEQ_W-1:0] link_rx_expect;
  error_event_t link_rx_error;

  // Timebase
  krk_timebase u_timebase (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sync_i          (sync_i),
      .reg_req_i       (reg_req[TGT_TIMEBASE]),
      .reg_rsp_o       (reg_rsp[TGT_TIMEBASE]),
      .time_o          (time_info),
      .time_next_o     (time_next),
      .time_d_o        (time_d),
      .error_o         (timebase_error),
      .irq_sync_alarm_o(timebase_irq)
  );

  // Host interface and global registers
  krk_host #(
      .FULL_BUILD    (FULL_BUILD),
      .TARGET_PRESENT(TargetPresent),
      .DROP_COUNT_W  (DropWidth)
  ) u_host (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .reg_req_o       (reg_req),
      .reg_rsp_i       (reg_rsp),
      .now_i           (time_info.now),
      .irq_set_i       (irq_set),
      .seq_done_i      (seq_done),
      .seq_halt_i      (seq_halt),
      .record_valid_i  (record_valid),
      .record_i        (record),
      .record_drop_i   (record_drop),
      .start_o         (start),
      .irq_o           (irq_o)
  );

  assign irq_set = collector_irq | dma_irq | (N_IRQ_CAUSES'(timebase_irq) << IRQ_SYNC_ALARM);

  // Sequencers and their queues
  for (genvar s = 0; s < N_SEQUENCERS; s++) begin : g_seq
    logic tq_push_valid;
    logic tq_push_ready;
    event_t tq_push;
    cancel_t tq_cancel;
    logic tq_flush;
    queue_status_t tq_status;
    queue_control_t tq_control;
    logic aq_push_valid;
    logic aq_push_ready;
    event_t aq_push;
    cancel_t aq_cancel;
    logic aq_flush;
    queue_status_t aq_status;
    queue_control_t aq_control;
    acq_event_t unused_trigger_acq;
    time_info_t seq_time;

    // Give each sequencer its own copy of the timestamp, to split the fanout
    krk_time_copy u_time_copy (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .time_d_i(time_d),
        .time_i  (time_info),
        .time_o  (seq_time)
    );

    krk_sequencer #(
        .FULL_BUILD(FULL_BUILD)
    ) u_sequencer (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .index_i        (SEQ_W'(s)),
        .time_i         (seq_time),
        .start_i        (start[s]),
        .reg_req_i      (reg_req[TGT_SEQUENCER+s]),
        .reg_rsp_o      (reg_rsp[TGT_SEQUENCER+s]),
        .imem_req_i     (reg_req[TGT_IMEM+s]),
        .imem_rsp_o     (reg_rsp[TGT_IMEM+s]),
        .soft_reset_o   (soft_reset[s]),
        .late_fire_o    (late_fire[s]),
        .tq_push_valid_o(tq_push_valid),
        .tq_push_ready_i(tq_push_ready),
        .tq_push_o      (tq_push),
        .tq_cancel_o    (tq_cancel),
        .tq_flush_o     (tq_flush),
        .tq_status_i    (tq_status),
        .tq_control_o   (tq_control),
        .aq_push_valid_o(aq_push_valid),
        .aq_push_ready_i(aq_push_ready),
        .aq_push_o      (aq_push),
        .aq_cancel_o    (aq_cancel),
        .aq_flush_o     (aq_flush),
        .aq_status_i    (aq_status),
        .aq_control_o   (aq_control),
        .arm_o          (arm[s]),
        .parity_arm_o   (parity_arm[s]),
        .release_valid_o(release_valid[s]),
        .release_slot_o (release_slot[s]),
        .slot_status_i  (slot_status[s]),
        .parity_owner_i (parity_binding),
        .barrier_req_o  (barrier_req[s]),
        .barrier_rsp_i  (barrier_rsp[s]),
        .error_o        (seq_error[s]),
        .done_o         (seq_done[s]),
        .halt_o         (seq_halt[s])
    );

    krk_event_queue #(
        .KIND(QUEUE_TRIGGER)
    ) u_trigger_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .index_i     (SEQ_W'(s)),
        .time_next_i (time_next),
        .late_fire_i (late_fire[s]),
        .flush_i     (tq_flush),
        .push_valid_i(tq_push_valid),
        .push_ready_o(tq_push_ready),
        .push_event_i(tq_push),
        .cancel_i    (tq_cancel),
        .trigger_o   (trigger[s]),
        .acq_event_o (unused_trigger_acq),
        .acq_ready_i (1'b0),
        .error_o     (trigger_queue_error[s]),
        .status_o    (tq_status),
        .control_i   (tq_control)
    );

    if (FULL_BUILD) begin : g_acquire
      trigger_t unused_acquire_trigger;

      krk_event_queue #(
          .KIND(QUEUE_ACQUIRE)
      ) u_acquire_queue (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .index_i     (SEQ_W'(s)),
          .time_next_i (time_next),
          .late_fire_i (late_fire[s]),
          .flush_i     (aq_flush),
          .push_valid_i(aq_push_valid),
          .push_ready_o(aq_push_ready),
          .push_event_i(aq_push),
          .cancel_i    (aq_cancel),
          .trigger_o   (unused_acquire_trigger),
          .acq_event_o (acq_event_o[s]),
          .acq_ready_i (acq_ready_i[s]),
          .error_o     (acquire_queue_error[s]),
          .status_o    (aq_status),
          .control_i   (aq_control)
      );
    end else begin : g_no_acquire
      // The sequencer halts on ACQUIRE here, so nothing is ever pushed
      logic unused_acquire;

      assign aq_push_ready = 1'b0;
      assign aq_status = '0;
      assign acq_event_o[s] = '0;
      assign acquire_queue_error[s] = '0;
      assign unused_acquire = ^{aq_push_valid, aq_push, aq_cancel, aq_flush, aq_control, acq_ready_i[s]};

      `KRK_ASSERT(no_acquire_push, !aq_push_valid, clk_i, rst_ni)
    end
  end

  // Parity owner binding as the sequencers see it
  for (genvar u = 0; u < N_PARITY; u++) begin : g_parity_binding
    assign parity_binding[u] = {parity_enable[u], parity_owner[u]};
  end

  // Local results, never valid in the drive-only build
  for (genvar c = 0; c < N_CHANNELS; c++) begin : g_router_inputs
    assign router_local[c] = FULL_BUILD ? local_result_i[c] : '0;
  end

  // Timestamp copies of the router, the barrier and the readout. The router
  // takes four, one for each share of its kept results, because a single copy
  // misses the clock at 24 qubits on the fanout of its load bit.
  localparam int RouterLocal = 0;
  localparam int RouterRemote = 1;
  localparam int RouterParity = 2;
  localparam int RouterWait = 3;
  localparam int NumRouterTimes = 4;

  time_info_t router_time  [NumRouterTimes];
  time_info_t barrier_time;
  time_info_t readout_time;

  for (genvar k = 0; k < NumRouterTimes; k++) begin : g_router_time
    krk_time_copy u_time_copy (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .time_d_i(time_d),
        .time_i  (time_info),
        .time_o  (router_time[k])
    );
  end

  krk_time_copy u_barrier_time (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .time_d_i(time_d),
      .time_i  (time_info),
      .time_o  (barrier_time)
  );

  krk_time_copy u_readout_time (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .time_d_i(time_d),
      .time_i  (time_info),
      .time_o  (readout_time)
  );

  krk_router u_router (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .local_time_i          (router_time[RouterLocal]),
      .remote_time_i         (router_time[RouterRemote]),
      .parity_time_i         (router_time[RouterParity]),
      .wait_time_i           (router_time[RouterWait]),
      .local_i               (router_local),
      .remote_i              (router_remote),
      .link_gap_i            (link_gap),
      .arm_i                 (arm),
      .parity_arm_i          (parity_arm),
      .release_valid_i       (release_valid),
      .release_slot_i        (release_slot),
      .soft_reset_i          (soft_reset),
      .slot_status_o         (slot_status),
      .parity_enable_o       (parity_enable),
      .parity_owner_o        (parity_owner),
      .local_o               (record_local),
      .remote_o              (record_remote),
      .remote_record_enable_o(remote_record_enable),
      .reg_req_i             (reg_req[TGT_ROUTER]),
      .reg_rsp_o             (reg_rsp[TGT_ROUTER])
  );

  krk_barrier u_barrier (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .time_i (barrier_time),
      .req_i  (barrier_req),
      .rsp_o  (barrier_rsp),
      .error_o(barrier_error)
  );

  // Link receiver, present in both builds
  error_event_t link_rx_channel_error;

  krk_link_rx u_link_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_info),
      .enable_i       (link_rx_enable),
      .soft_reset_i   (link_rx_soft_reset),
      .rx_valid_i     (link_rx_valid_i),
      .rx_sop_i       (link_rx_sop_i),
      .rx_data_i      (link_rx_data_i),
      .remote_o       (router_remote),
      .link_gap_o     (link_gap),
      .packet_ok_o    (link_rx_packet),
      .crc_error_o    (link_rx_crc_error),
      .framing_error_o(link_rx_framing_error),
      .gap_o          (link_rx_gap),
      .expect_valid_o (link_rx_expect_valid),
      .expect_o       (link_rx_expect),
      .error_o        (link_rx_error),
      .channel_error_o(link_rx_channel_error)
  );

  // Link transmitter, full build only
  if (FULL_BUILD) begin : g_link_tx
    krk_link_tx u_link_tx (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .enable_i     (link_tx_enable),
        .soft_reset_i (link_tx_soft_reset),
        .export_mask_i(link_tx_export_mask),
        .local_i      (record_local),
        .tx_valid_o   (link_tx_valid_o),
        .tx_sop_o     (link_tx_sop_o),
        .tx_data_o    (link_tx_data_o),
        .sequence_o   (link_tx_sequence),
        .packet_sent_o(link_tx_packet),
        .drop_count_o (link_tx_drop_count),
        .error_o      (link_tx_error)
    );
  end else begin : g_no_link_tx
    logic unused_link_tx;

    assign link_tx_valid_o = 1'b0;
    assign link_tx_sop_o = 1'b0;
    assign link_tx_data_o = '0;
    assign link_tx_sequence = '0;
    assign link_tx_packet = 1'b0;
    assign link_tx_drop_count = '0;
    assign link_tx_error = '0;
    assign unused_link_tx = ^{link_tx_enable, link_tx_soft_reset, link_tx_export_mask, link_tx_error};
  end

  krk_link_regs #(
      .TX_PRESENT(FULL_BUILD)
  ) u_link_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_req_i         (reg_req[TGT_LINK]),
      .reg_rsp_o         (reg_rsp[TGT_LINK]),
      .tx_enable_o       (link_tx_enable),
      .tx_soft_reset_o   (link_tx_soft_reset),
      .tx_export_mask_o  (link_tx_export_mask),
      .tx_packet_i       (link_tx_packet),
      .tx_drop_count_i   (link_tx_drop_count),
      .tx_sequence_i     (link_tx_sequence),
      .rx_enable_o       (link_rx_enable),
      .rx_soft_reset_o   (link_rx_soft_reset),
      .rx_packet_i       (link_rx_packet),
      .rx_crc_error_i    (link_rx_crc_error),
      .rx_framing_error_i(link_rx_framing_error),
      .rx_gap_i          (link_rx_gap),
      .rx_expect_valid_i (link_rx_expect_valid),
      .rx_expect_i       (link_rx_expect),
      .rx_error_i        (link_rx_error),
      .rx_channel_error_i(link_rx_channel_error)
  );

  // Error collector
  assign error_events[ErrTimebase] = timebase_error;
  assign error_events[ErrBarrier] = barrier_error;
  assign error_events[ErrLinkRx] = link_rx_error;
  assign error_events[ErrLinkRxChannel] = link_rx_channel_error;
  assign error_events[ErrSequencer+:N_SEQUENCERS] = seq_error;
  assign error_events[ErrTriggerQueue+:N_SEQUENCERS] = trigger_queue_error;

  if (FULL_BUILD) begin : g_readout_errors
    assign error_events[ErrAcquireQueue+:N_SEQUENCERS] = acquire_queue_error;
    assign error_events[ErrReadout+:N_READOUT_ERRORS] = readout_error_i;
    assign error_events[ErrLinkTx] = link_tx_error;
  end else begin : g_no_readout
    logic unused_readout;

    assign unused_readout = ^{
      acquire_queue_error,
      readout_error_i,
      local_result_i,
      ingress_rsp_i,
      nco_rsp_i,
      readout_rsp_i,
      weight_rsp_i,
      capture_rsp_i,
      capture_data_rsp_i
    };
  end

  `KRK_ASSERT_INIT(error_sources_counted, NumErrorSources == ErrorSourcesBySize)

  krk_error_collector #(
      .N_SOURCES(NumErrorSources),
      .DEPTH    (2)
  ) u_error_collector (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (time_info.now),
      .event_i       (error_events),
      .record_valid_o(record_valid),
      .record_ready_i(1'b1),
      .record_o      (record),
      .drop_o        (record_drop),
      .irq_set_o     (collector_irq)
  );

  // Pulse-trigger ports
  for (genvar s = 0; s < N_SEQUENCERS; s++) begin : g_trigger
    assign trig_valid_o[s] = trigger[s].valid;
    assign trig_wave_o[s] = trigger[s].wave;
    assign trig_amplitude_o[s] = trigger[s].amplitude;
    assign trig_frame_phase_o[s] = trigger[s].frame_phase;
    assign trig_fine_delay_o[s] = trigger[s].fine_delay;
    assign trig_late_o[s] = trigger[s].late;
  end

  // Record path and result DMA, fed by the router and the error collector
  krk_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .local_i        (record_local),
      .local_credit_o (local_credit_o),
      .remote_i       (record_remote),
      .remote_enable_i(remote_record_enable),
      .error_valid_i  (record_valid),
      .error_record_i (record),
      .reg_req_i      (reg_req[TGT_DMA]),
      .reg_rsp_o      (reg_rsp[TGT_DMA]),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .irq_set_o      (dma_irq)
  );

  // Register windows of the readout subsystem
  assign ingress_req_o = reg_req[TGT_INGRESS+:N_FEEDLINES];
  assign nco_req_o = reg_req[TGT_NCO];
  assign readout_req_o = reg_req[TGT_READOUT];
  assign weight_req_o = reg_req[TGT_WEIGHTS];

  always_comb begin
    reg_rsp[TGT_INGRESS+:N_FEEDLINES] = FULL_BUILD ? ingress_rsp_i : '0;
    reg_rsp[TGT_NCO] = FULL_BUILD ? nco_rsp_i : '0;
    reg_rsp[TGT_READOUT] = FULL_BUILD ? readout_rsp_i : '0;
    reg_rsp[TGT_WEIGHTS] = FULL_BUILD ? weight_rsp_i : '0;
    reg_rsp[TGT_CAPTURE] = FULL_BUILD ? capture_rsp_i : '0;
    reg_rsp[TGT_CAPTURE_DATA] = FULL_BUILD ? capture_data_rsp_i : '0;
  end

  assign capture_req_o = reg_req[TGT_CAPTURE];
  assign capture_data_req_o = reg_req[TGT_CAPTURE_DATA];

  assign time_o = readout_time;

  `KRK_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_ni)

endmodule
