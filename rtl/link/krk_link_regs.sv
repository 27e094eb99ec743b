// Feedback link register window

`include "krk_assert.svh"

module krk_link_regs
  import krk_pkg::*;
#(
    parameter bit TX_PRESENT = 1'b1,
    parameter int DropCountW = $clog2(N_CHANNELS + 1)
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output logic                  tx_enable_o,
    output logic                  tx_soft_reset_o,
    output logic [N_CHANNELS-1:0] tx_export_mask_o,
    input  logic                  tx_packet_i,
    input  logic [DropCountW-1:0] tx_drop_count_i,
    input  logic [LINK_SEQ_W-1:0] tx_sequence_i,

    output logic                          rx_enable_o,
    output logic                          rx_soft_reset_o,
    input  logic                          rx_packet_i,
    input  logic                          rx_crc_error_i,
    input  logic                          rx_framing_error_i,
    input  logic                          rx_gap_i,
    input  logic                          rx_expect_valid_i,
    input  logic         [LINK_SEQ_W-1:0] rx_expect_i,
    input  error_event_t                  rx_error_i,
    input  error_event_t                  rx_channel_error_i
);

  localparam int OffsetW = 12;
  localparam logic [OffsetW-1:0] OffTxCtrl = 12'h000;
  localparam logic [OffsetW-1:0] OffTxExportMask = 12'h004;
  localparam logic [OffsetW-1:0] OffTxPacketCount = 12'h008;
  localparam logic [OffsetW-1:0] OffTxSequence = 12'h00C;
  localparam logic [OffsetW-1:0] OffTxDropCount = 12'h010;
  localparam logic [OffsetW-1:0] OffRxCtrl = 12'h020;
  localparam logic [OffsetW-1:0] OffRxPacketCount = 12'h024;
  localparam logic [OffsetW-1:0] OffRxCrcErrorCount = 12'h028;
  localparam logic [OffsetW-1:0] OffRxFramingErrorCount = 12'h02C;
  localparam logic [OffsetW-1:0] OffRxGapCount = 12'h030;
  localparam logic [OffsetW-1:0] OffRxSequence = 12'h034;
  localparam logic [OffsetW-1:0] OffRxVersionErrorCount = 12'h038;
  localparam logic [OffsetW-1:0] OffRxChannelDropCount = 12'h03C;
  localparam int CtrlEnable = 0;
  localparam int CtrlSoftReset = 1;
  localparam int ExpectValidBit = 16;

  // The receiver's channel record gives the number of entries it dropped
  localparam int ChannelDropW = $clog2(LINK_MAX_RESULTS + 1);
  localparam int ChannelDropLsb = 32;
  localparam int IncrementW = DropCountW > ChannelDropW ? DropCountW : ChannelDropW;

  typedef enum logic [2:0] {
    CntTxPacket,
    CntTxDrop,
    CntRxPacket,
    CntRxCrcError,
    CntRxFramingError,
    CntRxGap,
    CntRxVersionError,
    CntRxChannelDrop
  } counter_e;

  localparam int NumCounters = 8;
  localparam logic [NumCounters-1:0] RxCounters = 8'b1111_1100;

  logic [OffsetW-1:0] offset;
  logic write;
  assign offset = reg_req_i.addr[OffsetW-1:0];
  assign write  = reg_req_i.valid && reg_req_i.write;

  // Control registers
  logic [1:0] tx_ctrl_q;
  logic [1:0] tx_ctrl_d;

  // Export mask bits of absent channels are not kept, so they read as zero
  logic [N_CHANNELS-1:0] export_mask_q;
  logic [N_CHANNELS-1:0] export_mask_d;
  logic [1:0] rx_ctrl_q;
  logic [1:0] rx_ctrl_d;

  always_comb begin
    tx_ctrl_d = tx_ctrl_q;
    export_mask_d = export_mask_q;
    rx_ctrl_d = rx_ctrl_q;
    if (write && TX_PRESENT && offset == OffTxCtrl) begin
      tx_ctrl_d = reg_req_i.wdata[1:0];
    end
    if (write && TX_PRESENT && offset == OffTxExportMask) begin
      export_mask_d = reg_req_i.wdata[N_CHANNELS-1:0];
    end
    if (write && offset == OffRxCtrl) begin
      rx_ctrl_d = reg_req_i.wdata[1:0];
    end
  end

  // Count with saturation, a write clearing ahead of an increment
  logic [REG_DATA_W-1:0] counter_q[NumCounters];
  logic [REG_DATA_W-1:0] counter_d[NumCounters];
  logic [IncrementW-1:0] increment[NumCounters];
  logic rx_version_error;
  logic [ChannelDropW-1:0] rx_channel_drops;
  logic [OffsetW-1:0] counter_offset[NumCounters];
  logic [NumCounters-1:0] counter_present;

  // Take the version errors and channel drops from the receiver records
  assign rx_version_error = rx_error_i.valid && rx_error_i.cause == ERR_LINK_VERSION;
  assign rx_channel_drops = rx_channel_error_i.valid ?
      rx_channel_error_i.detail[ChannelDropLsb+:ChannelDropW] : '0;

  assign increment[CntTxPacket] = IncrementW'(tx_packet_i);
  assign increment[CntTxDrop] = IncrementW'(tx_drop_count_i);
  assign increment[CntRxPacket] = IncrementW'(rx_packet_i);
  assign increment[CntRxCrcError] = IncrementW'(rx_crc_error_i);
  assign increment[CntRxFramingError] = IncrementW'(rx_framing_error_i);
  assign increment[CntRxGap] = IncrementW'(rx_gap_i);
  assign increment[CntRxVersionError] = IncrementW'(rx_version_error);
  assign increment[CntRxChannelDrop] = IncrementW'(rx_channel_drops);

  assign counter_offset[CntTxPacket] = OffTxPacketCount;
  assign counter_offset[CntTxDrop] = OffTxDropCount;
  assign counter_offset[CntRxPacket] = OffRxPacketCount;
  assign counter_offset[CntRxCrcError] = OffRxCrcErrorCount;
  assign counter_offset[CntRxFramingError] = OffRxFramingErrorCount;
  assign counter_offset[CntRxGap] = OffRxGapCount;
  assign counter_offset[CntRxVersionError] = OffRxVersionErrorCount;
  assign counter_offset[CntRxChannelDrop] = OffRxChannelDropCount;

  assign counter_present = TX_PRESENT ? '1 : RxCounters;

  always_comb begin
    for (int n = 0; n < NumCounters; n++) begin
      logic [REG_DATA_W:0] sum;
      sum = {1'b0, counter_q[n]} + (REG_DATA_W + 1)'(increment[n]);
      counter_d[n] = sum[REG_DATA_W] ? '1 : sum[REG_DATA_W-1:0];
      if (write && offset == counter_offset[n]) begin
        counter_d[n] = '0;
      end
      if (!counter_present[n]) begin
        counter_d[n] = '0;
      end
    end
  end

  // Answer the access
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;

  always_comb begin
    rsp_d = '0;
    if (reg_req_i.valid) begin
      rsp_d.ack  = 1'b1;
      rsp_d.resp = RESP_OKAY;
      unique case (offset)
        OffTxCtrl: rsp_d.rdata[1:0] = tx_ctrl_q;
        OffTxExportMask: rsp_d.rdata[N_CHANNELS-1:0] = export_mask_q;
        OffTxPacketCount: rsp_d.rdata = counter_q[CntTxPacket];
        OffTxSequence: rsp_d.rdata[LINK_SEQ_W-1:0] = TX_PRESENT ? tx_sequence_i : '0;
        OffTxDropCount: rsp_d.rdata = counter_q[CntTxDrop];
        OffRxCtrl: rsp_d.rdata[1:0] = rx_ctrl_q;
        OffRxPacketCount: rsp_d.rdata = counter_q[CntRxPacket];
        OffRxCrcErrorCount: rsp_d.rdata = counter_q[CntRxCrcError];
        OffRxFramingErrorCount: rsp_d.rdata = counter_q[CntRxFramingError];
        OffRxGapCount: rsp_d.rdata = counter_q[CntRxGap];
        OffRxVersionErrorCount: rsp_d.rdata = counter_q[CntRxVersionError];
        OffRxChannelDropCount: rsp_d.rdata = counter_q[CntRxChannelDrop];
        OffRxSequence: begin
          rsp_d.rdata[ExpectValidBit] = rx_expect_valid_i;
          rsp_d.rdata[LINK_SEQ_W-1:0] = rx_expect_i;
        end
        default: rsp_d.resp = RESP_DECERR;
      endcase
      if (reg_req_i.write) begin
        rsp_d.rdata = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_ctrl_q <= '0;
      export_mask_q <= '0;
      rx_ctrl_q <= '0;
      counter_q <= '{default: '0};
      rsp_q <= '0;
    end else begin
      tx_ctrl_q <= tx_ctrl_d;
      export_mask_q <= export_mask_d;
      rx_ctrl_q <= rx_ctrl_d;
      counter_q <= counter_d;
      rsp_q <= rsp_d;
    end
  end

  assign reg_rsp_o = rsp_q;
  assign tx_enable_o = tx_ctrl_q[CtrlEnable];
  assign tx_soft_reset_o = tx_ctrl_q[CtrlSoftReset];
  assign tx_export_mask_o = export_mask_q;
  assign rx_enable_o = rx_ctrl_q[CtrlEnable];
  assign rx_soft_reset_o = rx_ctrl_q[CtrlSoftReset];

  logic unused_record_fields;
  assign unused_record_fields = ^{
    rx_error_i.source,
    rx_error_i.detail,
    rx_channel_error_i.source,
    rx_channel_error_i.cause,
    rx_channel_error_i.detail[ERROR_DETAIL_W-1:ChannelDropLsb+ChannelDropW],
    rx_channel_error_i.detail[ChannelDropLsb-1:0]
  };

  // One answer per request, and nothing behind an absent transmitter
  `KRK_ASSERT(ack_follows_request, reg_req_i.valid |=> reg_rsp_o.ack, clk_i, rst_ni)
  `KRK_ASSERT(ack_only_after_request, reg_rsp_o.ack |-> $past(reg_req_i.valid), clk_i, rst_ni)
  `KRK_ASSERT(absent_tx_idle, TX_PRESENT || (tx_ctrl_q == '0 && export_mask_q == '0), clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(request_valid_known, reg_req_i.valid, clk_i, rst_ni)

  // Records of the receiver's own sources only
  `KRK_ASSERT(rx_record_source, rx_error_i.valid |-> rx_error_i.source.unit == SRC_LINK_RX, clk_i,
              rst_ni)
  `KRK_ASSERT(
      channel_record_cause,
      rx_channel_error_i.valid |-> rx_channel_error_i.cause == ERR_LINK_CHANNEL && rx_channel_drops != '0,
      clk_i, rst_ni)

endmodule
