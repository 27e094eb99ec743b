// NCO and mixer bank

`include "krk_assert.svh"

module krk_nco_mixer
  import krk_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  ingress_word_t [N_FEEDLINES-1:0] ingress_i,
    input  time_info_t                      time_info_i,
    input  reg_req_t                        reg_req_i,
    output reg_rsp_t                        reg_rsp_o,
    output cplx_sample_t  [ N_CHANNELS-1:0] sample_o
);

  localparam int WindowWidth = 12;
  localparam int StrideWidth = $clog2(NCO_STRIDE);
  localparam int ChannelFieldWidth = WindowWidth - StrideWidth;

  localparam logic [StrideWidth-1:0] OffsetFreq = StrideWidth'('h000);
  localparam logic [StrideWidth-1:0] OffsetPhase = StrideWidth'('h004);
  localparam logic [StrideWidth-1:0] OffsetCtrl = StrideWidth'('h008);

  // Register the request
  reg_req_t request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
    end else begin
      request_q <= reg_req_i;
    end
  end

  // Decode the channel and the register
  logic in_window;
  logic [ChannelFieldWidth-1:0] channel_field;
  logic [CHANNEL_W-1:0] channel;
  logic [StrideWidth-1:0] offset;
  logic channel_mapped;
  logic offset_mapped;
  logic write_freq;
  logic write_phase;
  logic write_ctrl;
  logic [FEEDLINE_W-1:0] written_feedline;
  logic feedline_exists;

  assign in_window = request_q.addr[REG_ADDR_W-1:WindowWidth] == WIN_NCO[REG_ADDR_W-1:WindowWidth];
  assign channel_field = request_q.addr[StrideWidth+:ChannelFieldWidth];
  assign channel = channel_field[CHANNEL_W-1:0];
  assign offset = request_q.addr[StrideWidth-1:0];
  assign channel_mapped = in_window && int'(channel_field) < N_CHANNELS;
  assign offset_mapped = offset inside {OffsetFreq, OffsetPhase, OffsetCtrl};
  assign write_freq = request_q.valid && request_q.write && channel_mapped && offset == OffsetFreq;
  assign write_phase = request_q.valid && request_q.write && channel_mapped && offset == OffsetPhase;
  assign write_ctrl = request_q.valid && request_q.write && channel_mapped && offset == OffsetCtrl;

  // A select of an absent feedline leaves the old one in place
  assign written_feedline = request_q.wdata[FEEDLINE_W-1:0];
  assign feedline_exists = int'(written_feedline) < N_FEEDLINES;

  // Form the frequency multiples once for every channel
  logic [N_LANES:1][NCO_PHASE_W-1:0] written_step;

  always_comb begin
    for (int multiple = 1; multiple <= N_LANES; multiple++) begin
      written_step[multiple] = NCO_PHASE_W'(multiple) * request_q.wdata;
    end
  end

  // Channel registers
  logic [N_CHANNELS-1:0][N_LANES:1][NCO_PHASE_W-1:0] step_q;
  logic [N_CHANNELS-1:0][NCO_PHASE_W-1:0] offset_q;
  logic [N_CHANNELS-1:0][FEEDLINE_W-1:0] feedline_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      offset_q <= '0;
      feedline_q <= '0;
    end else begin
      for (int index = 0; index < N_CHANNELS; index++) begin
        if (write_freq && int'(channel) == index) begin
          step_q[index] <= written_step;
        end
        if (write_phase && int'(channel) == index) begin
          offset_q[index] <= request_q.wdata;
        end
        if (write_ctrl && feedline_exists && int'(channel) == index) begin
          feedline_q[index] <= written_feedline;
        end
      end
    end
  end

  // Answer the request
  reg_rsp_t response_q;
  logic [REG_DATA_W-1:0] read_data;

  always_comb begin
    read_data = '0;
    if (!request_q.write && channel_mapped) begin
      unique case (offset)
        OffsetFreq: read_data = step_q[channel][1];
        OffsetPhase: read_data = offset_q[channel];
        OffsetCtrl: read_data = REG_DATA_W'(feedline_q[channel]);
        default: read_data = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q <= '0;
    end else begin
      response_q.ack   <= request_q.valid;
      response_q.resp  <= channel_mapped && offset_mapped ? RESP_OKAY : RESP_DECERR;
      response_q.rdata <= request_q.valid ? read_data : '0;
    end
  end

  assign reg_rsp_o = response_q;

  // Delay the samples so that they meet their sines, which start in the port cycle
  ingress_word_t [N_FEEDLINES-1:0] ingress_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingress_q <= '0;
    end else begin
      ingress_q <= ingress_i;
    end
  end

  // Channels
  for (genvar index = 0; index < N_CHANNELS; index++) begin : g_channel
    logic [N_LANES-1:0][SINCOS_W-1:0] sin;
    logic [N_LANES-1:0][SINCOS_W-1:0] cos;

    krk_nco_channel u_nco (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (time_info_i.load),
        .offset_i(offset_q[index]),
        .step_i  (step_q[index]),
        .sin_o   (sin),
        .cos_o   (cos)
    );

    krk_mixer u_mixer (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .ingress_i (ingress_q),
        .feedline_i(feedline_q[index]),
        .sin_i     (sin),
        .cos_i     (cos),
        .sample_o  (sample_o[index])
    );
  end

  // Only the load strobe matters here
  logic unused_time_info;
  assign unused_time_info = ^{time_info_i.now, time_info_i.epoch};

  `KRK_ASSERT_INIT(stride_power_of_two, NCO_STRIDE == 2 ** StrideWidth)
  `KRK_ASSERT_INIT(channels_fit_window, N_CHANNELS * NCO_STRIDE <= 2 ** WindowWidth)
  `KRK_ASSERT_KNOWN(request_valid_known, reg_req_i.valid, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(load_known, time_info_i.load, clk_i, rst_ni)
  `KRK_ASSERT_INIT(feedlines_fit_ctrl, N_FEEDLINES >= 1 && FEEDLINE_W <= 2)
  `KRK_ASSERT(ack_two_cycles_after_request, reg_req_i.valid |-> ##2 reg_rsp_o.ack, clk_i, rst_ni)
  `KRK_ASSERT(ack_only_for_request, reg_rsp_o.ack |-> $past(reg_req_i.valid, 2), clk_i, rst_ni)

  for (genvar index = 0; index < N_CHANNELS; index++) begin : g_check
    `KRK_ASSERT(feedline_present, int'(feedline_q[index]) < N_FEEDLINES, clk_i, rst_ni)
  end

endmodule
