// Feedback link receiver

`include "krk_assert.svh"

module krk_link_rx
  import krk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input time_info_t time_i,
    input logic       enable_i,
    input logic       soft_reset_i,

    input logic              rx_valid_i,
    input logic              rx_sop_i,
    input logic [LINK_W-1:0] rx_data_i,

    output result_t remote_o  [N_CHANNELS],
    output logic    link_gap_o,

    output logic                          packet_ok_o,
    output logic                          crc_error_o,
    output logic                          framing_error_o,
    output logic                          gap_o,
    output logic                          expect_valid_o,
    output logic         [LINK_SEQ_W-1:0] expect_o,
    output error_event_t                  error_o,
    output error_event_t                  channel_error_o
);

  localparam int NumChannels = N_CHANNELS;
  localparam int WordsW = $clog2(LINK_MAX_RESULTS / 2 + 1);
  localparam int WordCountW = $clog2(LINK_MAX_RESULTS / 2 + 3);
  localparam int DropCountW = $clog2(LINK_MAX_RESULTS + 1);
  localparam logic [LINK_VERSION_W-1:0] Version = LINK_VERSION_W'(FORMAT_VERSION);

  // Channel record detail fields
  localparam int DropCountLsb = 32;
  localparam int DropChannelLsb = 24;

  `KRK_ASSERT_INIT(channel_field_fits, NumChannels <= FORMAT_UNITS)

  typedef enum logic [1:0] {
    RxIdle,
    RxPacket,
    RxDiscard
  } rx_state_e;

  typedef logic [NumChannels-1:0] channel_mask_t;
  typedef logic [FORMAT_UNITS-1:0] format_mask_t;

  logic active;

  // Port register
  logic port_valid_q;
  logic port_sop_q;
  logic [LINK_W-1:0] port_data_q;
  logic [OPEN_TIME_W-1:0] port_time_q;

  // Packet state
  rx_state_e state_q;
  rx_state_e state_d;
  logic [LINK_COUNT_W-1:0] count_q;
  logic [LINK_COUNT_W-1:0] count_d;
  logic [WordsW-1:0] words_left_q;
  logic [WordsW-1:0] words_left_d;
  logic [WordCountW-1:0] word_count_q;
  logic [WordCountW-1:0] word_count_d;
  logic [LINK_SEQ_W-1:0] seq_q;
  logic [LINK_SEQ_W-1:0] seq_d;
  logic [LINK_DROP_W-1:0] drops_q;
  logic [LINK_DROP_W-1:0] drops_d;
  logic [LINK_VERSION_W-1:0] version_q;
  logic [LINK_VERSION_W-1:0] version_d;
  logic [LINK_CRC_W-1:0] crc_q;
  logic [LINK_CRC_W-1:0] crc_d;
  logic duplicate_q;
  logic duplicate_d;
  format_mask_t seen_q;
  format_mask_t seen_d;
  link_entry_t slot_q[NumChannels];
  link_entry_t slot_d[NumChannels];
  logic expect_valid_q;
  logic expect_valid_d;
  logic [LINK_SEQ_W-1:0] expect_q;
  logic [LINK_SEQ_W-1:0] expect_d;

  // Release and output stages
  channel_mask_t release_valid_q;
  channel_mask_t release_valid_d;
  link_entry_t release_q[NumChannels];
  logic [OPEN_TIME_W-1:0] release_time_q;
  logic release_gap_q;
  logic release_gap_d;
  channel_mask_t remote_valid_q;
  result_t remote_q[NumChannels];
  logic link_gap_q;

  // Counter pulses and the error record
  logic packet_ok_d;
  logic crc_error_d;
  logic framing_error_d;
  logic gap_d;
  logic version_error_d;
  logic channel_drop_d;
  error_event_t error_d;
  error_event_t channel_error_d;
  logic packet_ok_q;
  logic crc_error_q;
  logic framing_error_q;
  logic gap_q;
  error_event_t error_q;
  error_event_t channel_error_q;

  link_header_t header;
  link_entry_t first;
  link_entry_t second;
  logic second_valid;
  format_mask_t first_bit;
  format_mask_t second_bit;
  logic first_absent;
  logic second_absent;
  logic [DropCountW-1:0] absent_count_q;
  logic [DropCountW-1:0] absent_count_d;
  logic [CHANNEL_W-1:0] absent_lowest_q;
  logic [CHANNEL_W-1:0] absent_lowest_d;
  logic header_ok;
  logic sequence_gap;
  logic [LINK_SEQ_W-1:0] gap_expect;
  logic [LINK_CRC_W-1:0] crc_start;
  logic [LINK_CRC_W-1:0] crc_next;
  logic [LINK_CRC_W-1:0] crc_trailer;

  assign active = enable_i && !soft_reset_i;

  // Register the port, ignoring words while disabled or in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
    end else begin
      port_valid_q <= rx_valid_i && active;
    end
  end

  always_ff @(posedge clk_i) begin
    port_sop_q  <= rx_sop_i;
    port_data_q <= rx_data_i;
    port_time_q <= time_i.now[OPEN_TIME_W-1:0];
  end

  // Decode the word
  assign header = port_data_q;
  assign first = port_data_q[LINK_W-1:LINK_ENTRY_W];
  assign second = port_data_q[LINK_ENTRY_W-1:0];
  assign second_valid = !(words_left_q == WordsW'(1) && count_q[0]);
  assign first_bit = format_mask_t'(1) << first.channel;
  assign second_bit = format_mask_t'(1) << second.channel;
  assign header_ok = header.count != '0 && 32'(header.count) <= LINK_MAX_RESULTS;
  assign crc_trailer = port_data_q[LINK_CRC_W-1:0];
  assign crc_start = port_sop_q ? LINK_CRC_INIT : crc_q;

  // A good packet is a gap when its number is unexpected or its sender dropped
  // results, and a gap without an expectation reports the received number
  assign sequence_gap = expect_valid_q && seq_q != expect_q;
  assign gap_expect = expect_valid_q ? expect_q : seq_q;

  // Entries of channels this size lacks
  assign first_absent = 32'(first.channel) >= NumChannels;
  assign second_absent = second_valid && 32'(second.channel) >= NumChannels;

  krk_crc16 u_crc (
      .crc_i (crc_start),
      .data_i(port_data_q),
      .crc_o (crc_next)
  );

  // Check framing, CRC, version and sequence
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    words_left_d = words_left_q;
    word_count_d = word_count_q;
    seq_d = seq_q;
    drops_d = drops_q;
    version_d = version_q;
    crc_d = crc_next;
    duplicate_d = duplicate_q;
    absent_count_d = absent_count_q;
    absent_lowest_d = absent_lowest_q;
    seen_d = seen_q;
    slot_d = slot_q;
    expect_valid_d = expect_valid_q;
    expect_d = expect_q;
    release_valid_d = '0;
    release_gap_d = 1'b0;
    packet_ok_d = 1'b0;
    crc_error_d = 1'b0;
    framing_error_d = 1'b0;
    gap_d = 1'b0;
    version_error_d = 1'b0;
    channel_drop_d = 1'b0;
    error_d = '0;
    error_d.source = '{unit: SRC_LINK_RX, index: '0};
    error_d.cause = ERR_LINK_FRAMING;

    if (!active) begin
      state_d = RxIdle;
      seen_d = '0;
      expect_valid_d = 1'b0;
    end else if (port_valid_q && port_sop_q) begin
      // A header ends any packet in progress as a framing error
      if (state_q == RxPacket) begin
        framing_error_d = 1'b1;
        error_d.detail  = ERROR_DETAIL_W'(word_count_q);
      end
      if (header_ok) begin
        state_d = RxPacket;
        count_d = header.count;
        words_left_d = WordsW'((header.count + 1'b1) >> 1);
        word_count_d = WordCountW'(1);
        seq_d = header.seq_number;
        drops_d = header.drops;
        version_d = header.version;
        duplicate_d = 1'b0;
        absent_count_d = '0;
        absent_lowest_d = '1;
        seen_d = '0;
      end else begin
        state_d = RxDiscard;
        if (state_q != RxPacket) begin
          framing_error_d = 1'b1;
          error_d.detail  = ERROR_DETAIL_W'(1);
        end
      end
    end else if (port_valid_q) begin
      unique case (state_q)
        RxPacket: begin
          word_count_d = word_count_q + 1'b1;
          if (words_left_q != '0) begin
            // Result word, first entry in the upper half
            words_left_d = words_left_q - 1'b1;
            if ((seen_q & first_bit) != '0) begin
              duplicate_d = 1'b1;
            end
            seen_d = seen_q | first_bit;
            if (second_valid) begin
              if ((seen_d & second_bit) != '0) begin
                duplicate_d = 1'b1;
              end
              seen_d = seen_d | second_bit;
            end

            // Count absent entries and keep the lowest of their channels
            absent_count_d = absent_count_q + DropCountW'(first_absent) +
                DropCountW'(second_absent);
            if (first_absent && first.channel < absent_lowest_d) begin
              absent_lowest_d = first.channel;
            end
            if (second_absent && second.channel < absent_lowest_d) begin
              absent_lowest_d = second.channel;
            end

            // Keep the entries of present channels only
            for (int c = 0; c < NumChannels; c++) begin
              if (first_bit[c]) begin
                slot_d[c] = first;
              end
              if (second_valid && second_bit[c]) begin
                slot_d[c] = second;
              end
            end
          end else begin
            // Trailer
            state_d = RxIdle;
            if (crc_trailer != crc_q) begin
              crc_error_d = 1'b1;
              error_d.cause = ERR_LINK_CRC;
              error_d.detail = ERROR_DETAIL_W'(seq_q);
            end else if (version_q != Version) begin
              version_error_d = 1'b1;
              error_d.cause   = ERR_LINK_VERSION;
              error_d.detail  = ERROR_DETAIL_W'({version_q, seq_q});
            end else if (duplicate_q) begin
              framing_error_d = 1'b1;
              error_d.detail  = ERROR_DETAIL_W'(word_count_d);
            end else begin
              packet_ok_d = 1'b1;
              release_valid_d = seen_q[NumChannels-1:0];
              channel_drop_d = absent_count_q != '0;
              expect_valid_d = 1'b1;
              expect_d = seq_q + 1'b1;
              if (sequence_gap || drops_q != '0) begin
                gap_d = 1'b1;
                release_gap_d = 1'b1;
                error_d.cause = ERR_LINK_GAP;
                error_d.detail = ERROR_DETAIL_W'({drops_q, gap_expect, seq_q});
              end
            end
          end
        end
        RxIdle: begin
          state_d = RxDiscard;
          framing_error_d = 1'b1;
          error_d.detail = '0;
        end
        default: ;
      endcase
    end else if (state_q == RxPacket) begin
      // A cycle without a word inside a packet cuts it off
      state_d = RxDiscard;
      framing_error_d = 1'b1;
      error_d.detail = ERROR_DETAIL_W'(word_count_q);
    end else begin
      state_d = RxIdle;
    end

    error_d.valid = framing_error_d || crc_error_d || version_error_d || gap_d;
  end

  // Report the dropped entries of a good packet from the second source
  always_comb begin
    channel_error_d = '0;
    channel_error_d.valid = channel_drop_d;
    channel_error_d.source = '{unit: SRC_LINK_RX, index: CHANNEL_W'(LINK_RX_CHANNEL_INDEX)};
    channel_error_d.cause = ERR_LINK_CHANNEL;
    channel_error_d.detail[DropCountLsb+:DropCountW] = absent_count_q;
    channel_error_d.detail[DropChannelLsb+:CHANNEL_W] = absent_lowest_q;
    channel_error_d.detail[LINK_SEQ_W-1:0] = seq_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RxIdle;
      seen_q <= '0;
      expect_valid_q <= 1'b0;
      expect_q <= '0;
      release_valid_q <= '0;
      release_gap_q <= 1'b0;
      remote_valid_q <= '0;
      link_gap_q <= 1'b0;
      packet_ok_q <= 1'b0;
      crc_error_q <= 1'b0;
      framing_error_q <= 1'b0;
      gap_q <= 1'b0;
      error_q <= '0;
      channel_error_q <= '0;
    end else begin
      state_q <= state_d;
      seen_q <= seen_d;
      expect_valid_q <= expect_valid_d;
      expect_q <= expect_d;
      release_valid_q <= active ? release_valid_d : '0;
      release_gap_q <= active && release_gap_d;
      remote_valid_q <= active ? release_valid_q : '0;
      link_gap_q <= active && release_gap_q;
      packet_ok_q <= packet_ok_d;
      crc_error_q <= crc_error_d;
      framing_error_q <= framing_error_d;
      gap_q <= gap_d;
      error_q <= error_d;
      channel_error_q <= channel_error_d;
    end
  end

  // Packet fields are read only inside a packet
  always_ff @(posedge clk_i) begin
    count_q <= count_d;
    words_left_q <= words_left_d;
    word_count_q <= word_count_d;
    seq_q <= seq_d;
    drops_q <= drops_d;
    version_q <= version_d;
    crc_q <= crc_d;
    duplicate_q <= duplicate_d;
    absent_count_q <= absent_count_d;
    absent_lowest_q <= absent_lowest_d;
    slot_q <= slot_d;
    release_q <= slot_q;
    release_time_q <= port_time_q;
  end

  // Rebuild the opening time as the latest cycle at or before the trailer
  // cycle with the sent low bits
  for (genvar c = 0; c < NumChannels; c++) begin : g_release
    logic [LINK_TIME_W-1:0] age;
    result_t result;

    assign age = release_time_q[LINK_TIME_W-1:0] - release_q[c].open_time;

    always_comb begin
      result = '0;
      result.tag = {CHANNEL_W'(c), release_q[c].serial};
      result.state = release_q[c].state;
      result.flags.erasure = release_q[c].flags.erasure;
      result.flags.taint = release_q[c].flags.taint;
      result.flags.invalid = release_q[c].flags.invalid;
      result.flags.sync = release_q[c].flags.sync;
      result.flags.late = release_q[c].flags.late;
      result.flags.clip = release_q[c].flags.clip;
      result.flags.remote = 1'b1;
      result.open_time = release_time_q - OPEN_TIME_W'(age);
    end

    always_ff @(posedge clk_i) begin
      remote_q[c] <= result;
    end

    // The epoch is the one in force when the result enters the router
    always_comb begin
      remote_o[c] = remote_q[c];
      remote_o[c].valid = remote_valid_q[c];
      remote_o[c].epoch = time_i.epoch;
    end

    logic unused_channel;
    assign unused_channel = ^release_q[c].channel;
  end

  assign link_gap_o = link_gap_q;
  assign packet_ok_o = packet_ok_q;
  assign crc_error_o = crc_error_q;
  assign framing_error_o = framing_error_q;
  assign gap_o = gap_q;
  assign expect_valid_o = expect_valid_q;
  assign expect_o = expect_q;
  assign error_o = error_q;
  assign channel_error_o = channel_error_q;

  logic unused_fields;
  assign unused_fields = ^{time_i.now[TS_W-1:OPEN_TIME_W], time_i.load, header.reserved};

  // Packet invariants
  `KRK_ASSERT(one_error_per_cycle,
              $onehot0({framing_error_d, crc_error_d, version_error_d, gap_d}), clk_i, rst_ni)
  `KRK_ASSERT(gap_only_on_good_packet, gap_d |-> packet_ok_d, clk_i, rst_ni)
  `KRK_ASSERT(release_only_on_good_packet, release_valid_d != '0 |-> packet_ok_d, clk_i, rst_ni)
  `KRK_ASSERT(words_fit_count, state_q == RxPacket |-> 32'(words_left_q) <= (32'(count_q) + 1) / 2,
              clk_i, rst_ni)
  `KRK_ASSERT(count_in_range,
              state_q == RxPacket |-> count_q != '0 && 32'(count_q) <= LINK_MAX_RESULTS, clk_i,
              rst_ni)
  `KRK_ASSERT(link_gap_after_gap_record, link_gap_o |-> $past(gap_q), clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(valid_known, port_valid_q, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(gap_known, link_gap_o, clk_i, rst_ni)

  // Absent channels are dropped from good packets only, never released
  `KRK_ASSERT(channel_drop_only_on_good_packet, channel_drop_d |-> packet_ok_d, clk_i, rst_ni)
  `KRK_ASSERT(drops_within_count, channel_drop_d |-> absent_count_q <= DropCountW'(count_q), clk_i,
              rst_ni)
  `KRK_ASSERT(drops_match_seen_mask, packet_ok_d |-> 32'(absent_count_q) == $countones(seen_q)
                                     - $countones(seen_q[NumChannels-1:0]), clk_i, rst_ni)
  `KRK_ASSERT(
      dropped_channel_absent,
      channel_error_o.valid |-> 32'(channel_error_o.detail[DropChannelLsb+:CHANNEL_W]) >= NumChannels,
      clk_i, rst_ni)
  `KRK_ASSERT(no_version_error_release, version_error_d |-> release_valid_d == '0 && !packet_ok_d,
              clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(channel_error_known, channel_error_o.valid, clk_i, rst_ni)

endmodule
