// Global registers

`include "krk_assert.svh"

module krk_global_regs
  import krk_pkg::*;
#(
    parameter bit FULL_BUILD   = 1'b1,
    parameter int DROP_COUNT_W = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    input  timestamp_t                       now_i,
    input  logic          [N_IRQ_CAUSES-1:0] irq_set_i,
    input  logic          [N_SEQUENCERS-1:0] seq_done_i,
    input  logic          [N_SEQUENCERS-1:0] seq_halt_i,
    input  logic                             record_valid_i,
    input  error_record_t                    record_i,
    input  logic          [DROP_COUNT_W-1:0] record_drop_i,
    output logic          [N_SEQUENCERS-1:0] start_o,
    output logic                             irq_o
);

  localparam int OffsetWidth = 12;
  localparam int CountWidth = 32;
  localparam int HoldWidth = RECORD_W - REG_DATA_W;

  localparam int VersionFieldWidth = 8;
  localparam int VersionFieldLimit = 2 ** VersionFieldWidth;
  localparam int FeedlinesPresent = FULL_BUILD ? N_FEEDLINES : 0;
  localparam bit VersionFieldsFit = FORMAT_VERSION < VersionFieldLimit &&
      N_SEQUENCERS < VersionFieldLimit && N_CHANNELS < VersionFieldLimit;

  localparam logic [REG_DATA_W-1:0] IdValue = 32'h4B52_4B31;
  localparam logic [REG_DATA_W-1:0] VersionValue = {
    VersionFieldWidth'(FORMAT_VERSION),
    VersionFieldWidth'(N_SEQUENCERS),
    VersionFieldWidth'(N_CHANNELS),
    VersionFieldWidth'(FeedlinesPresent)
  };
  localparam logic [CountWidth-1:0] CountMax = '1;

  // Register offsets
  localparam logic [OffsetWidth-1:0] OffId = 12'h000;
  localparam logic [OffsetWidth-1:0] OffVersion = 12'h004;
  localparam logic [OffsetWidth-1:0] OffBuild = 12'h008;
  localparam logic [OffsetWidth-1:0] OffScratch = 12'h00C;
  localparam logic [OffsetWidth-1:0] OffIrqStatus = 12'h010;
  localparam logic [OffsetWidth-1:0] OffIrqEnable = 12'h014;
  localparam logic [OffsetWidth-1:0] OffStartTimeLo = 12'h020;
  localparam logic [OffsetWidth-1:0] OffStartTimeHi = 12'h024;
  localparam logic [OffsetWidth-1:0] OffStartMask = 12'h028;
  localparam logic [OffsetWidth-1:0] OffSeqDoneStatus = 12'h030;
  localparam logic [OffsetWidth-1:0] OffSeqHaltStatus = 12'h034;
  localparam logic [OffsetWidth-1:0] OffErrorCount = 12'h040;
  localparam logic [OffsetWidth-1:0] OffErrorDropCount = 12'h044;
  localparam logic [OffsetWidth-1:0] OffLastError0 = 12'h050;
  localparam logic [OffsetWidth-1:0] OffLastError1 = 12'h054;
  localparam logic [OffsetWidth-1:0] OffLastError2 = 12'h058;
  localparam logic [OffsetWidth-1:0] OffLastError3 = 12'h05C;

  // Check that every size fits its field
  `KRK_ASSERT_INIT(sequencers_fit_masks,
                   N_SEQUENCERS <= FORMAT_MASK_W && FORMAT_MASK_W <= REG_DATA_W)
  `KRK_ASSERT_INIT(sizes_fit_version, VersionFieldsFit)

  logic [REG_DATA_W-1:0] scratch_q;
  logic [REG_DATA_W-1:0] scratch_d;
  logic [N_IRQ_CAUSES-1:0] irq_status_q;
  logic [N_IRQ_CAUSES-1:0] irq_status_d;
  logic [N_IRQ_CAUSES-1:0] irq_enable_q;
  logic [N_IRQ_CAUSES-1:0] irq_enable_d;
  logic irq_q;
  timestamp_t start_time_q;
  timestamp_t start_time_d;
  logic [N_SEQUENCERS-1:0] start_armed_q;
  logic [N_SEQUENCERS-1:0] start_armed_d;
  logic [N_SEQUENCERS-1:0] seq_done_status_q;
  logic [N_SEQUENCERS-1:0] seq_done_status_d;
  logic [N_SEQUENCERS-1:0] seq_halt_status_q;
  logic [N_SEQUENCERS-1:0] seq_halt_status_d;
  logic [CountWidth-1:0] error_count_q;
  logic [CountWidth-1:0] error_count_d;
  logic [CountWidth-1:0] drop_count_q;
  logic [CountWidth-1:0] drop_count_d;
  error_record_t last_error_q;
  error_record_t last_error_d;
  logic [HoldWidth-1:0] last_error_hold_q;
  logic [HoldWidth-1:0] last_error_hold_d;

  logic ack_q;
  bus_resp_e resp_q;
  bus_resp_e resp_d;
  logic [REG_DATA_W-1:0] rdata_q;
  logic [REG_DATA_W-1:0] rdata_d;

  logic [OffsetWidth-1:0] offset;
  logic write;
  logic read;
  logic [REG_DATA_W-1:0] wdata;
  logic start_reached;
  logic [N_IRQ_CAUSES-1:0] irq_set;
  logic [CountWidth:0] drop_sum;

  assign offset = reg_req_i.addr[OffsetWidth-1:0];
  assign write = reg_req_i.valid && reg_req_i.write;
  assign read = reg_req_i.valid && !reg_req_i.write;
  assign wdata = reg_req_i.wdata;

  // Start every armed sequencer once the timestamp reaches the start time
  assign start_reached = now_i >= start_time_q;
  assign start_o = start_reached ? start_armed_q : '0;

  // Gather the interrupt causes of this cycle
  always_comb begin
    irq_set = irq_set_i;
    irq_set[IRQ_SEQ_DONE] = irq_set_i[IRQ_SEQ_DONE] || seq_done_i != '0;
    irq_set[IRQ_SEQ_HALT] = irq_set_i[IRQ_SEQ_HALT] || seq_halt_i != '0;
    irq_set[IRQ_RECORD_DROP] = irq_set_i[IRQ_RECORD_DROP] || record_drop_i != '0;
  end

  assign drop_sum = {1'b0, drop_count_q} + (CountWidth + 1)'(record_drop_i);

  // Register writes and hardware updates, a new cause wins over a clear
  always_comb begin
    scratch_d = scratch_q;
    irq_enable_d = irq_enable_q;
    start_time_d = start_time_q;
    start_armed_d = start_reached ? '0 : start_armed_q;
    irq_status_d = irq_status_q;
    seq_done_status_d = seq_done_status_q;
    seq_halt_status_d = seq_halt_status_q;
    error_count_d = error_count_q;
    drop_count_d = drop_count_q;

    if (record_valid_i && error_count_q != CountMax) begin
      error_count_d = error_count_q + 1'b1;
    end
    if (record_drop_i != '0) begin
      drop_count_d = drop_sum[CountWidth] ? CountMax : drop_sum[CountWidth-1:0];
    end

    if (write) begin
      case (offset)
        OffScratch: scratch_d = wdata;
        OffIrqStatus: irq_status_d = irq_status_q & ~wdata[N_IRQ_CAUSES-1:0];
        OffIrqEnable: irq_enable_d = wdata[N_IRQ_CAUSES-1:0];
        OffStartTimeLo: start_time_d[31:0] = wdata;
        OffStartTimeHi: start_time_d[63:32] = wdata;
        OffStartMask: start_armed_d = wdata[N_SEQUENCERS-1:0];
        OffSeqDoneStatus: seq_done_status_d = seq_done_status_q & ~wdata[N_SEQUENCERS-1:0];
        OffSeqHaltStatus: seq_halt_status_d = seq_halt_status_q & ~wdata[N_SEQUENCERS-1:0];
        OffErrorCount: error_count_d = '0;
        OffErrorDropCount: drop_count_d = '0;
        default: ;
      endcase
    end

    irq_status_d = irq_status_d | irq_set;
    seq_done_status_d = seq_done_status_d | seq_done_i;
    seq_halt_status_d = seq_halt_status_d | seq_halt_i;
  end

  // Keep the latest error record and hold it for a coherent read
  assign last_error_d = record_valid_i ? record_i : last_error_q;
  assign last_error_hold_d = read && offset == OffLastError0 ? last_error_q[RECORD_W-1:REG_DATA_W]
                                                             : last_error_hold_q;

  // Read data and response
  always_comb begin
    rdata_d = '0;
    resp_d  = RESP_OKAY;
    case (offset)
      OffId: rdata_d = IdValue;
      OffVersion: rdata_d = VersionValue;
      OffBuild: rdata_d[0] = FULL_BUILD;
      OffScratch: rdata_d = scratch_q;
      OffIrqStatus: rdata_d[N_IRQ_CAUSES-1:0] = irq_status_q;
      OffIrqEnable: rdata_d[N_IRQ_CAUSES-1:0] = irq_enable_q;
      OffStartTimeLo: rdata_d = start_time_q[31:0];
      OffStartTimeHi: rdata_d = start_time_q[63:32];
      OffStartMask: rdata_d = '0;
      OffSeqDoneStatus: rdata_d[N_SEQUENCERS-1:0] = seq_done_status_q;
      OffSeqHaltStatus: rdata_d[N_SEQUENCERS-1:0] = seq_halt_status_q;
      OffErrorCount: rdata_d = error_count_q;
      OffErrorDropCount: rdata_d = drop_count_q;
      OffLastError0: rdata_d = last_error_q[REG_DATA_W-1:0];
      OffLastError1: rdata_d = last_error_hold_q[REG_DATA_W-1:0];
      OffLastError2: rdata_d = last_error_hold_q[2*REG_DATA_W-1:REG_DATA_W];
      OffLastError3: rdata_d = last_error_hold_q[3*REG_DATA_W-1:2*REG_DATA_W];
      default: resp_d = RESP_DECERR;
    endcase
    if (reg_req_i.write) begin
      rdata_d = '0;
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      start_time_q <= '0;
      start_armed_q <= '0;
      seq_done_status_q <= '0;
      seq_halt_status_q <= '0;
      error_count_q <= '0;
      drop_count_q <= '0;
      last_error_q <= '0;
      last_error_hold_q <= '0;
      ack_q <= 1'b0;
    end else begin
      scratch_q <= scratch_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= (irq_status_d & irq_enable_d) != '0;
      start_time_q <= start_time_d;
      start_armed_q <= start_armed_d;
      seq_done_status_q <= seq_done_status_d;
      seq_halt_status_q <= seq_halt_status_d;
      error_count_q <= error_count_d;
      drop_count_q <= drop_count_d;
      last_error_q <= last_error_d;
      last_error_hold_q <= last_error_hold_d;
      ack_q <= reg_req_i.valid;
    end
  end

  // Response data
  always_ff @(posedge clk_i) begin
    if (reg_req_i.valid) begin
      resp_q  <= resp_d;
      rdata_q <= rdata_d;
    end
  end

  assign reg_rsp_o.ack = ack_q;
  assign reg_rsp_o.resp = ack_q ? resp_q : RESP_OKAY;
  assign reg_rsp_o.rdata = ack_q ? rdata_q : '0;
  assign irq_o = irq_q;

  // Interface and invariant checks
  logic status_read;
  logic absent_clear;

  assign status_read  = offset == OffSeqDoneStatus || offset == OffSeqHaltStatus;
  assign absent_clear = (reg_rsp_o.rdata & ABSENT_SEQUENCERS) == '0;

  `KRK_ASSERT(ack_follows_request, reg_req_i.valid |=> reg_rsp_o.ack, clk_i, rst_ni)
  `KRK_ASSERT(ack_only_after_request, reg_rsp_o.ack |-> $past(reg_req_i.valid), clk_i, rst_ni)
  `KRK_ASSERT(irq_matches_status, irq_o == ((irq_status_q & irq_enable_q) != '0), clk_i, rst_ni)
  `KRK_ASSERT(start_once, start_o != '0 |=> (start_armed_q & $past(start_o)) == '0 || $past(write),
              clk_i, rst_ni)
  `KRK_ASSERT(cause_set, 1'b1 |=> (irq_status_q & $past(irq_set)) == $past(irq_set), clk_i, rst_ni)
  `KRK_ASSERT(absent_sequencers_read_zero, reg_rsp_o.ack && $past(status_read) |-> absent_clear,
              clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(start_known, start_o, clk_i, rst_ni)
  `KRK_COVER(clear_meets_cause,
             write && offset == OffIrqStatus && (wdata[N_IRQ_CAUSES-1:0] & irq_set) != '0, clk_i,
             rst_ni)

endmodule
