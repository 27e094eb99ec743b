// Record path and result DMA

`include "krk_assert.svh"

module krk_dma
  import krk_pkg::*;
#(
    parameter int NumChannels = N_CHANNELS,
    parameter int BufferDepth = 128,
    parameter int Watermark   = 96
) (
    input logic clk_i,
    input logic rst_ni,

    input  result_t                          local_i        [NumChannels],
    output record_credit_t [NumChannels-1:0] local_credit_o,
    input  result_t                          remote_i       [NumChannels],
    input  logic           [NumChannels-1:0] remote_enable_i,

    input logic          error_valid_i,
    input error_record_t error_record_i,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // AXI4 master, write channels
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

    output logic [N_IRQ_CAUSES-1:0] irq_set_o
);

  localparam int RingIndexW = 20;
  localparam int PageW = 12;
  localparam int BufferCountW = $clog2(BufferDepth + 1);
  localparam int DropW = $clog2(2 * NumChannels + 2);

  logic enable;
  logic soft_reset;
  logic setup;
  logic [DMA_ADDR_W-1:PageW] ring_base;
  logic [RingIndexW-1:0] ring_mask;
  logic [RingIndexW-1:0] tail;
  logic [RingIndexW-1:0] head;
  logic dma_error;
  logic error_set;
  logic engine_busy;
  logic path_busy;
  logic ring_drop;
  logic reset_done;
  logic notify;
  logic push_valid;
  logic [RECORD_W-1:0] push_record;
  logic [BufferCountW-1:0] buffer_count;
  logic [DropW-1:0] drop_count;
  logic [DropW-1:0] discard_count;

  krk_record_path #(
      .NumChannels(NumChannels),
      .BufferDepth(BufferDepth),
      .Watermark  (Watermark)
  ) u_record_path (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable),
      .soft_reset_i   (soft_reset),
      .local_i        (local_i),
      .local_credit_o (local_credit_o),
      .remote_i       (remote_i),
      .remote_enable_i(remote_enable_i),
      .error_valid_i  (error_valid_i),
      .error_record_i (error_record_i),
      .buffer_count_i (buffer_count),
      .push_valid_o   (push_valid),
      .push_record_o  (push_record),
      .drop_count_o   (drop_count),
      .discard_count_o(discard_count),
      .busy_o         (path_busy)
  );

  krk_dma_engine #(
      .BufferDepth(BufferDepth),
      .RingIndexW (RingIndexW),
      .DropW      (DropW)
  ) u_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable),
      .soft_reset_i     (soft_reset),
      .setup_i          (setup),
      .ring_base_i      (ring_base),
      .ring_mask_i      (ring_mask),
      .tail_i           (tail),
      .push_valid_i     (push_valid),
      .push_record_i    (push_record),
      .buffer_count_o   (buffer_count),
      .path_drop_count_i(drop_count),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .head_o           (head),
      .error_o          (dma_error),
      .error_set_o      (error_set),
      .busy_o           (engine_busy),
      .drop_o           (ring_drop),
      .reset_done_o     (reset_done)
  );

  krk_dma_regs #(
      .RingIndexW(RingIndexW),
      .DropW     (DropW)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .reg_req_i          (reg_req_i),
      .reg_rsp_o          (reg_rsp_o),
      .enable_o           (enable),
      .soft_reset_o       (soft_reset),
      .setup_o            (setup),
      .ring_base_o        (ring_base),
      .ring_mask_o        (ring_mask),
      .tail_o             (tail),
      .head_i             (head),
      .error_i            (dma_error),
      .busy_i             (engine_busy || path_busy),
      .reset_done_i       (reset_done),
      .ring_drop_i        (ring_drop),
      .discard_count_i    (discard_count),
      .record_drop_count_i(drop_count),
      .notify_o           (notify)
  );

  // Interrupt causes
  always_comb begin
    irq_set_o = '0;
    irq_set_o[IRQ_NOTIFY] = notify;
    irq_set_o[IRQ_DMA_ERROR] = error_set;
    irq_set_o[IRQ_RECORD_DROP] = drop_count != '0;
  end

  `KRK_ASSERT_KNOWN(irq_set_known, irq_set_o, clk_i, rst_ni)

endmodule
