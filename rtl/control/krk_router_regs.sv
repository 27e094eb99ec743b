// Router register window

`include "krk_assert.svh"

module krk_router_regs
  import krk_pkg::*;
#(
    parameter int NumChannels = N_CHANNELS,
    parameter int NumParity   = N_PARITY
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  reg_req_t                   reg_req_i,
    output reg_rsp_t                   reg_rsp_o,
    input  result_t                    last_local_i          [NumChannels],
    output logic     [  NumParity-1:0] parity_enable_o,
    output logic     [      SEQ_W-1:0] parity_owner_o        [  NumParity],
    output logic     [NumChannels-1:0] remote_record_enable_o
);

  localparam int OffsetW = 12;
  localparam logic [OffsetW-1:0] RemoteRecordOffset = 12'h020;
  localparam logic [OffsetW-1:0] LastResultOffset = 12'h100;
  localparam int RecordBytes = RECORD_W / 8;
  localparam logic [OffsetW-1:0] LastResultEnd =
      LastResultOffset + OffsetW'(FORMAT_UNITS * RecordBytes);
  localparam int WordsPerRecord = RECORD_W / REG_DATA_W;
  localparam int OwnerEnableBit = 8;

  `KRK_ASSERT_INIT(owner_field_fits, SEQ_W <= OwnerEnableBit)
  `KRK_ASSERT_INIT(channels_fit_format, NumChannels <= FORMAT_UNITS)
  `KRK_ASSERT_INIT(channels_fit_mask, NumChannels <= REG_DATA_W)

  logic [OffsetW-1:0] offset;
  assign offset = reg_req_i.addr[OffsetW-1:0];

  // Decode the offset
  logic owner_hit;
  logic [PARITY_W-1:0] owner_unit;
  logic remote_hit;
  logic last_hit;
  logic last_present;
  logic [CHANNEL_W-1:0] last_channel;
  logic [1:0] last_word;

  assign owner_unit = PARITY_W'(offset[OffsetW-1:2]);
  assign owner_hit = offset[1:0] == 2'b00 && 32'(offset[OffsetW-1:2]) < NumParity;
  assign remote_hit = offset == RemoteRecordOffset;

  // Last results span every channel of the format
  assign last_word = offset[3:2];
  assign last_hit = offset[1:0] == 2'b00 && offset >= LastResultOffset && offset < LastResultEnd;
  assign last_channel = CHANNEL_W'((offset - LastResultOffset) >> 4);
  assign last_present = 32'(last_channel) < NumChannels;

  // Form the record of a last result
  function automatic result_record_t to_record(result_t result);
    result_record_t record;
    logic unused_loads;
    unused_loads = ^result.loads;
    record = '0;
    if (result.valid) begin
      record.rtype = REC_RESULT;
      record.tag = result.tag;
      record.state = result.state;
      record.flags = result.flags;
      record.epoch = result.epoch;
      record.i = result.i;
      record.q = result.q;
      record.open_time = result.open_time;
    end else begin
      record.rtype = REC_NONE;
    end
    return record;
  endfunction

  result_record_t live_record;
  logic [WordsPerRecord-1:0][REG_DATA_W-1:0] live_words;
  logic [WordsPerRecord-1:0][REG_DATA_W-1:0] snapshot_words;

  // A channel that the chip lacks keeps no result and reads as zero
  assign live_record = last_present ? to_record(last_local_i[CHANNEL_SEL_W'(last_channel)]) : '0;
  assign live_words  = live_record;

  // Registers
  logic [NumParity-1:0] parity_enable_d;
  logic [NumParity-1:0] parity_enable_q;
  logic [SEQ_W-1:0] parity_owner_d[NumParity];
  logic [SEQ_W-1:0] parity_owner_q[NumParity];
  logic [NumChannels-1:0] remote_record_enable_d;
  logic [NumChannels-1:0] remote_record_enable_q;
  result_record_t snapshot_d;
  result_record_t snapshot_q;
  logic [CHANNEL_W-1:0] snapshot_channel_d;
  logic [CHANNEL_W-1:0] snapshot_channel_q;
  logic snapshot_valid_d;
  logic snapshot_valid_q;
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;

  assign snapshot_words = snapshot_q;

  always_comb begin
    parity_enable_d = parity_enable_q;
    parity_owner_d = parity_owner_q;
    remote_record_enable_d = remote_record_enable_q;
    snapshot_d = snapshot_q;
    snapshot_channel_d = snapshot_channel_q;
    snapshot_valid_d = snapshot_valid_q;
    rsp_d = '0;

    if (reg_req_i.valid) begin
      rsp_d.ack  = 1'b1;
      rsp_d.resp = RESP_OKAY;
      if (owner_hit) begin
        if (reg_req_i.write) begin
          parity_enable_d[owner_unit] = reg_req_i.wdata[OwnerEnableBit];
          parity_owner_d[owner_unit]  = reg_req_i.wdata[SEQ_W-1:0];
        end
        rsp_d.rdata[OwnerEnableBit] = parity_enable_q[owner_unit];
        rsp_d.rdata[SEQ_W-1:0] = parity_owner_q[owner_unit];
      end else if (remote_hit) begin
        if (reg_req_i.write) begin
          remote_record_enable_d = reg_req_i.wdata[NumChannels-1:0];
        end
        rsp_d.rdata[NumChannels-1:0] = remote_record_enable_q;
      end else if (last_hit) begin
        // Word 0 takes a snapshot so that words 1 to 3 read the same record
        if (!reg_req_i.write) begin
          if (last_word == 2'd0) begin
            snapshot_d = live_record;
            snapshot_channel_d = last_channel;
            snapshot_valid_d = 1'b1;
            rsp_d.rdata = live_words[0];
          end else if (snapshot_valid_q && snapshot_channel_q == last_channel) begin
            rsp_d.rdata = snapshot_words[last_word];
          end else begin
            rsp_d.rdata = live_words[last_word];
          end
        end
      end else begin
        rsp_d.resp = RESP_DECERR;
      end
      if (reg_req_i.write) begin
        rsp_d.rdata = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_enable_q <= '0;
      parity_owner_q <= '{default: '0};
      remote_record_enable_q <= '0;
      snapshot_channel_q <= '0;
      snapshot_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      parity_enable_q <= parity_enable_d;
      parity_owner_q <= parity_owner_d;
      remote_record_enable_q <= remote_record_enable_d;
      snapshot_channel_q <= snapshot_channel_d;
      snapshot_valid_q <= snapshot_valid_d;
      rsp_q <= rsp_d;
    end
  end

  // Snapshot data is only read after a word 0 read
  always_ff @(posedge clk_i) begin
    snapshot_q <= snapshot_d;
  end

  assign reg_rsp_o = rsp_q;
  assign parity_enable_o = parity_enable_q;
  assign parity_owner_o = parity_owner_q;
  assign remote_record_enable_o = remote_record_enable_q;

  // One answer per request
  `KRK_ASSERT(ack_follows_request, reg_req_i.valid |=> reg_rsp_o.ack, clk_i, rst_ni)
  `KRK_ASSERT(ack_only_after_request, reg_rsp_o.ack |-> $past(reg_req_i.valid), clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(request_valid_known, reg_req_i.valid, clk_i, rst_ni)

  // Channels that the chip lacks
  `KRK_ASSERT(last_result_okay, reg_req_i.valid && last_hit |=> reg_rsp_o.resp == RESP_OKAY, clk_i,
              rst_ni)
  `KRK_ASSERT(absent_last_result_zero,
              reg_req_i.valid && last_hit && !last_present |=> reg_rsp_o.rdata == '0, clk_i, rst_ni)
  `KRK_ASSERT(absent_remote_bits_zero,
              reg_req_i.valid && remote_hit |=> (reg_rsp_o.rdata >> NumChannels) == '0, clk_i,
              rst_ni)

endmodule
