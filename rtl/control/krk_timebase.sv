// Timestamp and sync

`include "krk_assert.svh"

module krk_timebase
  import krk_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         sync_i,
    input  reg_req_t     reg_req_i,
    output reg_rsp_t     reg_rsp_o,
    output time_info_t   time_o,
    output deadline_t    time_next_o,
    output time_info_t   time_d_o,
    output error_event_t error_o,
    output logic         irq_sync_alarm_o
);

  localparam int WidthW = 8;
  localparam int PeriodW = 32;
  localparam int CounterW = REG_DATA_W;
  localparam int OffsetW = 12;
  localparam logic [WidthW-1:0] WidthReset = 8'd4;

  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [CounterW-1:0] counter_t;

  localparam offset_t OffTimeLo = 12'h000;
  localparam offset_t OffTimeHi = 12'h004;
  localparam offset_t OffLoadLo = 12'h008;
  localparam offset_t OffLoadHi = 12'h00c;
  localparam offset_t OffCtrl = 12'h010;
  localparam offset_t OffSyncWidth = 12'h014;
  localparam offset_t OffSyncPeriod = 12'h018;
  localparam offset_t OffStatus = 12'h01c;
  localparam offset_t OffEpoch = 12'h020;
  localparam offset_t OffGlitchCount = 12'h024;
  localparam offset_t OffAlarmCount = 12'h028;
  localparam offset_t OffMissingCount = 12'h02c;
  localparam offset_t OffSyncCount = 12'h030;
  localparam offset_t OffExpectedLo = 12'h034;
  localparam offset_t OffExpectedHi = 12'h038;

  localparam int CtrlLoadNow = 0;
  localparam int CtrlSyncArm = 1;
  localparam int CtrlRealign = 2;
  localparam int StatusAligned = 0;
  localparam int StatusAlarm = 1;
  localparam int StatusArmed = 2;

  function automatic counter_t count_up(counter_t value, logic clear, logic increment);
    if (clear) begin
      return '0;
    end
    if (increment && value != '1) begin
      return value + 1'b1;
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  reg_req_t req_q;
  reg_rsp_t rsp_q;
  reg_rsp_t rsp_d;
  timestamp_t load_value_q;
  timestamp_t load_value_d;
  logic arm_q;
  logic arm_d;
  logic realign_q;
  logic realign_d;
  logic [WidthW-1:0] sync_width_q;
  logic [WidthW-1:0] sync_width_d;
  logic [PeriodW-1:0] sync_period_q;
  logic [PeriodW-1:0] sync_period_d;
  logic aligned_q;
  logic aligned_d;
  logic alarm_q;
  logic alarm_d;
  epoch_t epoch_q;
  counter_t glitch_count_q;
  counter_t alarm_count_q;
  counter_t missing_count_q;
  counter_t sync_count_q;
  logic [REG_DATA_W-1:0] time_hi_q;
  logic [REG_DATA_W-1:0] time_hi_d;

  timestamp_t now_q;
  timestamp_t now_d;
  timestamp_t plus_one_q;
  timestamp_t previous_q;
  logic load_q;
  logic load_d;
  timestamp_t expected_q;
  timestamp_t expected_d;
  timestamp_t missing_at_q;
  timestamp_t missing_at_d;
  timestamp_t realign_value_d;
  timestamp_t align_value_d;
  logic match_now_q;
  logic match_now_d;
  logic match_edge_q;
  logic match_edge_d;
  logic load_now_q;
  logic load_now_d;
  logic sync_load_q;
  logic sync_load_d;
  timestamp_t sync_value_q;
  timestamp_t sync_value_d;

  logic sync_q;
  logic [WidthW-1:0] high_count_q;
  logic [WidthW-1:0] high_count_d;
  timestamp_t edge_q;
  timestamp_t edge_d;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------

  offset_t offset;
  logic write;
  logic read;
  logic clear_glitch;
  logic clear_alarm_count;
  logic clear_missing;
  logic clear_sync_count;

  assign offset = req_q.addr[OffsetW-1:0];
  assign write = req_q.valid && req_q.write;
  assign read = req_q.valid && !req_q.write;
  assign clear_glitch = write && offset == OffGlitchCount;
  assign clear_alarm_count = write && offset == OffAlarmCount;
  assign clear_missing = write && offset == OffMissingCount;
  assign clear_sync_count = write && offset == OffSyncCount;

  // Answer every request one cycle after it is registered
  always_comb begin
    rsp_d = '0;
    rsp_d.ack = req_q.valid;
    rsp_d.resp = RESP_OKAY;
    time_hi_d = time_hi_q;
    unique case (offset)
      OffTimeLo: begin
        rsp_d.rdata = now_q[31:0];
        if (read) begin
          time_hi_d = now_q[63:32];
        end
      end
      OffTimeHi: rsp_d.rdata = time_hi_q;
      OffLoadLo: rsp_d.rdata = load_value_q[31:0];
      OffLoadHi: rsp_d.rdata = load_value_q[63:32];
      OffCtrl: begin
        rsp_d.rdata[CtrlSyncArm] = arm_q;
        rsp_d.rdata[CtrlRealign] = realign_q;
      end
      OffSyncWidth: rsp_d.rdata[WidthW-1:0] = sync_width_q;
      OffSyncPeriod: rsp_d.rdata = sync_period_q;
      OffStatus: begin
        rsp_d.rdata[StatusAligned] = aligned_q;
        rsp_d.rdata[StatusAlarm]   = alarm_q;
        rsp_d.rdata[StatusArmed]   = arm_q;
      end
      OffEpoch: rsp_d.rdata[EPOCH_W-1:0] = epoch_q;
      OffGlitchCount: rsp_d.rdata = glitch_count_q;
      OffAlarmCount: rsp_d.rdata = alarm_count_q;
      OffMissingCount: rsp_d.rdata = missing_count_q;
      OffSyncCount: rsp_d.rdata = sync_count_q;
      OffExpectedLo: rsp_d.rdata = expected_q[31:0];
      OffExpectedHi: rsp_d.rdata = expected_q[63:32];
      default: rsp_d.resp = RESP_DECERR;
    endcase
    if (!read) begin
      rsp_d.rdata = '0;
    end
    if (!req_q.valid) begin
      rsp_d = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sync deglitch
  // ---------------------------------------------------------------------------

  logic [WidthW-1:0] width;
  logic sync_rise;
  logic accept;
  logic glitch;

  assign width = (sync_width_q == '0) ? WidthW'(1) : sync_width_q;
  assign sync_rise = sync_q && high_count_q == '0;
  assign accept = sync_q && high_count_q == width - 1'b1;
  assign glitch = !sync_q && high_count_q != '0 && high_count_q < width;

  always_comb begin
    high_count_d = '0;
    if (sync_q) begin
      high_count_d = (high_count_q == '1) ? high_count_q : high_count_q + 1'b1;
    end
  end

  // The edge cycle e is the cycle before sync_q first shows the pulse
  assign edge_d = sync_rise ? previous_q : edge_q;

  // ---------------------------------------------------------------------------
  // Alignment, expected period and missing sync
  // ---------------------------------------------------------------------------

  logic period_on;
  logic align;
  logic check;
  logic on_time;
  logic alarm;
  logic realign;
  logic missing;
  logic advance;
  timestamp_t period;
  timestamp_t half_period;

  assign period = TS_W'(sync_period_q);
  assign half_period = TS_W'(sync_period_q >> 1);
  assign period_on = sync_period_q != '0;
  assign align = accept && arm_q;
  assign check = accept && !arm_q && aligned_q && period_on;
  assign on_time = sync_rise ? match_now_q : match_edge_q;
  assign alarm = check && !on_time;
  assign realign = alarm && realign_q;
  assign missing = aligned_q && period_on && !accept && now_q > missing_at_q;
  assign advance = check || missing;

  // Keep the load values and the missing limit one cycle ahead of their use
  always_comb begin
    expected_d = expected_q;
    missing_at_d = expected_q + half_period;
    realign_value_d = expected_q + TS_W'(width) + 1'b1;
    if (align) begin
      expected_d = load_value_q + period;
      missing_at_d = load_value_q + period + half_period;
      realign_value_d = load_value_q + period + TS_W'(width) + 1'b1;
    end else if (advance) begin
      expected_d = expected_q + period;
      missing_at_d = expected_q + period + half_period;
      realign_value_d = expected_q + period + TS_W'(width) + 1'b1;
    end
  end

  assign align_value_d = load_value_q + TS_W'(width) + 1'b1;

  // ---------------------------------------------------------------------------
  // Timestamp
  // ---------------------------------------------------------------------------

  // The next timestamp drives every event queue and timestamp copy, so it is
  // chosen from registers by registered selects. Each load is decided in the
  // cycle before it, from the values that the registers it depends on take:
  // a LOAD_NOW from the request that req_q takes, and a sync load from the
  // state in which the next cycle would accept a pulse if sync_q were high.
  // Only sync_q is read in the cycle of the load, so that sync_i keeps a
  // single capture flop.
  logic [WidthW-1:0] width_next;
  logic accept_if_high;
  logic on_time_if_high;

  assign load_now_d = reg_req_i.valid && reg_req_i.write &&
      reg_req_i.addr[OffsetW-1:0] == OffCtrl && reg_req_i.wdata[CtrlLoadNow];

  assign width_next = (sync_width_d == '0) ? WidthW'(1) : sync_width_d;
  assign accept_if_high = high_count_d == width_next - 1'b1;
  assign match_now_d = now_q == expected_d;
  assign match_edge_d = edge_d == expected_d;
  assign on_time_if_high = (high_count_d == '0) ? match_now_d : match_edge_d;

  // Alignment while armed, or realignment of an aligned timestamp whose pulse
  // is off its expected edge
  assign sync_load_d = accept_if_high && (arm_d || (aligned_d && sync_period_d != '0 &&
      realign_d && !on_time_if_high));
  assign sync_value_d = arm_d ? align_value_d : realign_value_d;

  // A host load in the same cycle as a sync load wins
  always_comb begin
    load_d = 1'b1;
    if (load_now_q) begin
      now_d = load_value_q;
    end else if (sync_q && sync_load_q) begin
      now_d = sync_value_q;
    end else begin
      now_d  = plus_one_q;
      load_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Control and status
  // ---------------------------------------------------------------------------

  always_comb begin
    load_value_d = load_value_q;
    arm_d = arm_q;
    realign_d = realign_q;
    sync_width_d = sync_width_q;
    sync_period_d = sync_period_q;
    aligned_d = aligned_q || align;
    alarm_d = alarm_q;
    if (align) begin
      arm_d = 1'b0;
    end
    if (write) begin
      unique case (offset)
        OffLoadLo: load_value_d[31:0] = req_q.wdata;
        OffLoadHi: load_value_d[63:32] = req_q.wdata;
        OffCtrl: begin
          arm_d = req_q.wdata[CtrlSyncArm];
          realign_d = req_q.wdata[CtrlRealign];
        end
        OffSyncWidth: sync_width_d = req_q.wdata[WidthW-1:0];
        OffSyncPeriod: sync_period_d = req_q.wdata;
        OffStatus: begin
          if (req_q.wdata[StatusAlarm]) begin
            alarm_d = 1'b0;
          end
        end
        default: ;
      endcase
    end
    // A new alarm wins over a clear in the same cycle
    if (alarm) begin
      alarm_d = 1'b1;
    end
  end

  error_event_t error_q;
  error_event_t error_d;
  logic irq_q;

  always_comb begin
    error_d = '0;
    if (alarm) begin
      error_d.valid  = 1'b1;
      error_d.source = '{unit: SRC_TIMEBASE, index: '0};
      error_d.cause  = ERR_SYNC_ALARM;
      error_d.detail = edge_d[ERROR_DETAIL_W-1:0];
    end else if (missing) begin
      error_d.valid  = 1'b1;
      error_d.source = '{unit: SRC_TIMEBASE, index: '0};
      error_d.cause  = ERR_SYNC_MISSING;
      error_d.detail = expected_q[ERROR_DETAIL_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      rsp_q <= '0;
      load_value_q <= '0;
      arm_q <= 1'b0;
      realign_q <= 1'b0;
      sync_width_q <= WidthReset;
      sync_period_q <= '0;
      aligned_q <= 1'b0;
      alarm_q <= 1'b0;
      epoch_q <= '0;
      glitch_count_q <= '0;
      alarm_count_q <= '0;
      missing_count_q <= '0;
      sync_count_q <= '0;
      time_hi_q <= '0;
      now_q <= '0;
      plus_one_q <= TS_W'(1);
      previous_q <= '1;
      load_q <= 1'b0;
      expected_q <= '0;
      missing_at_q <= '0;
      match_now_q <= 1'b0;
      match_edge_q <= 1'b0;
      load_now_q <= 1'b0;
      sync_load_q <= 1'b0;
      sync_value_q <= '0;
      sync_q <= 1'b0;
      high_count_q <= '0;
      edge_q <= '0;
      error_q <= '0;
      irq_q <= 1'b0;
    end else begin
      req_q <= reg_req_i;
      rsp_q <= rsp_d;
      load_value_q <= load_value_d;
      arm_q <= arm_d;
      realign_q <= realign_d;
      sync_width_q <= sync_width_d;
      sync_period_q <= sync_period_d;
      aligned_q <= aligned_d;
      alarm_q <= alarm_d;
      epoch_q <= epoch_q + EPOCH_W'(load_d);
      glitch_count_q <= count_up(glitch_count_q, clear_glitch, glitch);
      alarm_count_q <= count_up(alarm_count_q, clear_alarm_count, alarm);
      missing_count_q <= count_up(missing_count_q, clear_missing, missing);
      sync_count_q <= count_up(sync_count_q, clear_sync_count, accept);
      time_hi_q <= time_hi_d;
      now_q <= now_d;
      plus_one_q <= now_d + 1'b1;
      previous_q <= now_q;
      load_q <= load_d;
      expected_q <= expected_d;
      missing_at_q <= missing_at_d;
      match_now_q <= match_now_d;
      match_edge_q <= match_edge_d;
      load_now_q <= load_now_d;
      sync_load_q <= sync_load_d;
      sync_value_q <= sync_value_d;
      sync_q <= sync_i;
      high_count_q <= high_count_d;
      edge_q <= edge_d;
      error_q <= error_d;
      irq_q <= alarm || missing;
    end
  end

  assign reg_rsp_o = rsp_q;
  assign error_o = error_q;
  assign irq_sync_alarm_o = irq_q;
  assign time_o.now = now_q;
  assign time_o.epoch = epoch_q;
  assign time_o.load = load_q;
  assign time_next_o = now_d[DEADLINE_W-1:0];

  // Next values for the local copies
  assign time_d_o.now = now_d;
  assign time_d_o.epoch = epoch_q + EPOCH_W'(load_d);
  assign time_d_o.load = load_d;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Each load decided a cycle ahead is the one that the cycle of the load
  // finds: a LOAD_NOW in req_q, an alignment or a realignment, with the value
  // computed in the cycle before
`ifndef SYNTHESIS
  logic load_now;
  timestamp_t align_value_q;
  timestamp_t realign_value_q;

  assign load_now = write && offset == OffCtrl && req_q.wdata[CtrlLoadNow];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_value_q   <= '0;
      realign_value_q <= '0;
    end else begin
      align_value_q   <= align_value_d;
      realign_value_q <= realign_value_d;
    end
  end
`endif

  `KRK_ASSERT(host_load_decided_ahead, load_now_q == load_now, clk_i, rst_ni)
  `KRK_ASSERT(sync_load_decided_ahead, (sync_q && sync_load_q) == (align || realign), clk_i, rst_ni)
  `KRK_ASSERT(align_value_decided_ahead, !align || sync_value_q == align_value_q, clk_i, rst_ni)
  `KRK_ASSERT(realign_value_decided_ahead, !realign || sync_value_q == realign_value_q, clk_i,
              rst_ni)

  `KRK_ASSERT(next_is_following_now, time_next_o == now_d[DEADLINE_W-1:0], clk_i, rst_ni)
  `KRK_ASSERT(counts_up_without_load, load_q || now_q == previous_q + 1'b1, clk_i, rst_ni)
  `KRK_ASSERT(plus_one_tracks_now, plus_one_q == now_q + 1'b1, clk_i, rst_ni)
  `KRK_ASSERT(one_request_at_a_time, !(reg_req_i.valid && req_q.valid), clk_i, rst_ni)
  `KRK_ASSERT(alarm_and_missing_apart, !(alarm && missing), clk_i, rst_ni)
  `KRK_ASSERT(sync_load_only_on_accept, !(align || realign) || accept, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(time_known, time_o, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(response_known, reg_rsp_o.ack, clk_i, rst_ni)

endmodule
