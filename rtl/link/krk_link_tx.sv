// Feedback link transmitter

`include "krk_assert.svh"

module krk_link_tx
  import krk_pkg::*;
#(
    parameter  int NumChannels = N_CHANNELS,
    localparam int CountW      = $clog2(NumChannels + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   enable_i,
    input logic                   soft_reset_i,
    input logic [NumChannels-1:0] export_mask_i,

    input result_t local_i[NumChannels],

    output logic              tx_valid_o,
    output logic              tx_sop_o,
    output logic [LINK_W-1:0] tx_data_o,

    output logic         [LINK_SEQ_W-1:0] sequence_o,
    output logic                          packet_sent_o,
    output logic         [    CountW-1:0] drop_count_o,
    output error_event_t                  error_o
);

  // Results waiting per channel
  localparam int QueueDepth = 2;
  localparam int FillW = $clog2(QueueDepth + 1);
  localparam int PacketLimit = LINK_MAX_RESULTS;
  localparam bit Crowded = NumChannels > PacketLimit;
  localparam logic [LINK_DROP_W-1:0] DropsMax = '1;

  `KRK_ASSERT_INIT(channel_count_fits, NumChannels >= 1 && NumChannels <= FORMAT_UNITS)
  `KRK_ASSERT_INIT(drop_mask_fits, NumChannels <= FORMAT_MASK_W)
  `KRK_ASSERT_INIT(count_field_fits, PacketLimit < 2 ** LINK_COUNT_W)

  typedef enum logic [1:0] {
    PortIdle,
    PortHeader,
    PortResult,
    PortTrailer
  } port_word_e;

  typedef logic [NumChannels-1:0] channel_mask_t;

  function automatic link_entry_t to_entry(result_t result);
    link_entry_t entry;
    logic unused_fields;
    unused_fields = ^{
      result.valid,
      result.flags.refused,
      result.flags.remote,
      result.flags.timeout,
      result.flags.link_gap,
      result.epoch,
      result.loads,
      result.open_time[OPEN_TIME_W-1:LINK_TIME_W],
      result.i,
      result.q
    };
    entry = '0;
    entry.channel = result.tag[TAG_W-1:SERIAL_W];
    entry.serial = result.tag[SERIAL_W-1:0];
    entry.state = result.state;
    entry.flags.erasure = result.flags.erasure;
    entry.flags.taint = result.flags.taint;
    entry.flags.invalid = result.flags.invalid;
    entry.flags.sync = result.flags.sync;
    entry.flags.late = result.flags.late;
    entry.flags.clip = result.flags.clip;
    entry.open_time = result.open_time[LINK_TIME_W-1:0];
    return entry;
  endfunction

  // Count set bits
  function automatic logic [CountW-1:0] count_ones(channel_mask_t mask);
    logic [CountW-1:0] sum;
    sum = '0;
    for (int c = 0; c < NumChannels; c++) begin
      sum = sum + CountW'(mask[c]);
    end
    return sum;
  endfunction

  // Lowest set bit, one-hot
  function automatic channel_mask_t lowest(channel_mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic link_entry_t pick(channel_mask_t onehot, link_entry_t entries[NumChannels]);
    link_entry_t entry;
    entry = '0;
    for (int c = 0; c < NumChannels; c++) begin
      if (onehot[c]) begin
        entry = entry | entries[c];
      end
    end
    return entry;
  endfunction

  logic active;
  channel_mask_t arrive;
  link_entry_t incoming[NumChannels];

  port_word_e port_q;
  port_word_e port_d;
  logic [LINK_W-1:0] data_q;
  logic [LINK_W-1:0] data_d;
  logic [LINK_CRC_W-1:0] crc_q;
  logic [LINK_CRC_W-1:0] crc_in;
  logic [LINK_CRC_W-1:0] crc_next;
  logic [LINK_SEQ_W-1:0] seq_q;
  logic [LINK_SEQ_W-1:0] seq_d;
  channel_mask_t remaining_q;
  channel_mask_t remaining_d;
  link_entry_t send_q[NumChannels];
  link_entry_t send_d[NumChannels];

  logic [FillW-1:0] fill_q[NumChannels];
  logic [FillW-1:0] fill_d[NumChannels];
  link_entry_t head_q[NumChannels];
  link_entry_t head_d[NumChannels];
  link_entry_t tail_q[NumChannels];
  link_entry_t tail_d[NumChannels];
  channel_mask_t drop_q;
  channel_mask_t drop_d;
  logic [LINK_DROP_W-1:0] unsent_drops_q;
  logic [LINK_DROP_W-1:0] unsent_drops_d;
  logic [LINK_DROP_W-1:0] header_drops;

  channel_mask_t waiting;
  channel_mask_t candidate;
  channel_mask_t fits;
  channel_mask_t take;
  logic port_free;
  logic start;
  logic [CountW-1:0] total;
  logic [CountW-1:0] count;
  channel_mask_t first;
  channel_mask_t second;
  link_header_t header;

  // Take results of exported channels
  assign active = enable_i && !soft_reset_i;

  for (genvar c = 0; c < NumChannels; c++) begin : g_intake
    assign arrive[c]   = active && export_mask_i[c] && local_i[c].valid;
    assign incoming[c] = to_entry(local_i[c]);
    assign waiting[c]  = fill_q[c] != '0;
  end

  // Start a packet with one result of every channel that has one
  assign port_free = port_q == PortIdle || port_q == PortTrailer;
  assign candidate = waiting | arrive;
  assign start = active && port_free && candidate != '0;
  assign take = start ? candidate & fits : '0;

  assign total = count_ones(candidate);
  assign count = 32'(total) > PacketLimit ? CountW'(PacketLimit) : total;

  // Keep the lowest PacketLimit candidates. A channel below the limit always
  // fits. Above it, one count of the low channels is shared and each channel
  // adds the few candidates between the limit and itself, so no count runs
  // along the whole mask.
  if (Crowded) begin : g_crowded
    localparam int AheadW = $clog2(NumChannels);
    localparam channel_mask_t LowChannels = NumChannels'((64'(1) << PacketLimit) - 1);
    logic [AheadW-1:0] low_count;

    assign low_count = AheadW'(count_ones(candidate & LowChannels));

    for (genvar c = 0; c < NumChannels; c++) begin : g_fit
      if (c < PacketLimit) begin : g_low
        assign fits[c] = 1'b1;
      end else begin : g_high
        logic [AheadW-1:0] ahead;

        always_comb begin
          ahead = low_count;
          for (int b = PacketLimit; b < c; b++) begin
            ahead = ahead + AheadW'(candidate[b]);
          end
        end

        assign fits[c] = 32'(ahead) < PacketLimit;
      end
    end
  end else begin : g_roomy
    assign fits = '1;
  end

  always_comb begin
    header = '0;
    header.seq_number = seq_q;
    header.count = LINK_COUNT_W'(count);
    header.drops = header_drops;
    header.version = LINK_VERSION_W'(FORMAT_VERSION);
  end

  // Advance the queues. A result that finds its queue full is dropped.
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      fill_d[c] = fill_q[c];
      head_d[c] = head_q[c];
      tail_d[c] = tail_q[c];
      drop_d[c] = 1'b0;
      if (!active) begin
        fill_d[c] = '0;
      end else if (take[c]) begin
        head_d[c] = tail_q[c];
        unique case (fill_q[c])
          FillW'(0): fill_d[c] = '0;
          FillW'(1): begin
            fill_d[c] = FillW'(arrive[c]);
            head_d[c] = incoming[c];
          end
          default: begin
            fill_d[c] = FillW'(arrive[c]) + FillW'(1);
            tail_d[c] = incoming[c];
          end
        endcase
      end else if (arrive[c]) begin
        unique case (fill_q[c])
          FillW'(0): begin
            fill_d[c] = FillW'(1);
            head_d[c] = incoming[c];
          end
          FillW'(1): begin
            fill_d[c] = FillW'(2);
            tail_d[c] = incoming[c];
          end
          default: drop_d[c] = 1'b1;
        endcase
      end
    end
  end

  // Count drops for the next header, saturating
  logic [CountW-1:0] drops_now;

  if (Crowded) begin : g_drops_now
    // A channel that the packet passes over can drop in the start cycle, and
    // the header formed in that cycle must carry the drop, so the count
    // takes the drops of this cycle.
    assign drops_now = count_ones(drop_d);
  end else begin : g_drops_late
    // Add the drops of the previous cycle, because a cycle that starts a
    // packet never drops. This keeps the count off the start path.
    assign drops_now = drop_count_o;
  end

  always_comb begin
    logic [LINK_DROP_W:0] sum;
    sum = {1'b0, unsent_drops_q} + (LINK_DROP_W + 1)'(drops_now);
    header_drops = sum[LINK_DROP_W] ? DropsMax : sum[LINK_DROP_W-1:0];
    unsent_drops_d = start ? '0 : header_drops;
  end

  // Update the CRC with the word on the port
  assign crc_in = port_q == PortHeader ? LINK_CRC_INIT : crc_q;

  krk_crc16 u_crc (
      .crc_i (crc_in),
      .data_i(data_q),
      .crc_o (crc_next)
  );

  // Fill each result word from the two lowest remaining channels
  assign first  = lowest(remaining_q);
  assign second = lowest(remaining_q & ~first);

  // Form the next word on the port
  always_comb begin
    port_d = PortIdle;
    data_d = '0;
    remaining_d = remaining_q;
    send_d = send_q;
    seq_d = seq_q;

    if (soft_reset_i) begin
      remaining_d = '0;
    end else if (port_q == PortHeader || port_q == PortResult) begin
      if (remaining_q != '0) begin
        port_d = PortResult;
        data_d = {pick(first, send_q), pick(second, send_q)};
        remaining_d = remaining_q & ~first & ~second;
      end else begin
        port_d = PortTrailer;
        data_d = LINK_W'(crc_next);
      end
    end else if (start) begin
      port_d = PortHeader;
      data_d = header;
      remaining_d = take;
      seq_d = seq_q + 1'b1;
      for (int c = 0; c < NumChannels; c++) begin
        send_d[c] = waiting[c] ? head_q[c] : incoming[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_q <= PortIdle;
      data_q <= '0;
      seq_q <= '0;
      remaining_q <= '0;
      fill_q <= '{default: '0};
      drop_q <= '0;
      unsent_drops_q <= '0;
    end else begin
      port_q <= port_d;
      data_q <= data_d;
      seq_q <= seq_d;
      remaining_q <= remaining_d;
      fill_q <= fill_d;
      drop_q <= drop_d;
      unsent_drops_q <= unsent_drops_d;
    end
  end

  // Queue entries and packet contents are read only where marked valid
  always_ff @(posedge clk_i) begin
    crc_q  <= crc_next;
    send_q <= send_d;
    head_q <= head_d;
    tail_q <= tail_d;
  end

  // Report drops, one record per cycle with the channel mask
  assign drop_count_o = count_ones(drop_q);

  always_comb begin
    error_o = '0;
    error_o.valid = drop_q != '0;
    error_o.source = '{unit: SRC_LINK_TX, index: '0};
    error_o.cause = ERR_LINK_TX_DROP;
    error_o.detail = ERROR_DETAIL_W'(drop_q);
  end

  assign tx_valid_o = port_q != PortIdle;
  assign tx_sop_o = port_q == PortHeader;
  assign tx_data_o = data_q;
  assign sequence_o = seq_q;
  assign packet_sent_o = port_q == PortTrailer;

  // Packet invariants
  link_header_t port_header;
  assign port_header = tx_data_o;

  for (genvar c = 0; c < NumChannels; c++) begin : g_queue_check
    `KRK_ASSERT(fill_in_range, 32'(fill_q[c]) <= QueueDepth, clk_i, rst_ni)
    `KRK_ASSERT(drop_only_when_full, drop_d[c] |-> 32'(fill_q[c]) == QueueDepth && !take[c], clk_i,
                rst_ni)
    `KRK_ASSERT(entry_channel, fill_q[c] != '0 |-> 32'(head_q[c].channel) == c, clk_i, rst_ni)
  end

  `KRK_ASSERT(remaining_only_in_packet,
              remaining_q != '0 |-> port_q == PortHeader || port_q == PortResult, clk_i, rst_ni)
  `KRK_ASSERT(header_count_in_range, start |-> count != '0 && 32'(count) <= LINK_MAX_RESULTS,
              clk_i, rst_ni)
  `KRK_ASSERT(header_has_results, port_q == PortHeader |-> remaining_q != '0, clk_i, rst_ni)
  `KRK_ASSERT(no_start_in_reset, soft_reset_i |-> !start, clk_i, rst_ni)
  `KRK_ASSERT(no_drop_when_taken, (drop_d & take) == '0, clk_i, rst_ni)
  `KRK_ASSERT(no_drop_at_start, start && !Crowded |-> drop_d == '0, clk_i, rst_ni)

  // Packet selection
  channel_mask_t passed;
  assign passed = start ? candidate & ~take : '0;

  `KRK_ASSERT(take_is_candidate, (take & ~candidate) == '0, clk_i, rst_ni)
  `KRK_ASSERT(take_within_limit, $countones(take) <= PacketLimit, clk_i, rst_ni)
  `KRK_ASSERT(count_matches_take, start |-> 32'(count) == $countones(take), clk_i, rst_ni)
  `KRK_ASSERT(pass_only_when_full, passed != '0 |-> $countones(take) == PacketLimit, clk_i, rst_ni)
  `KRK_ASSERT(take_lowest, passed != '0 |-> (take & ~(lowest(passed) - 1'b1)) == '0, clk_i, rst_ni)
  `KRK_ASSERT(sop_with_valid, tx_sop_o |-> tx_valid_o, clk_i, rst_ni)

  // Header fields at the port
  `KRK_ASSERT(header_version, tx_sop_o |-> port_header.version == LINK_VERSION_W'(FORMAT_VERSION),
              clk_i, rst_ni)
  `KRK_ASSERT(header_reserved_zero, tx_sop_o |-> port_header.reserved == '0, clk_i, rst_ni)
  `KRK_ASSERT(header_sequence, tx_sop_o |-> port_header.seq_number + 1'b1 == seq_q, clk_i, rst_ni)
  `KRK_ASSERT(header_count,
              tx_sop_o |-> port_header.count != '0 && 32'(port_header.count) <= LINK_MAX_RESULTS,
              clk_i, rst_ni)
  `KRK_ASSERT(header_drop_field, tx_sop_o |-> port_header.drops == $past(header_drops), clk_i,
              rst_ni)
  `KRK_ASSERT_KNOWN(valid_known, tx_valid_o, clk_i, rst_ni)

endmodule
