// Readout register window and weight access routing

`include "krk_assert.svh"

module krk_readout_regs
  import krk_pkg::*;
#(
    parameter int CHANNELS = N_CHANNELS,
    localparam int N_CONTEXTS = 2,
    localparam int ORDER_COUNT_W = $clog2(ACQ_ORDER_DEPTH + 1)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  reg_req_t                                       reg_req_i,
    output reg_rsp_t                                       reg_rsp_o,
    input  reg_req_t                                       weight_req_i,
    output reg_rsp_t                                       weight_rsp_o,
    output reg_req_t     [CHANNELS-1:0]                    channel_weight_req_o,
    input  reg_rsp_t     [CHANNELS-1:0]                    channel_weight_rsp_i,
    output disc_params_t [CHANNELS-1:0]                    params_o,
    input  logic         [CHANNELS-1:0][   N_CONTEXTS-1:0] context_busy_i,
    input  logic         [CHANNELS-1:0][ORDER_COUNT_W-1:0] order_count_i,
    input  logic         [CHANNELS-1:0]                    refused_i,
    input  logic         [CHANNELS-1:0]                    result_i
);

  `KRK_ASSERT_INIT(channels_in_range, CHANNELS >= 1 && CHANNELS <= N_CHANNELS)

  localparam int RegW = 7;
  localparam int ChannelW = 5;
  localparam int WeightChannelW = 8;
  localparam int WeightOffsetW = $clog2(WEIGHTS_STRIDE);
  localparam int CountW = 32;

  // Register offsets within a channel
  localparam logic [RegW-1:0] RoShift = 7'h00;
  localparam logic [RegW-1:0] RoM00 = 7'h04;
  localparam logic [RegW-1:0] RoM01 = 7'h08;
  localparam logic [RegW-1:0] RoM10 = 7'h0c;
  localparam logic [RegW-1:0] RoM11 = 7'h10;
  localparam logic [RegW-1:0] RoThreshold0 = 7'h14;
  localparam logic [RegW-1:0] RoThreshold1 = 7'h18;
  localparam logic [RegW-1:0] RoMargin = 7'h1c;
  localparam logic [RegW-1:0] RoCommit = 7'h20;
  localparam logic [RegW-1:0] RoStatus = 7'h24;
  localparam logic [RegW-1:0] RoRefusedCount = 7'h28;
  localparam logic [RegW-1:0] RoResultCount = 7'h2c;

  // Identity rotation, zero thresholds and margin until the host writes a set
  localparam disc_params_t ParamsReset = '{
      shift: '0,
      m00: COEF_W'(1 << COEF_FRAC),
      m01: '0,
      m10: '0,
      m11: COEF_W'(1 << COEF_FRAC),
      threshold0: '0,
      threshold1: '0,
      margin: '0
  };

  disc_params_t [CHANNELS-1:0] shadow_q, shadow_d;
  disc_params_t [CHANNELS-1:0] active_q, active_d;
  logic [CHANNELS-1:0][CountW-1:0] refused_count_q, refused_count_d;
  logic [CHANNELS-1:0][CountW-1:0] result_count_q, result_count_d;
  reg_rsp_t reg_rsp_q, reg_rsp_d;

  logic [ChannelW-1:0] channel;
  logic [RegW-1:0] offset;
  logic channel_ok;
  logic [CHANNELS-1:0] write_channel;
  logic [CHANNELS-1:0] read_channel;

  assign channel = reg_req_i.addr[RegW+:ChannelW];
  assign offset = reg_req_i.addr[RegW-1:0];
  assign channel_ok = int'(channel) < CHANNELS;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_write_channel
    assign read_channel[c]  = channel == ChannelW'(c);
    assign write_channel[c] = reg_req_i.valid && reg_req_i.write && read_channel[c];
  end

  // Select the channel's registers with a decoded channel and an AND-OR tree,
  // which maps to fewer cells than an indexed multiplexer
  disc_params_t shadow;
  logic [N_CONTEXTS-1:0] busy;
  logic [ORDER_COUNT_W-1:0] order;
  logic [CountW-1:0] refused_count;
  logic [CountW-1:0] result_count;

  always_comb begin
    shadow = '0;
    busy = '0;
    order = '0;
    refused_count = '0;
    result_count = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      shadow = shadow | (shadow_q[c] & {$bits(disc_params_t) {read_channel[c]}});
      busy = busy | (context_busy_i[c] & {N_CONTEXTS{read_channel[c]}});
      order = order | (order_count_i[c] & {ORDER_COUNT_W{read_channel[c]}});
      refused_count = refused_count | (refused_count_q[c] & {CountW{read_channel[c]}});
      result_count = result_count | (result_count_q[c] & {CountW{read_channel[c]}});
    end
  end

  // Answer the register access
  always_comb begin
    reg_rsp_d = '0;
    reg_rsp_d.ack = reg_req_i.valid;
    reg_rsp_d.resp = RESP_OKAY;
    if (!channel_ok) begin
      reg_rsp_d.resp = RESP_DECERR;
    end else begin
      unique case (offset)
        RoShift: reg_rsp_d.rdata = REG_DATA_W'(shadow.shift);
        RoM00: reg_rsp_d.rdata = REG_DATA_W'(unsigned'(shadow.m00));
        RoM01: reg_rsp_d.rdata = REG_DATA_W'(unsigned'(shadow.m01));
        RoM10: reg_rsp_d.rdata = REG_DATA_W'(unsigned'(shadow.m10));
        RoM11: reg_rsp_d.rdata = REG_DATA_W'(unsigned'(shadow.m11));
        RoThreshold0: reg_rsp_d.rdata = shadow.threshold0;
        RoThreshold1: reg_rsp_d.rdata = shadow.threshold1;
        RoMargin: reg_rsp_d.rdata = REG_DATA_W'(shadow.margin);
        RoCommit: reg_rsp_d.rdata = '0;
        RoStatus: begin
          reg_rsp_d.rdata[N_CONTEXTS-1:0]   = busy;
          reg_rsp_d.rdata[4+:ORDER_COUNT_W] = order;
        end
        RoRefusedCount: reg_rsp_d.rdata = refused_count;
        RoResultCount: reg_rsp_d.rdata = result_count;
        default: reg_rsp_d.resp = RESP_DECERR;
      endcase
    end
    if (reg_req_i.write) begin
      reg_rsp_d.rdata = '0;
    end
    if (!reg_req_i.valid) begin
      reg_rsp_d = '0;
    end
  end

  // Write the shadow set, commit it and count
  function automatic logic [CountW-1:0] count_step(logic [CountW-1:0] count, logic increment);
    return increment && count != '1 ? count + 1'b1 : count;
  endfunction

  always_comb begin
    shadow_d = shadow_q;
    active_d = active_q;
    for (int c = 0; c < CHANNELS; c++) begin
      refused_count_d[c] = count_step(refused_count_q[c], refused_i[c]);
      result_count_d[c]  = count_step(result_count_q[c], result_i[c]);
      if (write_channel[c]) begin
        unique case (offset)
          RoShift: shadow_d[c].shift = reg_req_i.wdata[5:0];
          RoM00: shadow_d[c].m00 = reg_req_i.wdata[COEF_W-1:0];
          RoM01: shadow_d[c].m01 = reg_req_i.wdata[COEF_W-1:0];
          RoM10: shadow_d[c].m10 = reg_req_i.wdata[COEF_W-1:0];
          RoM11: shadow_d[c].m11 = reg_req_i.wdata[COEF_W-1:0];
          RoThreshold0: shadow_d[c].threshold0 = reg_req_i.wdata;
          RoThreshold1: shadow_d[c].threshold1 = reg_req_i.wdata;
          RoMargin: shadow_d[c].margin = reg_req_i.wdata[PROJ_W-2:0];
          RoCommit: begin
            if (reg_req_i.wdata[0]) begin
              active_d[c] = shadow_q[c];
            end
          end
          RoRefusedCount: refused_count_d[c] = '0;
          RoResultCount: result_count_d[c] = '0;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= {CHANNELS{ParamsReset}};
      active_q <= {CHANNELS{ParamsReset}};
      refused_count_q <= '0;
      result_count_q <= '0;
      reg_rsp_q <= '0;
    end else begin
      shadow_q <= shadow_d;
      active_q <= active_d;
      refused_count_q <= refused_count_d;
      result_count_q <= result_count_d;
      reg_rsp_q <= reg_rsp_d;
    end
  end

  assign reg_rsp_o = reg_rsp_q;
  assign params_o  = active_q;

  // Route weight accesses to the channel that owns the address
  logic [WeightChannelW-1:0] weight_channel;
  logic weight_channel_ok;
  reg_req_t [CHANNELS-1:0] channel_weight_req_q;
  reg_rsp_t weight_rsp_q, weight_rsp_d;

  assign weight_channel = weight_req_i.addr[WeightOffsetW+:WeightChannelW];
  assign weight_channel_ok = int'(weight_channel) < CHANNELS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_weight_req_q <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        channel_weight_req_q[c] <= weight_req_i;
        channel_weight_req_q[c].valid <= weight_req_i.valid && weight_channel_ok &&
            weight_channel == WeightChannelW'(c);
      end
    end
  end

  assign channel_weight_req_o = channel_weight_req_q;

  // Merge the channel answers, or refuse an address past the last channel
  always_comb begin
    weight_rsp_d = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (channel_weight_rsp_i[c].ack) begin
        weight_rsp_d = channel_weight_rsp_i[c];
      end
    end
    if (weight_req_i.valid && !weight_channel_ok) begin
      weight_rsp_d.ack  = 1'b1;
      weight_rsp_d.resp = RESP_DECERR;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_rsp_q <= '0;
    end else begin
      weight_rsp_q <= weight_rsp_d;
    end
  end

  assign weight_rsp_o = weight_rsp_q;

  logic unused_addr;
  assign unused_addr = ^{reg_req_i.addr[REG_ADDR_W-1:RegW+ChannelW],
                         weight_req_i.addr[REG_ADDR_W-1:WeightOffsetW+WeightChannelW],
                         weight_req_i.addr[WeightOffsetW-1:0]};

  // One answer per access
  logic [CHANNELS-1:0] channel_acks;
  for (genvar c = 0; c < CHANNELS; c++) begin : g_acks
    assign channel_acks[c] = channel_weight_rsp_i[c].ack;
  end

  `KRK_ASSERT(one_channel_answers, $onehot0(channel_acks), clk_i, rst_ni)
  `KRK_ASSERT(no_answer_with_refusal,
              weight_req_i.valid && !weight_channel_ok |-> channel_acks == '0, clk_i, rst_ni)
  `KRK_ASSERT(register_answer_next, reg_req_i.valid |=> reg_rsp_o.ack, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(register_valid_known, reg_req_i.valid, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(weight_valid_known, weight_req_i.valid, clk_i, rst_ni)

endmodule
