// Sample ingress of one feedline

`include "krk_assert.svh"

module krk_ingress
  import krk_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic          [FEEDLINE_W-1:0] feedline_i,
    input  adc_word_t                      adc_i,
    output ingress_word_t                  ingress_o,
    input  reg_req_t                       reg_req_i,
    output reg_rsp_t                       reg_rsp_o,
    output error_event_t                   error_o,
    output logic                           irq_o
);

  localparam int RunWidth = 16;
  localparam int ShiftWidth = 5;
  localparam int DcWidth = 28;
  localparam int DcFraction = 16;
  localparam int CountWidth = 32;
  localparam int LaneSumWidth = SAMPLE_W + $clog2(N_LANES);
  localparam int LaneCountWidth = $clog2(N_LANES + 1);
  localparam int ErrorWidth = DcWidth + $clog2(N_LANES) + 1;
  localparam int LaneWidth = 3;
  localparam int DetailLaneLsb = 12;
  localparam int StrideWidth = $clog2(INGRESS_STRIDE);

  localparam logic [StrideWidth-1:0] OffsetDcCtrl = StrideWidth'('h000);
  localparam logic [StrideWidth-1:0] OffsetDcValue = StrideWidth'('h004);
  localparam logic [StrideWidth-1:0] OffsetFrozenRun = StrideWidth'('h008);
  localparam logic [StrideWidth-1:0] OffsetOverrangeCount = StrideWidth'('h010);
  localparam logic [StrideWidth-1:0] OffsetFullscaleCount = StrideWidth'('h014);
  localparam logic [StrideWidth-1:0] OffsetFrozenCount = StrideWidth'('h018);
  localparam logic [StrideWidth-1:0] OffsetInvalidCount = StrideWidth'('h01c);
  localparam logic [StrideWidth-1:0] OffsetFrozenLanes = StrideWidth'('h020);
  localparam int DcCtrlRunBit = 0;
  localparam int DcCtrlShiftLsb = 8;
  localparam logic [ShiftWidth-1:0] ShiftReset = ShiftWidth'(10);

  localparam logic signed [SAMPLE_W-1:0] CodeMin = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam logic signed [SAMPLE_W-1:0] CodeMax = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic [RunWidth-1:0] RunMax = '1;
  localparam logic [CountWidth-1:0] CountMax = '1;

  typedef enum logic [1:0] {
    COUNTER_OVERRANGE = 2'd0,
    COUNTER_FULLSCALE = 2'd1,
    COUNTER_FROZEN = 2'd2,
    COUNTER_INVALID = 2'd3
  } counter_e;

  localparam int NumCounters = 4;

  // Register the request
  reg_req_t request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
    end else begin
      request_q <= reg_req_i;
    end
  end

  logic in_window;
  logic [StrideWidth-1:0] offset;
  logic request_write;

  logic [REG_ADDR_W-StrideWidth-1:0] window_base;

  assign window_base = WIN_INGRESS[REG_ADDR_W-1:StrideWidth] + (REG_ADDR_W - StrideWidth)'(feedline_i);
  assign in_window = request_q.addr[REG_ADDR_W-1:StrideWidth] == window_base;
  assign offset = request_q.addr[StrideWidth-1:0];
  assign request_write = request_q.valid && request_q.write && in_window;

  // Control registers
  logic run_q;
  logic [ShiftWidth-1:0] shift_q;
  logic [RunWidth-1:0] frozen_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      shift_q <= ShiftReset;
      frozen_run_q <= '0;
    end else if (request_write) begin
      if (offset == OffsetDcCtrl) begin
        run_q   <= request_q.wdata[DcCtrlRunBit];
        shift_q <= request_q.wdata[DcCtrlShiftLsb+:ShiftWidth];
      end
      if (offset == OffsetFrozenRun) begin
        frozen_run_q <= request_q.wdata[RunWidth-1:0];
      end
    end
  end

  // Classify the samples in the port cycle, because the DC loop needs the
  // untainted lane sum one cycle after the samples arrive.
  logic [N_LANES-1:0][SAMPLE_W-1:0] last_code_q;
  logic [N_LANES-1:0][RunWidth-1:0] run_length_q;
  logic [N_LANES-1:0] lane_frozen_q;

  logic detector_on;
  logic [N_LANES-1:0] repeated;
  logic [N_LANES-1:0][RunWidth-1:0] run_step;
  logic [N_LANES-1:0][RunWidth-1:0] run_length_d;
  logic [N_LANES-1:0] frozen;
  logic [N_LANES-1:0] freeze_event;
  logic [N_LANES-1:0] fullscale;
  logic [N_LANES-1:0] taint;
  logic [N_LANES-1:0] usable;
  logic signed [LaneSumWidth-1:0] lane_sum;
  logic [LaneCountWidth-1:0] lane_count;

  assign detector_on = frozen_run_q != '0;

  always_comb begin
    lane_sum   = '0;
    lane_count = '0;
    for (int lane = 0; lane < N_LANES; lane++) begin
      repeated[lane] = run_length_q[lane] != '0 && adc_i.sample[lane] == last_code_q[lane];
      run_step[lane] = run_length_q[lane] == RunMax ? RunMax : run_length_q[lane] + 1'b1;
      run_length_d[lane] = repeated[lane] ? run_step[lane] : RunWidth'(1);
      frozen[lane] = detector_on && (repeated[lane] ? run_step[lane] >= frozen_run_q
                                                    : frozen_run_q == RunWidth'(1));
      freeze_event[lane] = adc_i.valid && frozen[lane] && !(repeated[lane] && lane_frozen_q[lane]);
      fullscale[lane] = adc_i.sample[lane] inside {CodeMin, CodeMax};
      taint[lane] = adc_i.valid && (adc_i.overrange[lane] || fullscale[lane] || frozen[lane]);
      usable[lane] = adc_i.valid && !taint[lane];
      if (usable[lane]) begin
        lane_sum   = lane_sum + LaneSumWidth'($signed(adc_i.sample[lane]));
        lane_count = lane_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_code_q   <= '0;
      run_length_q  <= '0;
      lane_frozen_q <= '0;
    end else if (adc_i.valid) begin
      last_code_q   <= adc_i.sample;
      run_length_q  <= run_length_d;
      lane_frozen_q <= frozen;
    end
  end

  // Hold the classified cycle. The invalid flag is kept apart from valid, so
  // that the reset state of this stage never counts as an invalid cycle.
  logic valid_q;
  logic invalid_q;
  logic [N_LANES-1:0] taint_q;
  logic [N_LANES-1:0] overrange_q;
  logic [N_LANES-1:0] fullscale_q;
  logic [N_LANES-1:0] freeze_event_q;
  logic [N_LANES-1:0][SAMPLE_W-1:0] sample_q;
  logic signed [LaneSumWidth-1:0] lane_sum_q;
  logic [LaneCountWidth-1:0] lane_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      invalid_q <= 1'b0;
      taint_q <= '0;
      overrange_q <= '0;
      fullscale_q <= '0;
      freeze_event_q <= '0;
      lane_count_q <= '0;
    end else begin
      valid_q <= adc_i.valid;
      invalid_q <= !adc_i.valid;
      taint_q <= taint;
      overrange_q <= adc_i.valid ? adc_i.overrange : '0;
      fullscale_q <= adc_i.valid ? fullscale : '0;
      freeze_event_q <= freeze_event;
      lane_count_q <= lane_count;
    end
  end

  always_ff @(posedge clk_i) begin
    sample_q   <= adc_i.sample;
    lane_sum_q <= lane_sum;
  end

  // Update the DC estimate
  logic signed [DcWidth-1:0] dc_q;
  logic signed [ErrorWidth-1:0] dc_error;
  logic signed [DcWidth-1:0] dc_step;
  logic signed [DcWidth-1:0] dc_d;
  logic dc_write;

  // Form count * dc from shifted copies, the loop has no room for a multiplier
  logic signed [ErrorWidth-1:0] dc_wide;
  logic signed [ErrorWidth-1:0] dc_times_count;

  assign dc_wide = ErrorWidth'(dc_q);
  assign dc_times_count = (lane_count_q[2] ? dc_wide <<< 2 : '0)
                        + (lane_count_q[1] ? dc_wide <<< 1 : '0)
                        + (lane_count_q[0] ? dc_wide : '0);
  assign dc_error = (ErrorWidth'(lane_sum_q) <<< DcFraction) - dc_times_count;
  assign dc_step = DcWidth'(dc_error >>> shift_q);
  assign dc_write = request_write && offset == OffsetDcValue;

  always_comb begin
    dc_d = dc_q;
    if (dc_write) begin
      dc_d = request_q.wdata[DcWidth-1:0];
    end else if (valid_q && run_q) begin
      dc_d = dc_q + dc_step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_q <= '0;
    end else begin
      dc_q <= dc_d;
    end
  end

  // Subtract the rounded estimate
  logic signed [INGRESS_W-1:0] dc_rounded;
  ingress_word_t ingress_d;

  assign dc_rounded = INGRESS_W'($signed(
      dc_q[DcWidth-1:DcFraction]
  )) + INGRESS_W'(dc_q[DcFraction-1]);

  always_comb begin
    ingress_d.valid = valid_q;
    ingress_d.taint = taint_q;
    for (int lane = 0; lane < N_LANES; lane++) begin
      ingress_d.sample[lane] = valid_q ? INGRESS_W'($signed(sample_q[lane])) - dc_rounded : '0;
    end
  end

  logic ingress_valid_q;
  logic [N_LANES-1:0] ingress_taint_q;
  logic [N_LANES-1:0][INGRESS_W-1:0] ingress_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingress_valid_q <= 1'b0;
      ingress_taint_q <= '0;
    end else begin
      ingress_valid_q <= ingress_d.valid;
      ingress_taint_q <= ingress_d.taint;
    end
  end

  always_ff @(posedge clk_i) begin
    ingress_sample_q <= ingress_d.sample;
  end

  assign ingress_o.valid  = ingress_valid_q;
  assign ingress_o.taint  = ingress_taint_q;
  assign ingress_o.sample = ingress_sample_q;

  // Count errors, a clear beats an increment
  logic [NumCounters-1:0][CountWidth-1:0] count_q;
  logic [NumCounters-1:0][LaneCountWidth-1:0] increment;
  logic [NumCounters-1:0] clear;

  always_comb begin
    increment[COUNTER_OVERRANGE] = LaneCountWidth'($countones(overrange_q));
    increment[COUNTER_FULLSCALE] = LaneCountWidth'($countones(fullscale_q));
    increment[COUNTER_FROZEN] = LaneCountWidth'($countones(freeze_event_q));
    increment[COUNTER_INVALID] = LaneCountWidth'(invalid_q);
    clear[COUNTER_OVERRANGE] = request_write && offset == OffsetOverrangeCount;
    clear[COUNTER_FULLSCALE] = request_write && offset == OffsetFullscaleCount;
    clear[COUNTER_FROZEN] = request_write && offset == OffsetFrozenCount;
    clear[COUNTER_INVALID] = request_write && offset == OffsetInvalidCount;
  end

  for (genvar counter = 0; counter < NumCounters; counter++) begin : g_counter
    logic [CountWidth:0] sum;

    assign sum = {1'b0, count_q[counter]} + (CountWidth + 1)'(increment[counter]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[counter] <= '0;
      end else if (clear[counter]) begin
        count_q[counter] <= '0;
      end else begin
        count_q[counter] <= sum[CountWidth] ? CountMax : sum[CountWidth-1:0];
      end
    end
  end

  // Report frozen lanes one per cycle in round-robin order, starting after
  // the lane reported last, so that every waiting record leaves within
  // N_LANES cycles. A lane that is not served waits with its code.
  logic [LaneWidth-1:0] event_lane;
  logic [N_LANES-1:0] report_pending;
  logic [N_LANES-1:0] report_pending_d;
  logic [N_LANES-1:0] report_pending_q;
  logic [N_LANES-1:0] report_grant;
  logic [N_LANES-1:0] report_above;
  logic [N_LANES-1:0] report_above_q;
  logic [SAMPLE_W-1:0] report_code_q[N_LANES];
  logic [SAMPLE_W-1:0] event_code;
  error_event_t error_d;
  error_event_t error_q;
  logic irq_q;

  assign report_pending = report_pending_q | freeze_event_q;

  krk_rr_pick #(
      .WIDTH(N_LANES)
  ) u_report_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(report_pending),
      .above_i  (report_above_q),
      .grant_o  (report_grant),
      .above_o  (report_above)
  );

  always_comb begin
    event_lane = '0;
    for (int lane = 0; lane < N_LANES; lane++) begin
      if (report_grant[lane]) begin
        event_lane = LaneWidth'(lane);
      end
    end
    event_code = freeze_event_q[event_lane] ? sample_q[event_lane] : report_code_q[event_lane];
    report_pending_d = report_pending & ~report_grant;

    error_d.valid = |report_pending;
    error_d.source = '{unit: SRC_INGRESS, index: FORMAT_INDEX_W'(feedline_i)};
    error_d.cause = ERR_FROZEN_LANE;
    error_d.detail = '0;
    error_d.detail[DetailLaneLsb+:LaneWidth] = event_lane;
    error_d.detail[SAMPLE_W-1:0] = event_code;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_pending_q <= '0;
      report_above_q <= '0;
      error_q <= '0;
      irq_q <= 1'b0;
    end else begin
      report_pending_q <= report_pending_d;
      if (report_pending != '0) begin
        report_above_q <= report_above;
      end
      error_q <= error_d;
      irq_q   <= |report_pending;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      if (freeze_event_q[lane]) begin
        report_code_q[lane] <= sample_q[lane];
      end
    end
  end

  assign error_o = error_q;
  assign irq_o   = irq_q;

  // Answer the request
  logic [REG_DATA_W-1:0] read_data;
  logic offset_mapped;
  reg_rsp_t response_q;

  always_comb begin
    offset_mapped = 1'b1;
    read_data = '0;
    unique case (offset)
      OffsetDcCtrl: begin
        read_data[DcCtrlRunBit] = run_q;
        read_data[DcCtrlShiftLsb+:ShiftWidth] = shift_q;
      end
      OffsetDcValue: read_data = REG_DATA_W'(dc_q);
      OffsetFrozenRun: read_data = REG_DATA_W'(frozen_run_q);
      OffsetOverrangeCount: read_data = count_q[COUNTER_OVERRANGE];
      OffsetFullscaleCount: read_data = count_q[COUNTER_FULLSCALE];
      OffsetFrozenCount: read_data = count_q[COUNTER_FROZEN];
      OffsetInvalidCount: read_data = count_q[COUNTER_INVALID];
      OffsetFrozenLanes: read_data = REG_DATA_W'(lane_frozen_q);
      default: offset_mapped = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q <= '0;
    end else begin
      response_q.ack   <= request_q.valid;
      response_q.resp  <= in_window && offset_mapped ? RESP_OKAY : RESP_DECERR;
      response_q.rdata <= request_q.valid && !request_q.write && in_window ? read_data : '0;
    end
  end

  assign reg_rsp_o = response_q;

  `KRK_ASSERT_KNOWN(feedline_known, feedline_i, clk_i, rst_ni)
  `KRK_ASSERT_INIT(stride_power_of_two, INGRESS_STRIDE == 2 ** StrideWidth)
  `KRK_ASSERT_INIT(lane_count_three_bits, LaneCountWidth == 3)
  `KRK_ASSERT_KNOWN(adc_valid_known, adc_i.valid, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(request_valid_known, reg_req_i.valid, clk_i, rst_ni)
  `KRK_ASSERT(ack_two_cycles_after_request, reg_req_i.valid |-> ##2 reg_rsp_o.ack, clk_i, rst_ni)
  `KRK_ASSERT(ack_only_for_request, reg_rsp_o.ack |-> $past(reg_req_i.valid, 2), clk_i, rst_ni)
  `KRK_ASSERT(error_raises_irq, error_o.valid == irq_o, clk_i, rst_ni)
  `KRK_ASSERT(valid_after_two, $past(rst_ni, 2) |-> ingress_o.valid == $past(adc_i.valid, 2),
              clk_i, rst_ni)
  `KRK_ASSERT(invalid_is_clean, !ingress_o.valid |-> ingress_o.taint == '0, clk_i, rst_ni)
  `KRK_ASSERT(frozen_only_when_enabled, frozen_run_q == '0 |-> !(|freeze_event), clk_i, rst_ni)

endmodule
