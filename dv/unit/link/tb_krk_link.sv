// Feedback link testbench

module tb_krk_link
  import krk_pkg::*;
;

  localparam int NumChannels = N_CHANNELS;
  localparam longint WatchdogCycles = 400000;
  localparam logic [63:0] TsBase = 64'h0000_00a5_fffe_f000;
  localparam int DropW = $clog2(NumChannels + 1);
  localparam int Units = FORMAT_UNITS;
  localparam logic [7:0] Version = 8'd2;

  // Error sources {unit, instance} and causes
  localparam logic [8:0] SourceLinkRx = {4'h6, 5'd0};
  localparam logic [8:0] SourceLinkRxChannel = {4'h6, 5'd1};
  localparam logic [8:0] SourceLinkTx = {4'h7, 5'd0};
  localparam logic [7:0] CauseCrc = 8'h50;
  localparam logic [7:0] CauseFraming = 8'h51;
  localparam logic [7:0] CauseGap = 8'h52;
  localparam logic [7:0] CauseTxDrop = 8'h53;
  localparam logic [7:0] CauseVersion = 8'h54;
  localparam logic [7:0] CauseChannel = 8'h55;

  logic clk;
  logic rst_n;
  longint cyc;
  int errors;
  int checks;
  time_info_t time_info;
  epoch_t epoch;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------

  logic tx_enable;
  logic tx_soft_reset;
  logic [NumChannels-1:0] tx_mask;
  result_t local_result[NumChannels];
  logic tx_valid;
  logic tx_sop;
  logic [LINK_W-1:0] tx_data;
  logic [LINK_SEQ_W-1:0] tx_sequence;
  logic tx_packet;
  logic [DropW-1:0] tx_drop_count;
  error_event_t tx_error;

  logic rx_enable;
  logic rx_soft_reset;
  logic loopback;
  logic drive_valid;
  logic drive_sop;
  logic [LINK_W-1:0] drive_data;
  logic rx_valid;
  logic rx_sop;
  logic [LINK_W-1:0] rx_data;
  result_t remote[NumChannels];
  logic link_gap;
  logic rx_packet;
  logic rx_crc_error;
  logic rx_framing_error;
  logic rx_gap;
  logic rx_expect_valid;
  logic [LINK_SEQ_W-1:0] rx_expect;
  error_event_t rx_error;
  error_event_t rx_channel_error;

  krk_link_tx dut_tx (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enable_i     (tx_enable),
      .soft_reset_i (tx_soft_reset),
      .export_mask_i(tx_mask),
      .local_i      (local_result),
      .tx_valid_o   (tx_valid),
      .tx_sop_o     (tx_sop),
      .tx_data_o    (tx_data),
      .sequence_o   (tx_sequence),
      .packet_sent_o(tx_packet),
      .drop_count_o (tx_drop_count),
      .error_o      (tx_error)
  );

  assign rx_valid = loopback ? tx_valid : drive_valid;
  assign rx_sop   = loopback ? tx_sop : drive_sop;
  assign rx_data  = loopback ? tx_data : drive_data;

  krk_link_rx dut_rx (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_i         (time_info),
      .enable_i       (rx_enable),
      .soft_reset_i   (rx_soft_reset),
      .rx_valid_i     (rx_valid),
      .rx_sop_i       (rx_sop),
      .rx_data_i      (rx_data),
      .remote_o       (remote),
      .link_gap_o     (link_gap),
      .packet_ok_o    (rx_packet),
      .crc_error_o    (rx_crc_error),
      .framing_error_o(rx_framing_error),
      .gap_o          (rx_gap),
      .expect_valid_o (rx_expect_valid),
      .expect_o       (rx_expect),
      .error_o        (rx_error),
      .channel_error_o(rx_channel_error)
  );

  // CRC block on its own, for the vectors
  logic [LINK_CRC_W-1:0] crc_in;
  logic [LINK_W-1:0] crc_data;
  logic [LINK_CRC_W-1:0] crc_out;

  krk_crc16 dut_crc (
      .crc_i (crc_in),
      .data_i(crc_data),
      .crc_o (crc_out)
  );

  // Register windows of both builds
  reg_req_t reg_req[2];
  reg_rsp_t reg_rsp[2];
  logic [1:0] reg_tx_enable;
  logic [1:0] reg_tx_soft_reset;
  logic [NumChannels-1:0] reg_tx_mask[2];
  logic [1:0] reg_rx_enable;
  logic [1:0] reg_rx_soft_reset;
  logic reg_tx_packet;
  logic [DropW-1:0] reg_tx_drop;
  logic reg_rx_packet;
  logic reg_rx_crc;
  logic reg_rx_framing;
  logic reg_rx_gap;
  error_event_t reg_rx_error;
  error_event_t reg_rx_channel_error;

  for (genvar b = 0; b < 2; b++) begin : g_regs
    krk_link_regs #(
        .TX_PRESENT(b == 0)
    ) dut_regs (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .reg_req_i         (reg_req[b]),
        .reg_rsp_o         (reg_rsp[b]),
        .tx_enable_o       (reg_tx_enable[b]),
        .tx_soft_reset_o   (reg_tx_soft_reset[b]),
        .tx_export_mask_o  (reg_tx_mask[b]),
        .tx_packet_i       (reg_tx_packet),
        .tx_drop_count_i   (reg_tx_drop),
        .tx_sequence_i     (16'h1234),
        .rx_enable_o       (reg_rx_enable[b]),
        .rx_soft_reset_o   (reg_rx_soft_reset[b]),
        .rx_packet_i       (reg_rx_packet),
        .rx_crc_error_i    (reg_rx_crc),
        .rx_framing_error_i(reg_rx_framing),
        .rx_gap_i          (reg_rx_gap),
        .rx_expect_valid_i (1'b1),
        .rx_expect_i       (16'h00c3),
        .rx_error_i        (reg_rx_error),
        .rx_channel_error_i(reg_rx_channel_error)
    );
  end

  // ---------------------------------------------------------------------------
  // Clock, time and checks
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always_comb begin
    time_info.now = TsBase + 64'(cyc);
    time_info.epoch = epoch;
    time_info.load = 1'b0;
  end

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 40) begin
        $display("FAIL %s (cycle %0d)", what, cyc);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference CRC: byte table, bytes of a word sent most significant first
  // ---------------------------------------------------------------------------

  logic [15:0] crc_table[256];

  function automatic void build_crc_table();
    for (int n = 0; n < 256; n++) begin
      logic [15:0] value;
      value = 16'(n) << 8;
      for (int k = 0; k < 8; k++) begin
        value = value[15] ? (value << 1) ^ 16'h1021 : value << 1;
      end
      crc_table[n] = value;
    end
  endfunction

  function automatic logic [15:0] ref_crc(logic [63:0] words[$]);
    logic [15:0] crc;
    crc = 16'hffff;
    foreach (words[w]) begin
      for (int b = 7; b >= 0; b--) begin
        crc = (crc << 8) ^ crc_table[crc[15:8] ^ words[w][b*8+:8]];
      end
    end
    return crc;
  endfunction

  // ---------------------------------------------------------------------------
  // Transmitter model
  // ---------------------------------------------------------------------------

  typedef enum int {
    WordIdle,
    WordHeader,
    WordResult,
    WordTrailer
  } word_kind_e;

  word_kind_e m_tx_kind;
  logic [63:0] m_tx_word;
  logic [63:0] m_tx_packet_words[$];
  link_entry_t m_tx_send[$];
  link_entry_t m_tx_queue[NumChannels][$];
  longint m_tx_arrival[NumChannels][$];
  longint tx_longest_wait;
  logic [15:0] m_tx_seq;
  logic [NumChannels-1:0] m_tx_drop;
  int m_tx_unsent_drops;
  longint tx_drops_seen;
  longint tx_packets_seen;

  function automatic link_entry_t entry_of(result_t result);
    link_entry_t entry;
    entry = '0;
    entry.channel = result.tag[8:4];
    entry.serial = result.tag[3:0];
    entry.state = result.state;
    entry.flags = {
      result.flags.clip,
      result.flags.late,
      result.flags.sync,
      result.flags.invalid,
      result.flags.taint,
      result.flags.erasure
    };
    entry.open_time = result.open_time[14:0];
    return entry;
  endfunction

  function automatic void tx_model_reset();
    m_tx_kind = WordIdle;
    m_tx_word = '0;
    m_tx_packet_words.delete();
    m_tx_send.delete();
    for (int c = 0; c < NumChannels; c++) begin
      m_tx_queue[c].delete();
      m_tx_arrival[c].delete();
    end
    m_tx_seq = '0;
    m_tx_drop = '0;
    m_tx_unsent_drops = 0;
  endfunction

  task automatic tx_check();
    check(tx_valid == (m_tx_kind != WordIdle), $sformatf(
          "tx valid %0d, expected %0d", tx_valid, m_tx_kind != WordIdle));
    check(tx_sop == (m_tx_kind == WordHeader), "tx sop");
    if (m_tx_kind != WordIdle) begin
      check(tx_data == m_tx_word, $sformatf("tx word %h, expected %h", tx_data, m_tx_word));
    end
    check(tx_packet == (m_tx_kind == WordTrailer), "tx packet pulse");
    check(tx_sequence == m_tx_seq, "tx sequence");
    check(tx_error.valid == (m_tx_drop != '0), "tx drop record");
    if (m_tx_drop != '0) begin
      check(tx_error.source == SourceLinkTx && tx_error.cause == CauseTxDrop &&
                tx_error.detail == 43'(m_tx_drop), "tx drop record fields");
    end
    check(32'(tx_drop_count) == $countones(m_tx_drop), "tx drop count");
    if (tx_error.valid) tx_drops_seen += $countones(m_tx_drop);
    if (tx_packet) tx_packets_seen++;
  endtask

  // One cycle of the rules in the specification
  function automatic void tx_model_step();
    logic active;
    logic [NumChannels-1:0] arrive;
    logic [NumChannels-1:0] waiting;
    logic start;
    word_kind_e next_kind;
    logic [63:0] next_word;
    int header_count;

    active = tx_enable && !tx_soft_reset;
    for (int c = 0; c < NumChannels; c++) begin
      arrive[c]  = active && tx_mask[c] && local_result[c].valid;
      waiting[c] = m_tx_queue[c].size() != 0;
    end
    start = active && (m_tx_kind == WordIdle || m_tx_kind == WordTrailer) &&
        (arrive | waiting) != '0;
    m_tx_drop = '0;
    next_kind = WordIdle;
    next_word = '0;

    if (tx_soft_reset) begin
      m_tx_send.delete();
    end else if (m_tx_kind == WordHeader || m_tx_kind == WordResult) begin
      if (m_tx_send.size() != 0) begin
        link_entry_t first;
        link_entry_t second;
        first = m_tx_send.pop_front();
        second = m_tx_send.size() != 0 ? m_tx_send.pop_front() : '0;
        next_kind = WordResult;
        next_word = {first, second};
      end else begin
        next_kind = WordTrailer;
        next_word = 64'(ref_crc(m_tx_packet_words));
      end
    end else if (start) begin
      header_count = 0;
      // The lowest channels fill the packet and the others wait
      for (int c = 0; c < NumChannels; c++) begin
        if (header_count == LINK_MAX_RESULTS) break;
        if (waiting[c]) begin
          longint waited;
          waited = cyc - m_tx_arrival[c].pop_front();
          if (waited > tx_longest_wait) tx_longest_wait = waited;
          m_tx_send.push_back(m_tx_queue[c].pop_front());

          // The next result waits from the cycle in which it becomes the oldest
          if (m_tx_arrival[c].size() != 0) m_tx_arrival[c][0] = cyc;
          header_count++;
        end else if (arrive[c]) begin
          m_tx_send.push_back(entry_of(local_result[c]));
          arrive[c] = 1'b0;
          header_count++;
        end
      end
      next_kind = WordHeader;
      m_tx_packet_words.delete();
    end

    // Queue what was not sent, drop what does not fit
    for (int c = 0; c < NumChannels; c++) begin
      if (!active) begin
        m_tx_queue[c].delete();
        m_tx_arrival[c].delete();
      end else if (arrive[c]) begin
        if (m_tx_queue[c].size() < 2) begin
          m_tx_queue[c].push_back(entry_of(local_result[c]));
          m_tx_arrival[c].push_back(cyc);
        end else begin
          m_tx_drop[c] = 1'b1;
        end
      end
    end
    m_tx_unsent_drops = m_tx_unsent_drops + $countones(m_tx_drop);
    if (m_tx_unsent_drops > 255) m_tx_unsent_drops = 255;

    // A header carries every drop before its own port cycle
    if (next_kind == WordHeader) begin
      next_word = {m_tx_seq, 8'(header_count), 8'(m_tx_unsent_drops), Version, 24'h0};
      m_tx_unsent_drops = 0;
      m_tx_seq++;
    end

    if (next_kind == WordHeader || next_kind == WordResult) begin
      m_tx_packet_words.push_back(next_word);
    end
    m_tx_kind = next_kind;
    m_tx_word = next_word;
  endfunction

  // ---------------------------------------------------------------------------
  // Receiver model
  // ---------------------------------------------------------------------------

  typedef enum int {
    RxIdle,
    RxPacket,
    RxDiscard
  } rx_state_e;

  typedef struct {
    longint cycle;
    logic [Units-1:0] channels;
    link_entry_t entries[Units];
    logic [63:0] reference;
    logic gap;
  } release_t;

  typedef struct {
    longint cycle;
    logic [7:0] cause;
    logic [42:0] detail;
  } rx_event_t;

  rx_state_e m_rx_state;
  int m_rx_count;
  int m_rx_words_left;
  int m_rx_word_count;
  logic [15:0] m_rx_seq;
  logic [7:0] m_rx_drops;
  logic [7:0] m_rx_version;
  logic [63:0] m_rx_words[$];
  logic [Units-1:0] m_rx_slots;
  link_entry_t m_rx_entries[Units];
  logic m_rx_duplicate;
  logic m_rx_expect_valid;
  logic [15:0] m_rx_expect;
  logic m_rx_port_valid;
  logic m_rx_port_sop;
  logic [63:0] m_rx_port_data;
  logic [63:0] m_rx_port_time;
  release_t m_rx_releases[$];
  rx_event_t m_rx_events[$];
  rx_event_t m_rx_channel_events[$];
  longint rx_good_seen;
  longint rx_version_seen;
  longint rx_channel_drops_seen;
  longint rx_crc_seen;
  longint rx_framing_seen;
  longint rx_gap_seen;
  longint rx_results_seen;

  function automatic void rx_model_reset();
    m_rx_state = RxIdle;
    m_rx_slots = '0;
    m_rx_expect_valid = 1'b0;
    m_rx_expect = '0;
    m_rx_port_valid = 1'b0;
    m_rx_releases.delete();
    m_rx_events.delete();
    m_rx_channel_events.delete();
  endfunction

  // Latest cycle at or before the reference with the sent low bits
  function automatic logic [39:0] rebuild(logic [63:0] reference, logic [14:0] low);
    logic [63:0] open;
    open = reference;
    while (open[14:0] != low) open--;
    return open[39:0];
  endfunction

  task automatic rx_check();
    release_t expected;
    logic [Units-1:0] channels;
    logic gap;
    channels = '0;
    gap = 1'b0;
    if (m_rx_releases.size() != 0 && m_rx_releases[0].cycle == cyc) begin
      expected = m_rx_releases.pop_front();
      channels = expected.channels;
      gap = expected.gap;
    end
    check(link_gap == gap, $sformatf("link gap %0d, expected %0d", link_gap, gap));
    check(channels[Units-1:NumChannels] == '0, "model releases no absent channel");
    for (int c = 0; c < NumChannels; c++) begin
      check(remote[c].valid == channels[c], $sformatf(
            "remote %0d valid %0d, expected %0d", c, remote[c].valid, channels[c]));
      if (channels[c] && remote[c].valid) begin
        link_entry_t entry;
        result_t want;
        entry = expected.entries[c];
        want = '0;
        want.valid = 1'b1;
        want.tag = {5'(c), entry.serial};
        want.state = entry.state;
        want.flags.erasure = entry.flags.erasure;
        want.flags.taint = entry.flags.taint;
        want.flags.invalid = entry.flags.invalid;
        want.flags.sync = entry.flags.sync;
        want.flags.late = entry.flags.late;
        want.flags.clip = entry.flags.clip;
        want.flags.remote = 1'b1;
        want.epoch = time_info.epoch;
        want.open_time = rebuild(expected.reference, entry.open_time);
        check(remote[c] == want, $sformatf("remote %0d is %p, expected %p", c, remote[c], want));
        rx_results_seen++;
      end
    end
    if (m_rx_events.size() != 0 && m_rx_events[0].cycle == cyc) begin
      rx_event_t event_expected;
      event_expected = m_rx_events.pop_front();
      check(rx_error.valid && rx_error.source == SourceLinkRx &&
                rx_error.cause == event_expected.cause && rx_error.detail == event_expected.detail,
            $sformatf(
            "rx record %0d/%h/%h, expected cause %h detail %h", rx_error.valid, rx_error.cause,
            rx_error.detail, event_expected.cause, event_expected.detail));
      check(rx_crc_error == (event_expected.cause == CauseCrc), "crc counter pulse");
      check(rx_framing_error == (event_expected.cause == CauseFraming), "framing counter pulse");
      check(rx_gap == (event_expected.cause == CauseGap), "gap counter pulse");
    end else begin
      check(!rx_error.valid, $sformatf("unexpected rx record cause %h detail %h", rx_error.cause,
                                       rx_error.detail));
      check(!rx_crc_error && !rx_framing_error && !rx_gap, "unexpected rx counter pulse");
    end
    if (rx_error.valid) begin
      case (rx_error.cause)
        CauseCrc: rx_crc_seen++;
        CauseFraming: rx_framing_seen++;
        CauseVersion: rx_version_seen++;
        default: rx_gap_seen++;
      endcase
    end

    // Channel records come from the second source
    if (m_rx_channel_events.size() != 0 && m_rx_channel_events[0].cycle == cyc) begin
      rx_event_t event_expected;
      event_expected = m_rx_channel_events.pop_front();
      check(rx_channel_error.valid && rx_channel_error.source == SourceLinkRxChannel &&
                rx_channel_error.cause == CauseChannel &&
                rx_channel_error.detail == event_expected.detail, $sformatf(
            "rx channel record %0d/%h/%h/%h, expected detail %h", rx_channel_error.valid,
            rx_channel_error.source, rx_channel_error.cause, rx_channel_error.detail,
            event_expected.detail));
      rx_channel_drops_seen += longint'(event_expected.detail[36:32]);
    end else begin
      check(!rx_channel_error.valid, $sformatf(
            "unexpected rx channel record detail %h", rx_channel_error.detail));
    end
    if (rx_packet) rx_good_seen++;
    check(rx_expect_valid == m_rx_expect_valid, "rx expectation valid");
    if (m_rx_expect_valid) check(rx_expect == m_rx_expect, "rx expected sequence");
  endtask

  function automatic void rx_event(logic [7:0] cause, logic [42:0] detail);
    rx_event_t item;
    item.cycle = cyc + 1;
    item.cause = cause;
    item.detail = detail;
    m_rx_events.push_back(item);
  endfunction

  // Count the entries of absent channels and name the lowest
  function automatic void rx_channel_event(logic [Units-1:0] slots, logic [15:0] seq);
    rx_event_t item;
    int count;
    int lowest;
    count  = 0;
    lowest = -1;
    for (int c = NumChannels; c < Units; c++) begin
      if (slots[c]) begin
        count++;
        if (lowest < 0) lowest = c;
      end
    end
    if (count == 0) return;
    item.cycle = cyc + 1;
    item.cause = CauseChannel;
    item.detail = '0;
    item.detail[36:32] = 5'(count);
    item.detail[28:24] = 5'(lowest);
    item.detail[15:0] = seq;
    m_rx_channel_events.push_back(item);
  endfunction

  function automatic void rx_store(link_entry_t entry);
    if (m_rx_slots[entry.channel]) m_rx_duplicate = 1'b1;
    m_rx_slots[entry.channel] = 1'b1;
    m_rx_entries[entry.channel] = entry;
  endfunction

  // Process the word registered from the previous cycle, then register this one
  function automatic void rx_model_step(logic port_valid, logic port_sop, logic [63:0] port_data);
    logic active;
    active = rx_enable && !rx_soft_reset;

    // A release still in flight is lost when the receiver stops
    if (!active) begin
      m_rx_releases.delete();
    end

    if (!active) begin
      m_rx_state = RxIdle;
      m_rx_slots = '0;
      m_rx_expect_valid = 1'b0;
    end else if (m_rx_port_valid && m_rx_port_sop) begin
      logic [7:0] count;
      count = m_rx_port_data[47:40];
      if (m_rx_state == RxPacket) rx_event(CauseFraming, 43'(m_rx_word_count));
      if (count >= 1 && count <= 16) begin
        m_rx_state = RxPacket;
        m_rx_count = int'(count);
        m_rx_words_left = (int'(count) + 1) / 2;
        m_rx_word_count = 1;
        m_rx_seq = m_rx_port_data[63:48];
        m_rx_drops = m_rx_port_data[39:32];
        m_rx_version = m_rx_port_data[31:24];
        m_rx_words.delete();
        m_rx_words.push_back(m_rx_port_data);
        m_rx_slots = '0;
        m_rx_duplicate = 1'b0;
      end else begin
        if (m_rx_state != RxPacket) rx_event(CauseFraming, 43'd1);
        m_rx_state = RxDiscard;
      end
    end else if (m_rx_port_valid) begin
      if (m_rx_state == RxPacket) begin
        m_rx_word_count++;
        if (m_rx_words_left != 0) begin
          rx_store(m_rx_port_data[63:32]);
          if (!(m_rx_words_left == 1 && m_rx_count % 2 == 1)) rx_store(m_rx_port_data[31:0]);
          m_rx_words_left--;
          m_rx_words.push_back(m_rx_port_data);
        end else begin
          m_rx_state = RxIdle;
          if (m_rx_port_data[15:0] != ref_crc(m_rx_words)) begin
            rx_event(CauseCrc, 43'(m_rx_seq));
          end else if (m_rx_version != Version) begin
            rx_event(CauseVersion, 43'({m_rx_version, m_rx_seq}));
          end else if (m_rx_duplicate) begin
            rx_event(CauseFraming, 43'(m_rx_word_count));
          end else begin
            release_t item;
            rx_channel_event(m_rx_slots, m_rx_seq);
            item.cycle = cyc + 2;
            item.channels = m_rx_slots;
            item.channels[Units-1:NumChannels] = '0;
            item.entries = m_rx_entries;
            item.reference = m_rx_port_time;
            item.gap = m_rx_expect_valid && m_rx_seq != m_rx_expect || m_rx_drops != 0;
            if (item.gap) begin
              rx_event(CauseGap, 43'({m_rx_drops, m_rx_expect_valid ? m_rx_expect : m_rx_seq,
                                      m_rx_seq}));
            end
            m_rx_releases.push_back(item);
            m_rx_expect_valid = 1'b1;
            m_rx_expect = m_rx_seq + 1'b1;
          end
        end
      end else if (m_rx_state == RxIdle) begin
        rx_event(CauseFraming, 43'd0);
        m_rx_state = RxDiscard;
      end
    end else if (m_rx_state == RxPacket) begin
      rx_event(CauseFraming, 43'(m_rx_word_count));
      m_rx_state = RxDiscard;
    end else begin
      m_rx_state = RxIdle;
    end

    m_rx_port_valid = port_valid && active;
    m_rx_port_sop = port_sop;
    m_rx_port_data = port_data;
    m_rx_port_time = time_info.now;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  // Outputs of this cycle are checked, then the models take its inputs. The
  // checks and model steps run in a process of their own, because Verilator
  // copies the body of a task into each caller.
  event step;

  always @(step) begin
    tx_check();
    rx_check();
    tx_model_step();
    rx_model_step(rx_valid, rx_sop, rx_data);
  end

  task automatic tick();
    @(negedge clk);
    ->step;
    @(posedge clk);
    #1;
    cyc++;
    if (cyc > WatchdogCycles) begin
      $display("FAIL watchdog expired");
      $fatal(1);
    end
    for (int c = 0; c < NumChannels; c++) local_result[c] = '0;
    drive_valid = 1'b0;
    drive_sop   = 1'b0;
    drive_data  = '0;
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  // Wait until both sides are quiet
  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 8) begin
      logic busy;
      busy = m_tx_kind != WordIdle || m_rx_releases.size() != 0 || m_rx_events.size() != 0 ||
          m_rx_channel_events.size() != 0;
      for (int c = 0; c < NumChannels; c++) busy |= m_tx_queue[c].size() != 0;
      quiet = busy ? 0 : quiet + 1;
      tick();
    end
  endtask

  task automatic hard_reset();
    rst_n = 1'b0;
    tx_enable = 1'b0;
    tx_soft_reset = 1'b0;
    tx_mask = '0;
    rx_enable = 1'b0;
    rx_soft_reset = 1'b0;
    loopback = 1'b0;
    drive_valid = 1'b0;
    drive_sop = 1'b0;
    drive_data = '0;
    for (int c = 0; c < NumChannels; c++) local_result[c] = '0;
    reg_req = '{default: '0};
    reg_tx_packet = 1'b0;
    reg_tx_drop = '0;
    reg_rx_packet = 1'b0;
    reg_rx_crc = 1'b0;
    reg_rx_framing = 1'b0;
    reg_rx_gap = 1'b0;
    reg_rx_error = '0;
    reg_rx_channel_error = '0;
    repeat (3) @(posedge clk);
    #1;
    cyc++;
    rst_n = 1'b1;
    tx_model_reset();
    rx_model_reset();
    @(posedge clk);
    #1;
    cyc++;
  endtask

  // A local result of a channel, opened age cycles ago
  function automatic result_t make_result(int channel, int age);
    result_t result;
    result = '0;
    result.valid = 1'b1;
    result.tag = {5'(channel), 4'($urandom)};
    result.state = 2'($urandom_range(0, 2));
    result.flags = 10'($urandom) & 10'h07f;
    result.epoch = 2'($urandom);
    result.open_time = 40'(time_info.now - 64'(age));
    result.i = 24'($urandom);
    result.q = 24'($urandom);
    return result;
  endfunction

  // Packet words as the specification lays them out
  function automatic void build_packet(logic [15:0] seq, link_entry_t entries[$],
                                       output logic [63:0] words[$], input logic [7:0] drops = 8'h0,
                                       input logic [7:0] version = Version);
    words.delete();
    words.push_back({seq, 8'(entries.size()), drops, version, 24'h0});
    for (int k = 0; k < entries.size(); k += 2) begin
      words.push_back({entries[k], k + 1 < entries.size() ? entries[k+1] : 32'h0});
    end
    words.push_back(64'(ref_crc(words)));
  endfunction

  function automatic link_entry_t random_entry(int channel);
    link_entry_t entry;
    entry = link_entry_t'($urandom);
    entry.channel = 5'(channel);
    entry.state = 2'($urandom_range(0, 2));
    entry.open_time = 15'(time_info.now - 64'($urandom_range(0, 3000)));
    return entry;
  endfunction

  // Entries of distinct channels, present ones only or any of the format
  function automatic void random_entries(int count, output link_entry_t entries[$],
                                         input bit any_channel = 1'b0);
    int order[$];
    for (int c = 0; c < (any_channel ? Units : NumChannels); c++) order.push_back(c);
    order.shuffle();
    entries.delete();
    for (int k = 0; k < count && k < order.size(); k++) entries.push_back(random_entry(order[k]));
  endfunction

  task automatic send_words(logic [63:0] words[$]);
    foreach (words[w]) begin
      drive_valid = 1'b1;
      drive_sop = w == 0;
      drive_data = words[w];
      tick();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_crc();
    logic [63:0] words[$];
    logic [15:0] crc;
    logic [15:0] known_crc[5];
    logic [63:0] known_word[5];

    // Values from Python's binascii.crc_hqx with initial value 0xFFFF
    known_word = '{64'h0, 64'hffff_ffff_ffff_ffff, 64'h0123_4567_89ab_cdef,
                   64'h3132_3334_3536_3738, 64'h0};
    known_crc = '{16'h313e, 16'h97df, 16'h986b, 16'ha12b, 16'h0};
    $display("crc: known vectors");
    for (int k = 0; k < 4; k++) begin
      crc_in = 16'hffff;
      crc_data = known_word[k];
      #1;
      check(crc_out == known_crc[k], $sformatf("crc of %h is %h, expected %h", known_word[k],
                                               crc_out, known_crc[k]));
      words = {known_word[k]};
      check(ref_crc(words) == known_crc[k], "reference crc");
    end

    // Three words chained through the block
    words = {64'h0005_0100_0000_0000, 64'h1234_5678_dead_beef, 64'hcafe_f00d_0000_0000};
    crc = 16'hffff;
    foreach (words[w]) begin
      crc_in = crc;
      crc_data = words[w];
      #1;
      crc = crc_out;
    end
    check(crc == 16'h0476, $sformatf("chained crc %h", crc));

    $display("crc: 2000 random chains against the byte-table reference");
    for (int n = 0; n < 2000; n++) begin
      words.delete();
      crc = 16'hffff;
      for (int w = 0; w < $urandom_range(1, 10); w++) begin
        words.push_back({$urandom, $urandom});
        crc_in = crc;
        crc_data = words[w];
        #1;
        crc = crc_out;
      end
      check(crc == ref_crc(words), "random crc");
    end
  endtask

  task automatic test_tx_lone();
    $display("tx: a lone result starts a packet at once");
    tx_enable = 1'b1;
    tx_mask = '1;
    ticks(3);
    local_result[NumChannels-1] = make_result(NumChannels - 1, 100);
    check(!tx_valid, "port idle before the result");
    tick();
    check(tx_valid && tx_sop && tx_data[47:40] == 8'd1, "header in the cycle after the input");
    drain();
  endtask

  task automatic test_tx_burst();
    $display("tx: sixteen results in one cycle, a second result of two channels during the packet");
    for (int c = 0; c < NumChannels; c++) local_result[c] = make_result(c, 60);
    tick();
    check(tx_sop && tx_data[47:40] == 8'd16, "sixteen-result header");
    tick();
    local_result[3] = make_result(3, 59);
    tick();
    local_result[3] = make_result(3, 58);
    local_result[NumChannels-7] = make_result(NumChannels - 7, 58);
    tick();
    ticks(5);
    local_result[NumChannels-7] = make_result(NumChannels - 7, 40);
    tick();
    check(tx_valid && !tx_sop && m_tx_kind == WordTrailer, "trailer of the long packet");
    tick();
    check(tx_sop && tx_data[47:40] == 8'd2, "second packet takes channels 3 and 9");
    drain();
  endtask

  // Every channel at the peak rate: pairs of results one or two cycles apart,
  // at most two in any WINDOW_MIN - 1 cycles
  task automatic test_tx_peak();
    localparam int RoundCycles = WINDOW_MIN + 2;
    localparam longint WaitLimit = NumChannels > LINK_MAX_RESULTS ? 30 : 10;
    longint drops_before;
    $display("tx: peak result rate for %0d cycles, no drop expected", 120 * RoundCycles);
    drops_before = tx_drops_seen;
    tx_longest_wait = 0;
    loopback = 1'b1;
    rx_enable = 1'b1;
    for (int round = 0; round < 120; round++) begin
      int offset[NumChannels];
      foreach (offset[c]) offset[c] = round % 3 == 0 ? 0 : $urandom_range(0, 2);
      for (int k = 0; k < RoundCycles; k++) begin
        for (int c = 0; c < NumChannels; c++) begin
          if (k == offset[c] || (k == offset[c] + 1 + (c % 2))) begin
            local_result[c] = make_result(c, 48 + $urandom_range(0, 976));
          end
        end
        tick();
      end
    end
    drain();
    check(tx_drops_seen == drops_before, "no result dropped at the peak rate");
    $display("tx: longest wait of the oldest result of a channel %0d cycles", tx_longest_wait);
    check(tx_longest_wait <= WaitLimit, $sformatf(
          "an oldest result waited %0d cycles, more than %0d", tx_longest_wait, WaitLimit));
    loopback = 1'b0;
  endtask

  task automatic test_tx_flood();
    longint drops_before;
    $display("tx: a refused-result flood on four channels overflows and is counted");
    drops_before = tx_drops_seen;
    for (int k = 0; k < 60; k++) begin
      for (int c = NumChannels - 4; c < NumChannels; c++) local_result[c] = make_result(c, 5);
      tick();
    end
    drain();
    check(tx_drops_seen > drops_before, "drops counted");
  endtask

  // A drop while a long packet is on the port goes in the next header, and
  // the receiver flags the waits of that packet's release
  task automatic test_tx_drop_gap();
    int gaps;
    $display("tx: a dropped result is carried by the next header and raises link_gap");
    loopback = 1'b1;
    rx_enable = 1'b0;
    drain();
    rx_enable = 1'b1;
    for (int c = 0; c < NumChannels; c++) local_result[c] = make_result(c, 70);
    tick();
    check(tx_sop && tx_data[39:32] == 8'd0, "long packet carries no drop");
    for (int k = 0; k < 3; k++) begin
      local_result[2] = make_result(2, 69 - k);
      local_result[NumChannels-9] = make_result(NumChannels - 9, 69 - k);
      tick();
    end
    check(tx_error.valid && tx_error.detail == 43'h84, "drops of channels 2 and 7 reported");
    while (!tx_sop) tick();
    check(tx_data[47:40] == 8'd2 && tx_data[39:32] == 8'd2, $sformatf(
          "next header count %0d, drops %0d, expected 2 and 2", tx_data[47:40], tx_data[39:32]));
    gaps = 0;
    for (int k = 0; k < 12; k++) begin
      tick();
      if (link_gap) gaps++;
    end
    check(gaps == 1, $sformatf("link_gap raised %0d times after the drop, expected once", gaps));
    drain();

    $display("tx: a drop in the cycle of a header goes in the header after it");
    for (int c = 0; c < NumChannels; c++) local_result[c] = make_result(c, 70);
    tick();
    for (int k = 0; k < 2; k++) begin
      local_result[0] = make_result(0, 60 - k);
      tick();
    end
    while (!(tx_valid && !tx_sop && m_tx_kind == WordTrailer)) tick();
    local_result[0] = make_result(0, 50);
    tick();
    check(tx_sop && tx_data[39:32] == 8'd0, "header formed before the drop carries none");
    local_result[0] = make_result(0, 49);
    tick();
    check(tx_error.valid && tx_error.detail == 43'h1, "drop in the header cycle reported");
    while (!tx_sop) tick();
    check(tx_data[39:32] == 8'd1, $sformatf("drop field %0d, expected 1", tx_data[39:32]));
    drain();
    loopback = 1'b0;
  endtask

  // More channels with a result than a packet holds
  task automatic test_tx_crowded();
    localparam int Extra = NumChannels - LINK_MAX_RESULTS;
    localparam int TrailerOffset = LINK_MAX_RESULTS / 2 + 1;
    longint header_cycle;
    logic [Units-1:0] sent;

    $display("tx: %0d results in one cycle go in packets of %0d and %0d", NumChannels,
             LINK_MAX_RESULTS, Extra);
    loopback = 1'b1;
    rx_enable = 1'b1;
    drain();
    for (int c = 0; c < NumChannels; c++) local_result[c] = make_result(c, 80);
    tick();
    header_cycle = cyc;
    check(tx_sop && 32'(tx_data[47:40]) == LINK_MAX_RESULTS, "first header holds the limit");
    sent = '0;
    for (int w = 0; w < LINK_MAX_RESULTS / 2; w++) begin
      tick();
      sent[tx_data[63:59]] = 1'b1;
      sent[tx_data[31:27]] = 1'b1;
    end
    check(sent == Units'((64'(1) << LINK_MAX_RESULTS) - 1), $sformatf(
          "first packet has channels %h, expected the lowest", sent));
    tick();
    check(m_tx_kind == WordTrailer && cyc - header_cycle == 64'(TrailerOffset),
          "trailer after the last result word");
    tick();
    check(tx_sop && 32'(tx_data[47:40]) == Extra, "second header directly after the trailer");
    drain();

    $display("tx: the lowest %0d of %0d channels with a result, with gaps among them",
             LINK_MAX_RESULTS, LINK_MAX_RESULTS + 4);
    for (int c = 0; c < LINK_MAX_RESULTS + 4; c++) begin
      local_result[c < 6 ? c : c + Extra - 4] = make_result(c < 6 ? c : c + Extra - 4, 80);
    end
    tick();
    check(tx_sop && 32'(tx_data[47:40]) == LINK_MAX_RESULTS, "packet of the limit from a crowd");
    while (m_tx_kind != WordTrailer) tick();
    tick();
    check(tx_sop && tx_data[47:40] == 8'd4, "the four highest channels follow");
    drain();

    $display("tx: a passed-over channel drops in the start cycle and that header carries it");
    for (int c = 0; c < NumChannels; c++) local_result[c] = make_result(c, 80);
    tick();
    for (int c = 0; c < NumChannels; c++) local_result[c] = make_result(c, 79);
    tick();
    while (m_tx_kind != WordTrailer) tick();
    local_result[NumChannels-1] = make_result(NumChannels - 1, 60);
    tick();
    check(tx_sop && 32'(tx_data[47:40]) == LINK_MAX_RESULTS && tx_data[39:32] == 8'd1,
          $sformatf("header count %0d, drops %0d, expected %0d and 1", tx_data[47:40],
                    tx_data[39:32], LINK_MAX_RESULTS));
    check(tx_error.valid && tx_error.detail == 43'(64'(1) << (NumChannels - 1)),
          "drop of the highest channel reported");
    while (m_tx_kind != WordTrailer) tick();
    tick();
    check(tx_sop && 32'(tx_data[47:40]) == Extra && tx_data[39:32] == 8'd0,
          "third packet takes the passed-over channels and carries no drop");
    drain();
    loopback = 1'b0;
  endtask

  task automatic test_tx_controls();
    $display("tx: export mask, disable and software reset in mid-packet");
    tx_mask = NumChannels'((64'(1) << (NumChannels / 2)) - 1);
    for (int c = 0; c < NumChannels; c++) local_result[c] = make_result(c, 30);
    tick();
    check(32'(tx_data[47:40]) == NumChannels / 2, "only exported channels");
    tx_mask = '1;
    ticks(2);

    // Disable lets the packet finish and discards waiting results
    for (int c = 0; c < NumChannels; c++) local_result[c] = make_result(c, 30);
    tick();
    local_result[2] = make_result(2, 30);
    tx_enable = 1'b0;
    ticks(12);
    check(!tx_valid, "nothing sent while disabled");
    tx_enable = 1'b1;
    ticks(4);

    // Reset cuts the packet, and a result in the first cycle after it is sent
    for (int c = 0; c < NumChannels; c++) local_result[c] = make_result(c, 30);
    ticks(4);
    tx_soft_reset = 1'b1;
    tick();
    for (int c = 0; c < NumChannels; c++) local_result[c] = make_result(c, 30);
    ticks(5);
    check(!tx_valid, "port idle in reset");
    tx_soft_reset = 1'b0;
    local_result[NumChannels-1] = make_result(NumChannels - 1, 30);
    tick();
    check(tx_sop && tx_data[47:40] == 8'd1, "first result after the reset is sent");
    drain();
  endtask

  task automatic test_tx_random();
    $display("tx: 30000 random cycles into the receiver");
    loopback = 1'b1;
    rx_enable = 1'b1;
    for (int k = 0; k < 30000; k++) begin
      int chance;
      chance = (k / 3000) % 3 == 0 ? 2 : 10;
      for (int c = 0; c < NumChannels; c++) begin
        if ($urandom_range(0, 99) < chance) local_result[c] = make_result(c, $urandom_range(0, 1200));
      end
      if ($urandom_range(0, 999) == 0) tx_mask = NumChannels'($urandom);
      if ($urandom_range(0, 999) == 0) tx_mask = '1;
      if ($urandom_range(0, 1999) == 0) tx_enable = !tx_enable;
      if (!tx_enable && $urandom_range(0, 99) == 0) tx_enable = 1'b1;
      tx_soft_reset = $urandom_range(0, 2999) == 0 ? 1'b1 : tx_soft_reset && $urandom_range(0, 3) != 0;
      tick();
    end
    tx_enable = 1'b1;
    tx_soft_reset = 1'b0;
    tx_mask = '1;
    drain();
    loopback = 1'b0;
  endtask

  task automatic test_rx_directed();
    logic [63:0] words[$];
    logic [63:0] broken[$];
    link_entry_t entries[$];

    $display("rx: good packets, then the framing cases");
    rx_enable = 1'b1;
    tick();
    random_entries(16, entries);
    build_packet(16'h0100, entries, words);
    send_words(words);
    ticks(3);
    random_entries(3, entries);
    build_packet(16'h0101, entries, words);
    send_words(words);
    random_entries(1, entries);
    build_packet(16'h0102, entries, words);
    send_words(words);
    ticks(4);

    $display("rx: bad crc");
    random_entries(5, entries);
    build_packet(16'h0103, entries, words);
    words[2][7] = !words[2][7];
    send_words(words);
    ticks(2);

    $display("rx: sequence gap");
    random_entries(2, entries);
    build_packet(16'h0109, entries, words);
    send_words(words);
    ticks(2);

    $display("rx: sop inside a packet, then the new packet is good");
    random_entries(6, entries);
    build_packet(16'h010a, entries, broken);
    broken = broken[0:2];
    send_words(broken);
    random_entries(4, entries);
    build_packet(16'h010a, entries, words);
    send_words(words);
    ticks(2);

    $display("rx: sop inside a packet with a bad count");
    broken = broken[0:1];
    send_words(broken);
    drive_valid = 1'b1;
    drive_sop = 1'b1;
    drive_data = {16'h010b, 8'd17, 40'h0};
    tick();
    drive_valid = 1'b1;
    drive_data = 64'h1;
    tick();
    ticks(2);

    $display("rx: valid gap inside a packet, and the rest of it");
    random_entries(8, entries);
    build_packet(16'h010b, entries, words);
    send_words(words[0:2]);
    tick();
    for (int w = 3; w < words.size(); w++) begin
      drive_valid = 1'b1;
      drive_data  = words[w];
      tick();
    end
    ticks(2);

    $display("rx: counts 0 and 17 and their words");
    random_entries(2, entries);
    build_packet(16'h010b, entries, words);
    words[0][47:40] = 8'd0;
    send_words(words);
    tick();
    words[0][47:40] = 8'd17;
    send_words(words);
    tick();

    $display("rx: truncated packet");
    random_entries(9, entries);
    build_packet(16'h010b, entries, words);
    send_words(words[0:3]);
    ticks(3);

    $display("rx: stray words, two runs");
    for (int run = 0; run < 2; run++) begin
      for (int w = 0; w < 3; w++) begin
        drive_valid = 1'b1;
        drive_data  = {$urandom, $urandom};
        tick();
      end
      tick();
    end

    $display("rx: two entries of one channel");
    random_entries(4, entries);
    entries[3].channel = entries[1].channel;
    build_packet(16'h010b, entries, words);
    send_words(words);
    ticks(2);

    $display("rx: odd count ignores the second entry of the last word");
    random_entries(3, entries);
    build_packet(16'h010b, entries, words);
    words[2][31:0] = {entries[0].channel, 27'h1234567};
    words[3] = 64'(ref_crc(words[0:2]));
    send_words(words);
    ticks(4);

    $display("rx: back-to-back packets");
    for (int n = 0; n < 6; n++) begin
      random_entries($urandom_range(1, 16), entries);
      build_packet(16'h010c + 16'(n), entries, words);
      send_words(words);
    end
    ticks(4);

    $display("rx: a drop field with the expected number is a gap");
    random_entries(3, entries);
    build_packet(16'h0112, entries, words, 8'd3);
    send_words(words);
    ticks(4);

    $display("rx: a skipped number and a drop field count one gap");
    random_entries(5, entries);
    build_packet(16'h0120, entries, words, 8'd255);
    send_words(words);
    ticks(4);

    $display("rx: a drop field in the first packet without an expectation is a gap");
    rx_enable = 1'b0;
    tick();
    rx_enable = 1'b1;
    random_entries(2, entries);
    build_packet(16'h0400, entries, words, 8'd1);
    send_words(words);
    random_entries(2, entries);
    build_packet(16'h0401, entries, words);
    send_words(words);
    ticks(4);
  endtask

  task automatic test_rx_version();
    logic [63:0] words[$];
    link_entry_t entries[$];

    $display("rx: packets of versions 1, 0 and 255 are dropped, and the next good one is a gap");
    rx_enable = 1'b1;
    random_entries(3, entries);
    build_packet(16'h0600, entries, words);
    send_words(words);
    random_entries(4, entries);
    build_packet(16'h0601, entries, words, 8'h0, 8'd1);
    send_words(words);
    ticks(3);
    check(rx_expect_valid && rx_expect == 16'h0601, "version error keeps the expectation");
    build_packet(16'h0602, entries, words, 8'h0, 8'd0);
    send_words(words);
    build_packet(16'h0603, entries, words, 8'h0, 8'hff);
    send_words(words);
    random_entries(2, entries);
    build_packet(16'h0604, entries, words);
    send_words(words);
    ticks(4);

    $display("rx: a version error ahead of a duplicate, a CRC error ahead of a version error");
    random_entries(4, entries);
    entries[2].channel = entries[0].channel;
    build_packet(16'h0605, entries, words, 8'h0, 8'd1);
    send_words(words);
    random_entries(4, entries);
    build_packet(16'h0606, entries, words, 8'h0, 8'd1);
    words[1][40] = !words[1][40];
    send_words(words);
    ticks(3);

    $display("rx: without an expectation a version error sets none");
    rx_enable = 1'b0;
    tick();
    rx_enable = 1'b1;
    build_packet(16'h0700, entries, words, 8'h0, 8'd3);
    send_words(words);
    ticks(2);
    check(!rx_expect_valid, "no expectation after a version error");
    build_packet(16'h0702, entries, words);
    send_words(words);
    ticks(4);
  endtask

  task automatic test_rx_absent_channels();
    logic [63:0] words[$];
    link_entry_t entries[$];

    $display("rx: entries of channels %0d to %0d are dropped and the rest used", NumChannels,
             Units - 1);
    rx_enable = 1'b1;
    random_entries(4, entries);
    entries.push_back(random_entry(Units - 1));
    entries.push_front(random_entry(NumChannels));
    build_packet(16'h0800, entries, words);
    send_words(words);
    ticks(4);

    $display("rx: a packet of absent channels only is good and counted");
    entries.delete();
    for (int c = Units - 1; c >= NumChannels && entries.size() < 16; c -= 2) begin
      entries.push_back(random_entry(c));
    end
    build_packet(16'h0801, entries, words);
    send_words(words);
    ticks(4);

    $display("rx: dropped entries in a gap packet raise both records");
    random_entries(16, entries, 1'b1);
    build_packet(16'h0805, entries, words);
    send_words(words);
    ticks(4);

    $display("rx: two entries of one absent channel are a framing error");
    random_entries(3, entries);
    entries.push_back(random_entry(NumChannels + 1));
    entries.push_back(random_entry(NumChannels + 1));
    build_packet(16'h0806, entries, words);
    send_words(words);
    ticks(4);

    $display("rx: an absent channel whose low bits name a present one keeps that one's entry");
    entries.delete();
    entries.push_back(random_entry(1));
    entries.push_back(random_entry(NumChannels + 1));
    entries.push_back(random_entry(NumChannels + NumChannels / 2 + 1 < Units ?
                                   NumChannels + NumChannels / 2 + 1 : Units - 2));
    build_packet(16'h0807, entries, words);
    send_words(words);
    ticks(4);
  endtask

  task automatic test_rx_resets();
    logic [63:0] words[$];
    link_entry_t entries[$];

    $display("rx: software reset in mid-packet, header in the first cycle after it");
    random_entries(10, entries);
    build_packet(16'h0200, entries, words);
    send_words(words[0:2]);
    rx_soft_reset = 1'b1;
    send_words(words[3:$]);
    ticks(3);
    rx_soft_reset = 1'b0;
    random_entries(2, entries);
    build_packet(16'h0300, entries, words);
    send_words(words);
    ticks(4);

    $display("rx: reset in each cycle from the trailer to the release");
    for (int delay = 0; delay < 4; delay++) begin
      random_entries(4, entries);
      build_packet(16'h0301 + 16'(delay), entries, words);
      send_words(words[0:$-1]);
      drive_valid = 1'b1;
      drive_data  = words[$];
      for (int k = 0; k < delay; k++) tick();
      rx_soft_reset = 1'b1;
      tick();
      rx_soft_reset = 1'b0;
      ticks(4);
    end

    $display("rx: disabled receiver ignores a packet and keeps no expectation");
    rx_enable = 1'b0;
    random_entries(2, entries);
    build_packet(16'h0400, entries, words);
    send_words(words);
    rx_enable = 1'b1;
    build_packet(16'h0500, entries, words);
    send_words(words);
    ticks(4);
  endtask

  task automatic test_rx_random();
    logic [63:0] words[$];
    link_entry_t entries[$];
    logic [15:0] seq;

    $display("rx: 4000 random packets with errors, other versions, absent channels and resets");
    seq = 16'hfff0;
    for (int n = 0; n < 4000; n++) begin
      int kind;
      int version;
      kind = $urandom_range(0, 99);
      random_entries($urandom_range(1, 16), entries, kind >= 3 && kind < 13);
      if (kind < 3) entries[$] = random_entry(int'(entries[0].channel));
      version = kind >= 13 && kind < 16 ? $urandom_range(0, 255) : int'(Version);
      build_packet(seq, entries, words, kind >= 98 ? 8'($urandom_range(1, 255)) : 8'h0,
                   8'(version));
      seq = seq + 1'b1 + ($urandom_range(0, 49) == 0 ? 16'($urandom_range(1, 3)) : 16'h0);
      if (kind >= 80 && kind < 86) begin
        int w;
        int b;
        w = $urandom_range(0, words.size() - 1);
        b = $urandom_range(0, 63);
        words[w][b] = !words[w][b];
      end
      if (kind >= 86 && kind < 90) words = words[0:$urandom_range(0, words.size() - 2)];
      if (kind >= 90 && kind < 93) words[0][47:40] = $urandom_range(0, 1) != 0 ? 8'd0 : 8'($urandom_range(17, 255));
      if (kind >= 93 && kind < 96) void'(words.pop_front());
      if (kind == 96) rx_soft_reset = 1'b1;
      if (kind == 97) rx_enable = 1'b0;
      for (int w = 0; w < words.size(); w++) begin
        drive_valid = 1'b1;
        drive_sop = w == 0 && !(kind >= 93 && kind < 96);
        drive_data = words[w];
        tick();
        if (kind >= 96 && w == words.size() / 2) begin
          rx_soft_reset = 1'b0;
          rx_enable = 1'b1;
        end
      end
      rx_soft_reset = 1'b0;
      rx_enable = 1'b1;
      if ($urandom_range(0, 2) == 0) ticks($urandom_range(1, 3));
    end
    ticks(6);
  endtask

  // Register window of both builds
  task automatic reg_access(int build, bit write, logic [11:0] offset, logic [31:0] wdata,
                            output logic [31:0] rdata, output bus_resp_e resp);
    reg_req[build].valid = 1'b1;
    reg_req[build].write = write;
    reg_req[build].addr = 24'h006000 | 24'(offset);
    reg_req[build].wdata = wdata;
    tick();
    reg_req[build] = '0;
    check(reg_rsp[build].ack, "register ack");
    rdata = reg_rsp[build].rdata;
    resp  = reg_rsp[build].resp;
    tick();
  endtask

  task automatic test_regs();
    logic [31:0] rdata;
    bus_resp_e resp;
    logic [31:0] present;
    present = 32'((64'(1) << NumChannels) - 1);
    $display("regs: reset values, read and write, counters, drive-only transmitter");
    for (int build = 0; build < 2; build++) begin
      for (int offset = 0; offset < 'h48; offset += 4) begin
        reg_access(build, 1'b0, 12'(offset), '0, rdata, resp);
        if (offset <= 'h10 && offset != 'hc || offset >= 'h20 && offset <= 'h30 ||
            offset == 'h38 || offset == 'h3c) begin
          check(resp == RESP_OKAY && rdata == '0, $sformatf("reset value at %h", offset));
        end else if (offset == 'hc) begin
          check(rdata == (build == 0 ? 32'h1234 : 32'h0), "tx sequence");
        end else if (offset == 'h34) begin
          check(rdata == 32'h1_00c3, "rx sequence");
        end else begin
          check(resp == RESP_DECERR, $sformatf("decode error at %h", offset));
        end
      end
      reg_access(build, 1'b1, 12'h000, 32'h3, rdata, resp);
      reg_access(build, 1'b1, 12'h004, 32'h5a5a_beef, rdata, resp);
      reg_access(build, 1'b1, 12'h020, 32'h3, rdata, resp);
      check(reg_tx_enable[build] == (build == 0) && reg_tx_soft_reset[build] == (build == 0),
            "tx control");
      check(reg_tx_mask[build] == (build == 0 ? NumChannels'(32'h5a5a_beef) : '0), "export mask");
      check(reg_rx_enable[build] && reg_rx_soft_reset[build], "rx control");
      reg_access(build, 1'b0, 12'h004, '0, rdata, resp);
      check(rdata == (build == 0 ? 32'h5a5a_beef & present : 32'h0), $sformatf(
            "export mask reads back %h, absent channels as zero", rdata));
    end

    // Counters count, and a write clears ahead of a same-cycle increment
    reg_tx_packet = 1'b1;
    reg_tx_drop = DropW'(NumChannels);
    reg_rx_packet = 1'b1;
    reg_rx_gap = 1'b1;
    reg_rx_error = '{valid: 1'b1, source: SourceLinkRx, cause: ERR_LINK_VERSION, detail: '0};
    reg_rx_channel_error = '{
        valid: 1'b1,
        source: SourceLinkRxChannel,
        cause: ERR_LINK_CHANNEL,
        detail: 43'h0d_0000_0000
    };
    ticks(3);
    reg_req[0] = '{valid: 1'b1, write: 1'b1, addr: 24'h006024, wdata: '0};
    tick();
    reg_req[0] = '0;
    reg_tx_packet = 1'b0;
    reg_tx_drop = '0;
    reg_rx_packet = 1'b0;
    reg_rx_gap = 1'b0;
    reg_rx_error = '0;
    reg_rx_channel_error = '0;
    tick();

    // Only the version cause counts at 0x038
    reg_rx_error = '{valid: 1'b1, source: SourceLinkRx, cause: ERR_LINK_GAP, detail: '1};
    ticks(2);
    reg_rx_error = '0;
    reg_access(0, 1'b0, 12'h008, '0, rdata, resp);
    check(rdata == 32'd4, $sformatf("tx packet count %0d", rdata));
    reg_access(0, 1'b0, 12'h010, '0, rdata, resp);
    check(rdata == 32'(4 * NumChannels), $sformatf("tx drop count %0d", rdata));
    reg_access(0, 1'b0, 12'h024, '0, rdata, resp);
    check(rdata == 32'd0, $sformatf("rx packet count cleared, %0d", rdata));
    reg_access(0, 1'b0, 12'h030, '0, rdata, resp);
    check(rdata == 32'd4, $sformatf("rx gap count %0d", rdata));
    reg_access(1, 1'b0, 12'h008, '0, rdata, resp);
    check(rdata == 32'd0, "drive-only tx packet count");
    reg_access(1, 1'b0, 12'h030, '0, rdata, resp);
    check(rdata == 32'd4, "drive-only rx gap count");
    for (int build = 0; build < 2; build++) begin
      reg_access(build, 1'b0, 12'h038, '0, rdata, resp);
      check(rdata == 32'd4, $sformatf("rx version error count %0d", rdata));
      reg_access(build, 1'b0, 12'h03c, '0, rdata, resp);
      check(rdata == 32'd52, $sformatf("rx channel drop count %0d", rdata));
      reg_access(build, 1'b1, 12'h03c, '0, rdata, resp);
      reg_access(build, 1'b0, 12'h03c, '0, rdata, resp);
      check(rdata == 32'd0, "rx channel drop count cleared");
    end
  endtask

  initial begin
    cyc = 0;
    errors = 0;
    checks = 0;
    epoch = 2'd1;
    build_crc_table();
    hard_reset();

    test_crc();
    test_tx_lone();
    // The burst and drop cases time their inputs against a packet of sixteen
    if (NumChannels == LINK_MAX_RESULTS) begin
      test_tx_burst();
    end else begin
      $display("tx: burst and drop cases need %0d channels, run by the full-size bench",
               LINK_MAX_RESULTS);
    end
    test_tx_peak();
    test_tx_flood();
    if (NumChannels == LINK_MAX_RESULTS) test_tx_drop_gap();
    if (NumChannels > LINK_MAX_RESULTS) test_tx_crowded();
    test_tx_controls();
    test_rx_directed();
    test_rx_version();
    test_rx_absent_channels();
    test_rx_resets();
    test_rx_random();
    hard_reset();
    test_tx_random();
    test_regs();

    $display("tx packets %0d, drops %0d; rx good %0d, results %0d, crc %0d, framing %0d, gap %0d",
             tx_packets_seen, tx_drops_seen, rx_good_seen, rx_results_seen, rx_crc_seen,
             rx_framing_seen, rx_gap_seen);
    $display("rx version errors %0d, channel entries dropped %0d", rx_version_seen,
             rx_channel_drops_seen);
    check(rx_crc_seen > 0 && rx_framing_seen > 0 && rx_gap_seen > 0 && rx_version_seen > 0 &&
              rx_channel_drops_seen > 0, "every receive error seen");
    if (errors == 0) begin
      $display("PASS link: %0d checks", checks);
    end else begin
      $display("FAIL link: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
