// Result DMA register window and notification

`include "krk_assert.svh"

module krk_dma_regs
  import krk_pkg::*;
#(
    parameter int RingIndexW = 20,
    parameter int DropW = 6,
    localparam int PageW = 12
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    output logic                      enable_o,
    output logic                      soft_reset_o,
    output logic                      setup_o,
    output logic [DMA_ADDR_W-1:PageW] ring_base_o,
    output logic [    RingIndexW-1:0] ring_mask_o,
    output logic [    RingIndexW-1:0] tail_o,

    input logic [RingIndexW-1:0] head_i,
    input logic                  error_i,
    input logic                  busy_i,
    input logic                  reset_done_i,
    input logic                  ring_drop_i,
    input logic [     DropW-1:0] discard_count_i,
    input logic [     DropW-1:0] record_drop_count_i,

    output logic notify_o
);

  localparam int OffsetW = 12;
  localparam int MinRingSize = 16;
  localparam logic [OffsetW-1:0] OffCtrl = 12'h000;
  localparam logic [OffsetW-1:0] OffStatus = 12'h004;
  localparam logic [OffsetW-1:0] OffBaseLo = 12'h008;
  localparam logic [OffsetW-1:0] OffBaseHi = 12'h00C;
  localparam logic [OffsetW-1:0] OffRingSize = 12'h010;
  localparam logic [OffsetW-1:0] OffHead = 12'h014;
  localparam logic [OffsetW-1:0] OffTail = 12'h018;
  localparam logic [OffsetW-1:0] OffDropCount = 12'h01C;
  localparam logic [OffsetW-1:0] OffCoalesceCount = 12'h020;
  localparam logic [OffsetW-1:0] OffCoalesceTimer = 12'h024;
  localparam logic [OffsetW-1:0] OffNotifyArm = 12'h028;
  localparam logic [OffsetW-1:0] OffPending = 12'h02C;
  localparam logic [OffsetW-1:0] OffRecordDropCount = 12'h030;
  localparam logic [REG_DATA_W-1:0] CountMax = '1;

  typedef logic [RingIndexW-1:0] index_t;

  logic [OffsetW-1:0] offset;
  logic write;
  logic [REG_DATA_W-1:0] wdata;

  assign offset = reg_req_i.addr[OffsetW-1:0];
  assign write  = reg_req_i.valid && reg_req_i.write;
  assign wdata  = reg_req_i.wdata;

  // Registers
  logic enable_q;
  logic soft_reset_q;
  logic [DMA_ADDR_W-1:PageW] ring_base_q;
  index_t ring_mask_q;
  index_t tail_q;
  logic [REG_DATA_W-1:0] drop_count_q;
  logic [REG_DATA_W-1:0] record_drop_count_q;
  logic [REG_DATA_W-1:0] coalesce_count_q;
  logic [REG_DATA_W-1:0] coalesce_timer_q;
  logic armed_q;
  logic [REG_DATA_W-1:0] waited_q;
  logic notify_q;
  logic setup_q;
  reg_rsp_t rsp_q;

  logic enable_d;
  logic soft_reset_d;
  logic [DMA_ADDR_W-1:PageW] ring_base_d;
  index_t ring_mask_d;
  index_t tail_d;
  logic [REG_DATA_W-1:0] drop_count_d;
  logic [REG_DATA_W-1:0] record_drop_count_d;
  logic [REG_DATA_W-1:0] coalesce_count_d;
  logic [REG_DATA_W-1:0] coalesce_timer_d;
  logic armed_d;
  logic [REG_DATA_W-1:0] waited_d;
  logic notify_d;
  logic setup_d;
  reg_rsp_t rsp_d;

  // Records written and not consumed
  index_t pending;
  assign pending = (head_i - tail_q) & ring_mask_q;

  // Checks of ring writes
  logic   ring_locked;
  logic   size_legal;
  index_t tail_step;
  logic   tail_legal;

  assign ring_locked = enable_q || soft_reset_q || busy_i;
  assign size_legal = wdata >= REG_DATA_W'(MinRingSize) && wdata <= REG_DATA_W'(2 ** RingIndexW) &&
      (wdata & (wdata - 1'b1)) == '0;
  assign tail_step = (index_t'(wdata) - tail_q) & ring_mask_q;
  assign tail_legal = (wdata & ~REG_DATA_W'(ring_mask_q)) == '0 && tail_step <= pending;

  // Saturating counter with the host clear winning
  function automatic logic [REG_DATA_W-1:0] count_up(logic [REG_DATA_W-1:0] count,
                                                     logic [DropW:0] increment, logic clear);
    logic [REG_DATA_W:0] sum;
    sum = {1'b0, count} + (REG_DATA_W + 1)'(increment);
    if (clear) begin
      return '0;
    end
    return sum[REG_DATA_W] ? CountMax : sum[REG_DATA_W-1:0];
  endfunction

  // Register access
  logic arm_write;

  always_comb begin
    enable_d = enable_q;
    soft_reset_d = soft_reset_q;
    ring_base_d = ring_base_q;
    ring_mask_d = ring_mask_q;
    tail_d = tail_q;
    coalesce_count_d = coalesce_count_q;
    coalesce_timer_d = coalesce_timer_q;
    setup_d = 1'b0;
    arm_write = 1'b0;
    rsp_d = '0;

    if (reg_req_i.valid) begin
      rsp_d.ack  = 1'b1;
      rsp_d.resp = RESP_OKAY;
      case (offset)
        OffCtrl: begin
          if (write) begin
            enable_d = wdata[0];
            soft_reset_d = wdata[1];
          end
          rsp_d.rdata[1:0] = {soft_reset_q, enable_q};
        end
        OffStatus: rsp_d.rdata[2:0] = {armed_q, busy_i, error_i};
        OffBaseLo: begin
          if (write && ring_locked) begin
            rsp_d.resp = RESP_SLVERR;
          end else if (write) begin
            ring_base_d[REG_DATA_W-1:PageW] = wdata[REG_DATA_W-1:PageW];
            setup_d = 1'b1;
          end
          rsp_d.rdata[REG_DATA_W-1:PageW] = ring_base_q[REG_DATA_W-1:PageW];
        end
        OffBaseHi: begin
          if (write && ring_locked) begin
            rsp_d.resp = RESP_SLVERR;
          end else if (write) begin
            ring_base_d[DMA_ADDR_W-1:REG_DATA_W] = wdata;
            setup_d = 1'b1;
          end
          rsp_d.rdata = ring_base_q[DMA_ADDR_W-1:REG_DATA_W];
        end
        OffRingSize: begin
          if (write && (ring_locked || !size_legal)) begin
            rsp_d.resp = RESP_SLVERR;
          end else if (write) begin
            ring_mask_d = index_t'(wdata - 1'b1);
            setup_d = 1'b1;
          end
          rsp_d.rdata = REG_DATA_W'(ring_mask_q) + 1'b1;
        end
        OffHead: rsp_d.rdata = REG_DATA_W'(head_i);
        OffTail: begin
          if (write && !tail_legal) begin
            rsp_d.resp = RESP_SLVERR;
          end else if (write) begin
            tail_d = index_t'(wdata);
          end
          rsp_d.rdata = REG_DATA_W'(tail_q);
        end
        OffDropCount: rsp_d.rdata = drop_count_q;
        OffCoalesceCount: begin
          if (write) begin
            coalesce_count_d = wdata;
          end
          rsp_d.rdata = coalesce_count_q;
        end
        OffCoalesceTimer: begin
          if (write) begin
            coalesce_timer_d = wdata;
          end
          rsp_d.rdata = coalesce_timer_q;
        end
        OffNotifyArm: arm_write = write && wdata[0];
        OffPending: rsp_d.rdata = REG_DATA_W'(pending);
        OffRecordDropCount: rsp_d.rdata = record_drop_count_q;
        default: rsp_d.resp = RESP_DECERR;
      endcase
      if (reg_req_i.write) begin
        rsp_d.rdata = '0;
      end
    end

    // A new ring starts empty
    if (setup_d) begin
      tail_d = '0;
    end
    if (reset_done_i) begin
      tail_d = '0;
    end
  end

  // Drop counters
  assign drop_count_d = count_up(
      drop_count_q,
      (DropW + 1)'(ring_drop_i) + (DropW + 1)'(discard_count_i),
      write && offset == OffDropCount
  );
  assign record_drop_count_d = count_up(
      record_drop_count_q, (DropW + 1)'(record_drop_count_i), write && offset == OffRecordDropCount
  );

  // Notification: time the oldest pending record, fire when armed
  logic fire;

  assign fire = armed_q && pending != '0 &&
      (REG_DATA_W'(pending) >= coalesce_count_q || waited_q >= coalesce_timer_q);

  always_comb begin
    waited_d = pending == '0 ? '0 : waited_q + REG_DATA_W'(waited_q != CountMax);
    armed_d  = armed_q && !fire;
    notify_d = fire;

    // An arm with records already pending fires at once
    if (arm_write) begin
      if (pending != '0) begin
        notify_d = 1'b1;
        armed_d  = 1'b0;
      end else begin
        armed_d = 1'b1;
      end
    end

    if (reset_done_i) begin
      armed_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      soft_reset_q <= 1'b0;
      ring_base_q <= '0;
      ring_mask_q <= index_t'(MinRingSize - 1);
      tail_q <= '0;
      drop_count_q <= '0;
      record_drop_count_q <= '0;
      coalesce_count_q <= '0;
      coalesce_timer_q <= '0;
      armed_q <= 1'b0;
      waited_q <= '0;
      notify_q <= 1'b0;
      setup_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      enable_q <= enable_d;
      soft_reset_q <= soft_reset_d;
      ring_base_q <= ring_base_d;
      ring_mask_q <= ring_mask_d;
      tail_q <= tail_d;
      drop_count_q <= drop_count_d;
      record_drop_count_q <= record_drop_count_d;
      coalesce_count_q <= coalesce_count_d;
      coalesce_timer_q <= coalesce_timer_d;
      armed_q <= armed_d;
      waited_q <= waited_d;
      notify_q <= notify_d;
      setup_q <= setup_d;
      rsp_q <= rsp_d;
    end
  end

  assign reg_rsp_o = rsp_q;
  assign enable_o = enable_q;
  assign soft_reset_o = soft_reset_q;
  assign setup_o = setup_q;
  assign ring_base_o = ring_base_q;
  assign ring_mask_o = ring_mask_q;
  assign tail_o = tail_q;
  assign notify_o = notify_q;

  // One answer per request
  `KRK_ASSERT(ack_follows_request, reg_req_i.valid |=> reg_rsp_o.ack, clk_i, rst_ni)
  `KRK_ASSERT(ack_only_after_request, reg_rsp_o.ack |-> $past(reg_req_i.valid), clk_i, rst_ni)
  `KRK_ASSERT(
      ring_mask_legal,
      ((ring_mask_q + 1'b1) & ring_mask_q) == '0 && ring_mask_q >= index_t'(MinRingSize - 1),
      clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(request_valid_known, reg_req_i.valid, clk_i, rst_ni)
  `KRK_COVER(arm_with_pending, arm_write && pending != '0, clk_i, rst_ni)

endmodule
