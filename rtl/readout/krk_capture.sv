// Raw-trace capture buffer

`include "krk_assert.svh"

module krk_capture
  import krk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input time_info_t time_i,
    input timestamp_t sample_time_i,

    // Sources: converter words at the port, mixer output per channel
    input adc_word_t    [N_FEEDLINES-1:0] adc_i,
    input cplx_sample_t [ N_CHANNELS-1:0] sample_i,

    // Acquires taken by the integrators, for the window start
    input acq_event_t [N_CHANNELS-1:0] acq_event_i,
    input logic       [N_CHANNELS-1:0] acq_ready_i,

    // Control and data windows
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    input  reg_req_t data_req_i,
    output reg_rsp_t data_rsp_o
);

  localparam int Depth = 2048;
  localparam int EntryW = 78;
  localparam int IndexW = $clog2(Depth);
  localparam int CountW = IndexW + 1;
  localparam int WordsPerEntry = 3;

  localparam int OffsetW = 12;
  localparam logic [OffsetW-1:0] CtrlOffset = 12'h000;
  localparam logic [OffsetW-1:0] StatusOffset = 12'h004;
  localparam logic [OffsetW-1:0] StartLoOffset = 12'h008;
  localparam logic [OffsetW-1:0] StartHiOffset = 12'h00C;
  localparam logic [OffsetW-1:0] CountOffset = 12'h010;

  // CTRL fields
  localparam int StartBit = 0;
  localparam int ArmBit = 1;
  localparam int ChannelSourceBit = 2;
  localparam int SoftResetBit = 3;
  localparam int SourceLsb = 8;
  localparam int TriggerLsb = 16;

  // Raw entry: six samples, then the six overrange flags
  localparam int OverrangeLsb = N_LANES * SAMPLE_W;
  // Channel entry: I, Q, taint and valid of the complex sample, with I and Q
  // rounded to the integrator's scale
  localparam int ChannelIqW = MIX_W - MIX_FRACTION;
  localparam int ChannelQLsb = ChannelIqW;
  localparam int ChannelTaintBit = 2 * ChannelIqW;
  localparam int ChannelValidBit = 2 * ChannelIqW + 1;
  localparam logic signed [MIX_W-1:0] ChannelRoundHalf = MIX_W'(1) <<< (MIX_FRACTION - 1);

  `KRK_ASSERT_INIT(raw_entry_fits, OverrangeLsb + N_LANES == EntryW)
  `KRK_ASSERT_INIT(channel_entry_fits, ChannelValidBit < EntryW)

  typedef logic [EntryW-1:0] entry_t;

  // Control registers
  logic channel_source_q;
  logic soft_reset_q;
  logic [CHANNEL_W-1:0] source_q;
  logic [CHANNEL_W-1:0] trigger_q;

  // Capture state
  logic armed_q;
  logic armed_d;
  logic pending_q;
  logic pending_d;
  deadline_t deadline_q;
  logic start_cmd_q;
  logic start_cmd_d;
  logic busy_q;
  logic busy_d;
  logic done_q;
  logic done_d;
  logic [IndexW-1:0] index_q;
  logic [IndexW-1:0] index_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  timestamp_t start_time_q;

  // Register window
  logic [OffsetW-1:0] offset;
  logic ctrl_write;
  logic [REG_DATA_W-1:0] wdata;
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;

  assign offset = reg_req_i.addr[OffsetW-1:0];
  assign wdata = reg_req_i.wdata;
  assign ctrl_write = reg_req_i.valid && reg_req_i.write && offset == CtrlOffset;

  // Select the word with the source of a CTRL write in the cycle of the write,
  // because a start in the same write stores this cycle's word as entry 0
  logic channel_source_d;
  logic [CHANNEL_W-1:0] source_d;

  assign channel_source_d = ctrl_write ? wdata[ChannelSourceBit] : channel_source_q;
  assign source_d = ctrl_write ? wdata[SourceLsb+:CHANNEL_W] : source_q;

  // Select the source word and its port timestamp. The mixer output carries
  // the port timestamp that the shared delay line gives the integrators.
  entry_t raw_word;
  entry_t channel_word;
  entry_t source_word_q;
  timestamp_t source_time_q;
  adc_word_t raw;
  cplx_sample_t mixed;

  // Capture an absent feedline as zero and an absent channel as invalid samples
  logic [FEEDLINE_W-1:0] raw_source;

  assign raw_source = source_d[FEEDLINE_W-1:0];
  assign raw = int'(raw_source) < N_FEEDLINES ? adc_i[raw_source] : '0;
  assign mixed = ABSENT_CHANNELS[source_d] ? '0 : sample_i[CHANNEL_SEL_W'(source_d)];

  always_comb begin
    raw_word = '0;
    if (raw.valid) begin
      raw_word[OverrangeLsb-1:0] = raw.sample;
      raw_word[OverrangeLsb+:N_LANES] = raw.overrange;
    end
    channel_word = '0;
    channel_word[ChannelIqW-1:0] = ChannelIqW'((mixed.i + ChannelRoundHalf) >>> MIX_FRACTION);
    channel_word[ChannelQLsb+:ChannelIqW] = ChannelIqW'((mixed.q + ChannelRoundHalf) >>> MIX_FRACTION);
    channel_word[ChannelTaintBit] = mixed.taint;
    channel_word[ChannelValidBit] = mixed.valid;
  end

  always_ff @(posedge clk_i) begin
    source_word_q <= channel_source_d ? channel_word : raw_word;
    source_time_q <= channel_source_d ? sample_time_i : time_i.now;
  end

  // Window start: the first acquire taken on the trigger channel
  logic acquire_taken;
  logic window_reached;
  logic start_now;

  assign acquire_taken = !ABSENT_CHANNELS[trigger_q] &&
      acq_event_i[CHANNEL_SEL_W'(trigger_q)].valid && acq_ready_i[CHANNEL_SEL_W'(trigger_q)];
  assign window_reached = pending_q && time_reached(source_time_q[DEADLINE_W-1:0], deadline_q);
  assign start_now = !soft_reset_q && (start_cmd_q || window_reached);

  // Register reads
  always_comb begin
    rsp_d = '0;
    if (reg_req_i.valid) begin
      rsp_d.ack  = 1'b1;
      rsp_d.resp = RESP_OKAY;
      unique case (offset)
        CtrlOffset: begin
          rsp_d.rdata[ChannelSourceBit] = channel_source_q;
          rsp_d.rdata[SoftResetBit] = soft_reset_q;
          rsp_d.rdata[SourceLsb+:CHANNEL_W] = source_q;
          rsp_d.rdata[TriggerLsb+:CHANNEL_W] = trigger_q;
        end
        StatusOffset: rsp_d.rdata[2:0] = {armed_q || pending_q, done_q, busy_q};
        StartLoOffset: rsp_d.rdata = start_time_q[REG_DATA_W-1:0];
        StartHiOffset: rsp_d.rdata = start_time_q[TS_W-1:REG_DATA_W];
        CountOffset: rsp_d.rdata[CountW-1:0] = count_q;
        default: rsp_d.resp = RESP_DECERR;
      endcase
      if (reg_req_i.write) begin
        rsp_d.rdata = '0;
      end
    end
  end

  // Capture control
  always_comb begin
    armed_d = armed_q;
    pending_d = pending_q;
    start_cmd_d = 1'b0;
    busy_d = busy_q;
    done_d = done_q;
    index_d = index_q;
    count_d = count_q;

    // Write one entry per cycle until the buffer is full
    if (start_now) begin
      busy_d = 1'b1;
      done_d = 1'b0;
      index_d = IndexW'(1);
      count_d = CountW'(1);
      pending_d = 1'b0;
    end else if (busy_q) begin
      index_d = index_q + IndexW'(1);
      count_d = count_q + CountW'(1);
      if (index_q == IndexW'(Depth - 1)) begin
        busy_d = 1'b0;
        done_d = 1'b1;
      end
    end

    // Book the window of the first acquire taken while armed
    if (armed_q && acquire_taken) begin
      armed_d   = 1'b0;
      pending_d = 1'b1;
    end

    // Commands
    if (ctrl_write && !wdata[SoftResetBit]) begin
      if (wdata[StartBit]) begin
        start_cmd_d = 1'b1;
        armed_d = 1'b0;
        pending_d = 1'b0;
      end else if (wdata[ArmBit]) begin
        armed_d = 1'b1;
        pending_d = 1'b0;
        busy_d = 1'b0;
        done_d = 1'b0;
      end
    end

    if (soft_reset_q) begin
      armed_d = 1'b0;
      pending_d = 1'b0;
      start_cmd_d = 1'b0;
      busy_d = 1'b0;
      done_d = 1'b0;
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_source_q <= 1'b0;
      soft_reset_q <= 1'b0;
      source_q <= '0;
      trigger_q <= '0;
      armed_q <= 1'b0;
      pending_q <= 1'b0;
      start_cmd_q <= 1'b0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      index_q <= '0;
      count_q <= '0;
      start_time_q <= '0;
      rsp_q <= '0;
    end else begin
      channel_source_q <= channel_source_d;
      source_q <= source_d;
      if (ctrl_write) begin
        soft_reset_q <= wdata[SoftResetBit];
        trigger_q <= wdata[TriggerLsb+:CHANNEL_W];
      end
      armed_q <= armed_d;
      pending_q <= pending_d;
      start_cmd_q <= start_cmd_d;
      busy_q <= busy_d;
      done_q <= done_d;
      index_q <= index_d;
      count_q <= count_d;
      if (start_now) begin
        start_time_q <= source_time_q;
      end
      rsp_q <= rsp_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (armed_q && acquire_taken) begin
      deadline_q <= acq_event_i[CHANNEL_SEL_W'(trigger_q)].deadline;
    end
  end

  // Data window: one entry word per read, refused while a capture can write
  logic data_refused;
  logic data_read;
  logic data_read_q;
  logic [1:0] data_word;
  logic [1:0] data_word_q;
  logic [IndexW-1:0] data_entry;
  reg_rsp_t data_rsp_d;
  reg_rsp_t data_rsp_q;
  entry_t ram_rdata;
  logic [WordsPerEntry:0][REG_DATA_W-1:0] entry_words;

  assign data_refused = soft_reset_q || busy_q || armed_q || pending_q || start_cmd_q;
  assign data_entry = data_req_i.addr[4+:IndexW];
  assign data_word = data_req_i.addr[3:2];
  assign data_read = data_req_i.valid && !data_req_i.write && !data_refused;
  assign entry_words = {{(WordsPerEntry + 1) * REG_DATA_W - EntryW{1'b0}}, ram_rdata};

  always_comb begin
    data_rsp_d = '0;
    if (data_read_q) begin
      data_rsp_d.ack   = 1'b1;
      data_rsp_d.resp  = RESP_OKAY;
      data_rsp_d.rdata = entry_words[data_word_q];
    end else if (data_req_i.valid && !data_read) begin
      data_rsp_d.ack  = 1'b1;
      data_rsp_d.resp = data_req_i.write ? RESP_OKAY : RESP_SLVERR;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_read_q <= 1'b0;
      data_rsp_q  <= '0;
    end else begin
      data_read_q <= data_read;
      data_rsp_q  <= data_rsp_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_read) begin
      data_word_q <= data_word;
    end
  end

  // Buffer memory
  logic ram_write;
  logic [IndexW-1:0] ram_addr;

  assign ram_write = start_now || busy_q;
  assign ram_addr  = ram_write ? (start_now ? '0 : index_q) : data_entry;

  krk_ram_sp #(
      .DEPTH(Depth),
      .WIDTH(EntryW)
  ) u_buffer (
      .clk_i  (clk_i),
      .en_i   (ram_write || data_read),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(source_word_q),
      .rdata_o(ram_rdata)
  );

  assign reg_rsp_o  = rsp_q;
  assign data_rsp_o = data_rsp_q;

  // Only the timestamp and the acquire deadlines are used
  logic unused_inputs;

  assign unused_inputs = ^{
    time_i.epoch,
    time_i.load,
    acq_event_i,
    reg_req_i.addr[REG_ADDR_W-1:OffsetW],
    data_req_i.addr[REG_ADDR_W-1:4+IndexW],
    data_req_i.addr[1:0],
    data_req_i.wdata
  };

  // Checks
  `KRK_ASSERT(no_read_while_writing, !(ram_write && data_read), clk_i, rst_ni)
  `KRK_ASSERT(ack_follows_request, reg_req_i.valid |=> reg_rsp_o.ack, clk_i, rst_ni)
  `KRK_ASSERT(one_data_request_at_a_time, data_req_i.valid |-> !data_read_q, clk_i, rst_ni)
  `KRK_ASSERT(count_bounded, int'(count_q) <= Depth, clk_i, rst_ni)
  `KRK_ASSERT(busy_counts_from_one, busy_q |-> count_q != '0, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(control_known, {busy_q, armed_q, pending_q, done_q}, clk_i, rst_ni)

endmodule
