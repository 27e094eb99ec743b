// Record path and result DMA testbench

module tb_krk_dma;

  import krk_pkg::*;

  localparam int NumChannels = N_CHANNELS;
  localparam int BufferDepth = 128;
  localparam int Watermark = 96;
  localparam int MaxBurst = 16;
  localparam int MaxOutstanding = 4;
  localparam longint PeakSpacing = WINDOW_MIN;
  localparam longint WatchdogCycles = 3_000_000;

  // Register offsets in the DMA window
  localparam logic [11:0] RegCtrl = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegBaseLo = 12'h008;
  localparam logic [11:0] RegBaseHi = 12'h00C;
  localparam logic [11:0] RegRingSize = 12'h010;
  localparam logic [11:0] RegHead = 12'h014;
  localparam logic [11:0] RegTail = 12'h018;
  localparam logic [11:0] RegDropCount = 12'h01C;
  localparam logic [11:0] RegCoalesceCount = 12'h020;
  localparam logic [11:0] RegCoalesceTimer = 12'h024;
  localparam logic [11:0] RegNotifyArm = 12'h028;
  localparam logic [11:0] RegPending = 12'h02C;
  localparam logic [11:0] RegRecordDropCount = 12'h030;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam logic [1:0] DecErr = 2'b11;

  localparam int CtrlEnable = 1;
  localparam int CtrlSoftReset = 2;

  // Sources of sent records, for the order check
  localparam int SourceRemote = NumChannels;
  localparam int SourceError = 2 * NumChannels;
  localparam int NumSources = SourceError + 1;

  logic clk;
  logic rst_n;

  result_t local_result[NumChannels];
  record_credit_t [NumChannels-1:0] local_credit;
  result_t remote_result[NumChannels];
  logic [NumChannels-1:0] remote_enable;
  logic error_valid;
  error_record_t error_record;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;

  logic awvalid;
  logic awready;
  logic [DMA_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [DMA_DATA_W-1:0] wdata;
  logic [DMA_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic [N_IRQ_CAUSES-1:0] irq_set;

  krk_dma #(
      .NumChannels(NumChannels),
      .BufferDepth(BufferDepth),
      .Watermark  (Watermark)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .local_i        (local_result),
      .local_credit_o (local_credit),
      .remote_i       (remote_result),
      .remote_enable_i(remote_enable),
      .error_valid_i  (error_valid),
      .error_record_i (error_record),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bresp_i  (bresp),
      .irq_set_o      (irq_set)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint cycle;
  int errors;
  int checks;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog expired at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(string message);
    $display("FAIL cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  task automatic expect_equal(string what, longint actual, longint expected);
    checks++;
    if (actual != expected) begin
      fail($sformatf("%s is %0d, expected %0d", what, actual, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference records, laid out from the record tables
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [126:0] body;
    int source;
    int sequence_number;
  } sent_t;

  sent_t sent[longint];
  int source_sent[NumSources];
  int source_seen[NumSources];
  int source_found[NumSources];
  longint next_id;
  longint found_records;
  longint overflow_sum;
  longint path_overflow_sum;
  longint sent_enabled;

  function automatic logic [126:0] result_body(result_t result, logic [2:0] rtype);
    logic [126:0] body;
    body = '0;
    body[126:124] = rtype;
    body[123:115] = result.tag;
    body[114:113] = result.state;
    body[112:103] = result.flags;
    body[102:101] = result.epoch;
    body[87:64] = result.i;
    body[63:40] = result.q;
    body[39:0] = result.open_time;
    return body;
  endfunction

  function automatic result_t make_result(int channel, longint id, logic remote);
    result_t result;
    result.valid = 1'b1;
    result.tag = {5'(channel), 4'($urandom)};
    result.state = 2'($urandom_range(0, 2));
    result.flags = 10'($urandom);
    result.flags.remote = remote;
    result.flags.timeout = 1'b0;
    result.flags.link_gap = 1'b0;
    result.epoch = 2'($urandom);
    result.open_time = 40'(id);
    result.i = 24'($urandom);
    result.q = 24'($urandom);

    // A remote result carries the link entry's flags and no IQ
    if (remote) begin
      result.flags.refused = 1'b0;
      result.i = '0;
      result.q = '0;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int local_mode;  // 0 none, 1 peak rate, 2 random
  int remote_mode;  // 0 none, 1 every third cycle on every channel, 2 random
  int error_mode;  // 0 none, 1 every cycle, 2 random
  int random_percent;
  bit model_enable;
  bit model_soft_reset;
  int oneshot_local[$];
  longint local_last[NumChannels];
  longint local_before_last[NumChannels];
  longint local_phase;
  longint remote_last[NumChannels];
  longint discarded;

  function automatic bit local_allowed(int channel);
    return cycle - local_before_last[channel] >= PeakSpacing && cycle != local_last[channel];
  endfunction

  task automatic record_sent(int source, logic [126:0] body, longint id);
    sent_t entry;
    entry.body = body;
    entry.source = source;
    entry.sequence_number = source_sent[source];
    source_sent[source]++;
    sent[id] = entry;
    sent_enabled++;
  endtask

  // Drive the inputs for the coming cycle, after the main thread has moved
  initial forever begin
    @(negedge clk);
    #1;
    if (rst_n) begin
      for (int c = 0; c < NumChannels; c++) begin
        logic send;
        send = 1'b0;
        case (local_mode)
          1: send = (cycle - local_phase) % PeakSpacing < 2;
          2: send = $urandom_range(0, 99) < random_percent;
          default: ;
        endcase
        foreach (oneshot_local[k]) begin
          if (oneshot_local[k] == c) begin
            send = 1'b1;
          end
        end
        send = send && local_allowed(c);
        local_result[c] = '0;
        if (send) begin
          local_result[c] = make_result(c, next_id, 1'b0);
          local_before_last[c] = local_last[c];
          local_last[c] = cycle;
          if (model_enable && !model_soft_reset) begin
            record_sent(c, result_body(local_result[c], 3'd1), next_id);
          end else if (model_enable) begin
            discarded++;
          end
          next_id++;
        end

        send = 1'b0;
        case (remote_mode)
          1: send = cycle % 3 == 0;
          2: send = $urandom_range(0, 99) < random_percent;
          default: ;
        endcase
        send = send && cycle - remote_last[c] >= 3;
        remote_result[c] = '0;
        if (send) begin
          remote_last[c] = cycle;
          remote_result[c] = make_result(c, next_id, 1'b1);
          if (remote_enable[c] && model_enable && !model_soft_reset) begin
            record_sent(SourceRemote + c, result_body(remote_result[c], 3'd2), next_id);
          end else if (remote_enable[c] && model_enable) begin
            discarded++;
          end
          next_id++;
        end
      end
      oneshot_local.delete();

      error_valid = 1'b0;
      case (error_mode)
        1: error_valid = 1'b1;
        2: error_valid = $urandom_range(0, 99) < random_percent;
        default: ;
      endcase
      error_record = '0;
      if (error_valid) begin
        error_record.rtype = REC_ERROR;
        error_record.source = 9'($urandom);
        error_record.cause = error_cause_e'(8'h10);
        error_record.detail = {11'd0, 32'($urandom)};
        error_record.time_stamp = 64'(next_id);
        if (model_enable && !model_soft_reset) begin
          record_sent(SourceError, error_record[126:0], next_id);
        end else if (model_enable) begin
          discarded++;
        end
        next_id++;
      end
    end
  end

  task automatic stop_stimulus();
    local_mode  = 0;
    remote_mode = 0;
    error_mode  = 0;
    @(negedge clk);
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // AXI4 slave memory
  // ---------------------------------------------------------------------------

  typedef struct {
    longint address;
    longint beats;
  } burst_t;

  typedef struct {
    logic [DMA_DATA_W-1:0] data;
    logic last;
  } beat_t;

  typedef struct {
    longint due;
    logic [1:0] resp;
    longint beats;
  } response_t;

  logic [DMA_DATA_W-1:0] memory[longint];
  burst_t aw_queue[$];
  beat_t w_queue[$];
  response_t b_queue[$];
  int aw_ready_percent;
  int w_ready_percent;
  int b_delay_min;
  int b_delay_max;
  int bursts_answered;
  int error_burst;  // burst number answered with error_resp, -1 for none
  logic [1:0] error_resp;
  int outstanding;
  int max_outstanding;
  int aw_count;
  longint beats_addressed;
  longint acked_records;
  longint ring_base;
  longint ring_size;
  bit slave_error_seen;

  // Check an address against the ring, in issue order
  task automatic check_address(longint address, longint beats);
    longint expected;
    expected = ring_base + (beats_addressed % ring_size) * 16;
    checks++;
    if (address != expected) begin
      fail($sformatf("burst address %h, expected %h", address, expected));
    end
    if (beats < 1 || beats > MaxBurst) begin
      fail($sformatf("burst of %0d beats", beats));
    end
    if ((address % 4096) / 16 + beats > 256) begin
      fail($sformatf("burst at %h of %0d beats crosses a 4 KB boundary", address, beats));
    end
    if (address + beats * 16 > ring_base + longint'(ring_size) * 16) begin
      fail($sformatf("burst at %h of %0d beats crosses the ring end", address, beats));
    end
    beats_addressed += beats;
  endtask

  // Drive ready and response for this cycle, then take its handshakes
  initial forever begin
    @(negedge clk);
    #2;
    awready = rst_n && $urandom_range(0, 99) < aw_ready_percent;
    wready  = rst_n && $urandom_range(0, 99) < w_ready_percent;
    if (rst_n && b_queue.size() > 0 && b_queue[0].due <= cycle) begin
      bvalid = 1'b1;
      bresp  = b_queue[0].resp;
    end else begin
      bvalid = 1'b0;
      bresp  = Okay;
    end
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      outstanding = 0;
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        burst.address = longint'(awaddr);
        burst.beats = longint'(awlen) + 1;
        if (awsize != 3'd4 || awburst != 2'b01) begin
          fail($sformatf("burst size %0d type %0d", awsize, awburst));
        end
        check_address(burst.address, burst.beats);
        aw_queue.push_back(burst);
        aw_count++;
        outstanding++;
        if (outstanding > max_outstanding) begin
          max_outstanding = outstanding;
        end
        if (outstanding > MaxOutstanding) begin
          fail($sformatf("%0d bursts outstanding", outstanding));
        end
      end
      if (wvalid && wready) begin
        beat_t beat;
        beat.data = wdata;
        beat.last = wlast;
        if (wstrb != '1) begin
          fail("partial write strobe");
        end
        w_queue.push_back(beat);
      end
      if (bvalid && bready) begin
        response_t response;
        response = b_queue.pop_front();
        outstanding--;
        if (response.resp == Okay && !slave_error_seen) begin
          acked_records += response.beats;
        end else if (response.resp != Okay) begin
          slave_error_seen = 1'b1;
        end
      end

      // Complete a burst once its address and all its data have arrived
      if (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        burst_t burst;
        response_t response;
        burst = aw_queue.pop_front();
        for (int k = 0; k < burst.beats; k++) begin
          beat_t beat;
          beat = w_queue.pop_front();
          if (beat.last != (k == burst.beats - 1)) begin
            fail($sformatf("wlast %0d on beat %0d of %0d", beat.last, k, burst.beats));
          end
          memory[(burst.address>>4)+longint'(k)] = beat.data;
        end
        response.due = cycle + longint'($urandom_range(b_delay_min, b_delay_max));
        response.resp = bursts_answered == error_burst ? error_resp : Okay;
        response.beats = burst.beats;
        bursts_answered++;
        b_queue.push_back(response);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt causes
  // ---------------------------------------------------------------------------

  longint notify_cycles[$];
  int dma_error_pulses;
  int record_drop_pulses;

  initial forever begin
    @(negedge clk);
    #2;
    if (rst_n) begin
      if (irq_set[IRQ_NOTIFY]) begin
        notify_cycles.push_back(cycle);
      end
      if (irq_set[IRQ_DMA_ERROR]) begin
        dma_error_pulses++;
      end
      if (irq_set[IRQ_RECORD_DROP]) begin
        record_drop_pulses++;
      end
      if ((irq_set & ~N_IRQ_CAUSES'(1 << IRQ_NOTIFY | 1 << IRQ_DMA_ERROR |
                                     1 << IRQ_RECORD_DROP)) != '0) begin
        fail($sformatf("unexpected causes %b", irq_set));
      end
    end
  end

  // Every local result that reaches the record path comes back as one credit
  longint credit_sum[NumChannels];
  longint local_arrivals[NumChannels];

  initial forever begin
    @(posedge clk);
    if (rst_n) begin
      for (int c = 0; c < NumChannels; c++) begin
        credit_sum[c] += longint'(local_credit[c]);
        if (local_result[c].valid) local_arrivals[c]++;
        if (credit_sum[c] > local_arrivals[c]) begin
          fail($sformatf("channel %0d has %0d credits for %0d results", c, credit_sum[c],
                         local_arrivals[c]));
          credit_sum[c] = local_arrivals[c];
        end
      end
    end
  end

  // At the peak local rate local results never wait on a full buffer
  bit watch_local_stall;
  bit local_stall_seen;

  initial forever begin
    @(negedge clk);
    if (rst_n && watch_local_stall && dut.u_record_path.local_pending != '0 && !dut.u_record_path.buffer_space && !local_stall_seen) begin
      fail("local results wait on a full record buffer");
      local_stall_seen = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Register access, one at a time
  // ---------------------------------------------------------------------------

  bit bus_busy;

  task automatic reg_access(input bit write, input logic [11:0] offset, input logic [31:0] data,
                            output logic [31:0] rdata, output logic [1:0] resp);
    while (bus_busy) begin
      @(negedge clk);
    end
    bus_busy = 1'b1;
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr = WIN_DMA | REG_ADDR_W'(offset);
    reg_req.wdata = data;
    @(negedge clk);
    reg_req = '0;
    if (!reg_rsp.ack) begin
      fail($sformatf("no answer at offset %h", offset));
    end
    rdata = reg_rsp.rdata;
    resp = reg_rsp.resp;
    bus_busy = 1'b0;
  endtask

  task automatic reg_write(logic [11:0] offset, logic [31:0] data, logic [1:0] expected = Okay);
    logic [31:0] rdata;
    logic [1:0] resp;
    reg_access(1'b1, offset, data, rdata, resp);
    checks++;
    if (resp != expected) begin
      fail($sformatf("write of %h at %h answered %b, expected %b", data, offset, resp, expected));
    end
  endtask

  task automatic reg_read(logic [11:0] offset, output logic [31:0] data);
    logic [1:0] resp;
    reg_access(1'b0, offset, '0, data, resp);
    if (resp != Okay) begin
      fail($sformatf("read at %h answered %b", offset, resp));
    end
  endtask

  task automatic expect_reg(string what, logic [11:0] offset, longint expected);
    logic [31:0] value;
    reg_read(offset, value);
    expect_equal(what, longint'(value), expected);
  endtask

  // ---------------------------------------------------------------------------
  // Host consumer of the ring
  // ---------------------------------------------------------------------------

  bit consumer_on;
  bit consumer_active;
  int consumer_pause;
  longint host_tail;
  bit host_phase;
  longint last_overflow_count;
  longint last_path_overflow_count;
  int overflow_records;

  // An overflow record at an index of 15 modulo 16 was written alone
  bit turn_check_on;
  bit alone_before;
  int turns_taken;
  int turns_missed;

  // Check one ring record against the sent records
  task automatic check_record(logic [DMA_DATA_W-1:0] record);
    longint id;
    logic [2:0] rtype;
    checks++;
    if (record[127] != host_phase) begin
      fail($sformatf("record at %0d has phase %0d, expected %0d", host_tail, record[127],
                     host_phase));
    end
    rtype = record[126:124];

    // Follow the turns of the buffered records
    if (turn_check_on && alone_before) begin
      if (rtype == 3'd5) begin
        turns_missed++;
      end else begin
        turns_taken++;
      end
    end
    alone_before = rtype == 3'd5 && host_tail % 16 == 15;
    if (rtype == 3'd5) begin
      if (record[123:64] != '0 || record[63:0] == '0) begin
        fail($sformatf("overflow record %h", record));
      end
      overflow_sum += longint'(record[31:0]);
      path_overflow_sum += longint'(record[63:32]);
      overflow_records++;
      last_overflow_count = longint'(record[31:0]);
      last_path_overflow_count = longint'(record[63:32]);
      return;
    end
    id = rtype == 3'd4 ? longint'(record[63:0]) : longint'(record[39:0]);
    if (!sent.exists(id)) begin
      fail($sformatf("record %h was never sent or is written twice", record));
      return;
    end
    if (sent[id].body != record[126:0]) begin
      fail($sformatf("record %h, expected body %h", record, sent[id].body));
    end
    if (sent[id].sequence_number < source_seen[sent[id].source]) begin
      fail($sformatf("record of source %0d out of order", sent[id].source));
    end
    source_seen[sent[id].source] = sent[id].sequence_number + 1;
    source_found[sent[id].source]++;
    sent.delete(id);
    found_records++;
  endtask

  // Check the ring up to HEAD without handing the space back
  task automatic read_ring();
    logic [31:0] head;
    reg_read(RegHead, head);
    while (host_tail != longint'(head)) begin
      longint index;
      index = (ring_base >> 4) + host_tail;
      if (!memory.exists(index)) begin
        fail($sformatf("ring index %0d below HEAD was never written", host_tail));
      end else begin
        check_record(memory[index]);
      end
      host_tail++;
      if (host_tail == ring_size) begin
        host_tail  = 0;
        host_phase = !host_phase;
      end
    end
  endtask

  // Read the ring up to HEAD and hand the space back
  task automatic consume();
    read_ring();
    reg_write(RegTail, 32'(host_tail));
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (consumer_on && rst_n) begin
        consumer_active = 1'b1;
        consume();
        consumer_active = 1'b0;
        repeat (consumer_pause) @(negedge clk);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scenario helpers
  // ---------------------------------------------------------------------------

  task automatic hard_reset();
    consumer_on = 1'b0;
    while (consumer_active || bus_busy) begin
      @(negedge clk);
    end
    rst_n = 1'b0;
    reg_req = '0;
    local_mode = 0;
    remote_mode = 0;
    error_mode = 0;
    remote_enable = '0;
    model_enable = 1'b0;
    model_soft_reset = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      local_result[c] = '0;
      remote_result[c] = '0;
      local_last[c] = -1000;
      remote_last[c] = -1000;
      local_before_last[c] = -1000;
    end
    error_valid = 1'b0;
    error_record = '0;
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_delay_min = 1;
    b_delay_max = 1;
    error_burst = -1;
    error_resp = SlvErr;
    bursts_answered = 0;
    max_outstanding = 0;
    aw_count = 0;
    beats_addressed = 0;
    acked_records = 0;
    slave_error_seen = 1'b0;
    memory.delete();
    sent.delete();
    source_sent = '{default: 0};
    source_seen = '{default: 0};
    source_found = '{default: 0};
    found_records = 0;
    overflow_sum = 0;
    path_overflow_sum = 0;
    overflow_records = 0;
    turn_check_on = 1'b0;
    alone_before = 1'b0;
    turns_taken = 0;
    turns_missed = 0;
    credit_sum = '{default: 0};
    local_arrivals = '{default: 0};
    sent_enabled = 0;
    discarded = 0;
    host_tail = 0;
    host_phase = 1'b1;
    notify_cycles.delete();
    dma_error_pulses = 0;
    record_drop_pulses = 0;
    consumer_pause = 0;
    repeat (3) @(negedge clk);

    // Check that no response is taken in reset
    expect_equal("bready in reset", longint'(bready), 0);
    rst_n = 1'b1;
    @(negedge clk);
    expect_equal("bready after reset", longint'(bready), 1);
  endtask

  task automatic setup_ring(longint base, longint size);
    ring_base = base;
    ring_size = size;
    reg_write(RegBaseLo, base[31:0]);
    reg_write(RegBaseHi, base[63:32]);
    reg_write(RegRingSize, 32'(size));
    beats_addressed = 0;
    host_tail = 0;
    host_phase = 1'b1;
  endtask

  task automatic enable_dma();
    reg_write(RegCtrl, CtrlEnable);
    model_enable = 1'b1;
  endtask

  // Wait until the DMA is idle and the host has read everything
  task automatic drain(longint limit = 200_000);
    logic [31:0] status;
    logic [31:0] head;
    longint start;
    start = cycle;
    stop_stimulus();
    forever begin
      repeat (20) @(negedge clk);
      reg_read(RegStatus, status);
      reg_read(RegHead, head);
      if (!status[1] && longint'(head) == host_tail && aw_queue.size() == 0 &&
          b_queue.size() == 0)
        break;
      if (!consumer_on) begin
        consume();
      end
      if (cycle - start > limit) begin
        fail("the DMA did not drain");
        break;
      end
    end
  endtask

  // Every record that entered is in the ring or counted as dropped
  task automatic check_accounting(string name, bit expect_no_drop);
    logic [31:0] drops;
    logic [31:0] record_drops;
    reg_read(RegDropCount, drops);
    reg_read(RegRecordDropCount, record_drops);
    $display("%s: %0d sent, %0d in the ring, %0d dropped on the ring, %0d in the record path",
             name, sent_enabled, found_records, drops, record_drops);
    for (int c = 0; c < NumChannels; c++) begin
      expect_equal($sformatf("%s: credits of channel %0d", name, c), credit_sum[c],
                   local_arrivals[c]);
    end
    expect_equal({name, ": records sent"}, sent_enabled, found_records + longint'(drops) +
                 longint'(record_drops));
    expect_equal({name, ": records missing"}, longint'(sent.size()), longint'(drops) +
                 longint'(record_drops));
    if (expect_no_drop) begin
      foreach (sent[id]) begin
        $display("%s: record %0d of source %0d is missing", name, id, sent[id].source);
      end
      expect_equal({name, ": ring drops"}, longint'(drops), 0);
      expect_equal({name, ": record path drops"}, longint'(record_drops), 0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  task automatic test_registers();
    logic [31:0] value;
    logic [31:0] bad_sizes[8] = '{0, 1, 8, 15, 17, 48, 32'h0020_0000, 32'h8000_0000};
    $display("dma: register window after reset");
    hard_reset();
    expect_reg("CTRL after reset", RegCtrl, 0);
    expect_reg("STATUS after reset", RegStatus, 0);
    expect_reg("RING_SIZE after reset", RegRingSize, 16);
    expect_reg("HEAD after reset", RegHead, 0);
    expect_reg("TAIL after reset", RegTail, 0);
    expect_reg("PENDING after reset", RegPending, 0);
    expect_reg("DROP_COUNT after reset", RegDropCount, 0);

    $display("dma: ring set-up writes");
    reg_write(RegBaseLo, 32'h1234_5678);
    expect_reg("RING_BASE_LO low bits", RegBaseLo, 32'h1234_5000);
    reg_write(RegBaseHi, 32'h0000_00AB);
    expect_reg("RING_BASE_HI", RegBaseHi, 32'hAB);
    foreach (bad_sizes[k]) begin
      reg_write(RegRingSize, bad_sizes[k], SlvErr);
    end
    expect_reg("RING_SIZE after refused writes", RegRingSize, 16);
    reg_write(RegRingSize, 32'h0010_0000);
    expect_reg("RING_SIZE of 2^20", RegRingSize, 32'h0010_0000);
    reg_write(RegRingSize, 64);
    expect_reg("RING_SIZE", RegRingSize, 64);
    reg_write(RegTail, 1, SlvErr);
    expect_reg("TAIL after a write beyond HEAD", RegTail, 0);
    reg_write(RegTail, 0);
    reg_write(RegCoalesceCount, 32'hDEAD_BEEF);
    expect_reg("COALESCE_COUNT", RegCoalesceCount, 32'hDEAD_BEEF);
    reg_write(RegCoalesceTimer, 32'h0BAD_CAFE);
    expect_reg("COALESCE_TIMER", RegCoalesceTimer, 32'h0BAD_CAFE);
    expect_reg("NOTIFY_ARM reads zero", RegNotifyArm, 0);

    $display("dma: unmapped offsets");
    begin
      logic [1:0] resp;
      reg_access(1'b0, 12'h034, '0, value, resp);
      expect_equal("response at 0x034", longint'(resp), longint'(DecErr));
      reg_access(1'b1, 12'hFFC, 32'h1, value, resp);
      expect_equal("response at 0xFFC", longint'(resp), longint'(DecErr));
    end

    $display("dma: set-up refused while enabled");
    reg_write(RegCtrl, CtrlEnable);
    reg_write(RegRingSize, 32, SlvErr);
    reg_write(RegBaseLo, 32'h1000, SlvErr);
    reg_write(RegBaseHi, 32'h1, SlvErr);
    expect_reg("RING_SIZE kept", RegRingSize, 64);
    expect_reg("CTRL", RegCtrl, CtrlEnable);
    reg_write(RegCtrl, 0);
    repeat (50) @(negedge clk);
    expect_equal("bursts while idle", aw_count, 0);
  endtask

  // Several laps of small rings with the phase bit and the address splits
  task automatic test_wrap(longint base, longint size, int percent, int cycles);
    $display("dma: ring of %0d records at %h, %0d%% ready, %0d cycles", size, base, percent,
             cycles);
    hard_reset();
    aw_ready_percent = percent;
    w_ready_percent = percent;
    b_delay_min = 1;
    b_delay_max = 12;
    setup_ring(base, size);
    enable_dma();
    consumer_on = 1'b1;
    consumer_pause = 5;
    remote_enable = 16'hA5A5;
    random_percent = 2;
    local_mode = 2;
    remote_mode = 2;
    error_mode = 2;
    repeat (cycles) @(negedge clk);
    drain();
    check_accounting("wrap", 1'b0);
    if (size >= 256) begin
      expect_reg("ring drops of a large ring", RegDropCount, 0);
      for (int c = 0; c < NumChannels; c++) begin
        expect_equal($sformatf("local results of channel %0d in the ring", c), source_found[c],
                     source_sent[c]);
      end
    end
    expect_equal("head laps", beats_addressed, acked_records);
    if (beats_addressed < 2 * size) begin
      fail($sformatf("only %0d records for a ring of %0d", beats_addressed, size));
    end
  endtask

  // Long response delays keep four bursts outstanding
  task automatic test_outstanding();
    $display("dma: four bursts outstanding");
    hard_reset();
    b_delay_min = 60;
    b_delay_max = 80;
    setup_ring(64'h0000_0000_0004_0000, 4096);
    enable_dma();
    consumer_on = 1'b1;
    random_percent = 30;
    local_mode = 2;
    repeat (4000) @(negedge clk);
    drain();
    check_accounting("outstanding", 1'b0);
    expect_equal("most bursts outstanding", max_outstanding, MaxOutstanding);
  endtask

  // The peak local rate with one beat per cycle loses no local result
  task automatic test_peak(bit with_others);
    $display("dma: peak local rate%s", with_others ? " with remote results and errors" : "");
    hard_reset();
    b_delay_min = 2;
    b_delay_max = 6;
    setup_ring(64'h0000_0001_0000_0000, 8192);
    enable_dma();
    consumer_on = 1'b1;
    local_phase = cycle + 3;
    local_mode = 1;
    watch_local_stall = !with_others;
    local_stall_seen = 1'b0;
    if (with_others) begin
      remote_enable = '1;
      remote_mode = 1;
      error_mode = 1;
    end
    repeat (20 * PeakSpacing) @(negedge clk);
    watch_local_stall = 1'b0;
    drain();
    check_accounting(with_others ? "peak with others" : "peak", !with_others);
    for (int c = 0; c < NumChannels; c++) begin
      expect_equal($sformatf("local results of channel %0d in the ring", c), source_found[c],
                   source_sent[c]);
    end
  endtask

  // A full ring drops records, then writes the overflow record first
  task automatic test_full_ring();
    logic [31:0] drops;
    $display("dma: full ring, drops and the overflow record");
    hard_reset();
    b_delay_min = 1;
    b_delay_max = 4;
    setup_ring(64'h0000_0000_0010_0000, 32);
    enable_dma();
    random_percent = 3;
    local_mode = 2;
    error_mode = 2;
    repeat (1500) @(negedge clk);
    expect_reg("PENDING of a full ring", RegPending, 31);
    reg_read(RegDropCount, drops);
    if (drops == 0) begin
      fail("no drops on a full ring");
    end
    local_mode = 0;
    error_mode = 0;
    repeat (100) @(negedge clk);
    reg_read(RegDropCount, drops);
    consume();
    if (overflow_records != 0) begin
      fail("overflow record before space freed");
    end
    local_mode = 2;
    repeat (200) @(negedge clk);
    consume();
    expect_equal("overflow records after space freed", overflow_records, 1);
    expect_equal("overflow count", last_overflow_count, longint'(drops));
    consumer_on = 1'b1;
    repeat (1000) @(negedge clk);
    drain();
    check_accounting("full ring", 1'b0);
    reg_read(RegDropCount, drops);
    expect_equal("overflow counts against DROP_COUNT", overflow_sum, longint'(drops));
  endtask

  // An error response stops the DMA until its software reset
  task automatic test_error_response(logic [1:0] resp);
    logic [31:0] value;
    longint acked;
    longint aw_before;
    $display("dma: %s response", resp == SlvErr ? "SLVERR" : "DECERR");
    hard_reset();
    b_delay_min = 1;
    b_delay_max = 20;
    error_burst = 7;
    error_resp = resp;
    setup_ring(64'h0000_0000_0020_0000, 1024);
    enable_dma();
    random_percent = 4;
    local_mode = 2;
    wait (slave_error_seen);
    repeat (100) @(negedge clk);
    aw_before = aw_count;
    acked = acked_records;
    repeat (500) @(negedge clk);
    expect_equal("bursts after the error", aw_count, aw_before);
    reg_read(RegStatus, value);
    expect_equal("STATUS error", longint'(value[0]), 1);
    expect_equal("DMA_ERROR causes", dma_error_pulses, 1);
    expect_reg("HEAD frozen at the acknowledged records", RegHead, acked % 1024);
    reg_read(RegDropCount, value);
    if (value == 0) begin
      fail("records after the error are not counted");
    end

    $display("dma: software reset after the error");
    local_mode = 0;
    repeat (5) @(negedge clk);
    reg_write(RegCtrl, CtrlEnable | CtrlSoftReset);
    model_soft_reset = 1'b1;
    repeat (10) @(negedge clk);
    expect_reg("STATUS in software reset", RegStatus, 0);
    expect_reg("HEAD in software reset", RegHead, 0);
    reg_write(RegCtrl, CtrlEnable);
    model_soft_reset = 1'b0;
    expect_reg("STATUS after software reset", RegStatus, 0);
    error_burst = -1;
    slave_error_seen = 1'b0;
    beats_addressed = 0;
    acked_records = 0;
    host_tail = 0;
    host_phase = 1'b1;
    sent.delete();
    sent_enabled = 0;
    found_records = 0;
    source_seen = '{default: 0};
    source_found = '{default: 0};
    source_sent = '{default: 0};
    reg_write(RegDropCount, 0);
    reg_write(RegRecordDropCount, 0);
    consumer_on = 1'b1;
    local_mode = 2;
    repeat (2000) @(negedge clk);
    drain();
    check_accounting("after error", 1'b1);
  endtask

  // Software reset in mid-burst, then an access in the first cycle after it
  task automatic test_soft_reset();
    logic [31:0] value;
    longint aw_at_reset;
    longint discard_before;
    $display("dma: software reset in mid-burst");
    hard_reset();
    aw_ready_percent = 40;
    w_ready_percent = 30;
    b_delay_min = 5;
    b_delay_max = 30;
    setup_ring(64'h0000_0000_0030_0000, 256);
    enable_dma();
    consumer_on = 1'b1;
    random_percent = 20;
    local_mode = 2;
    error_mode = 2;
    wait (outstanding >= 2 && wvalid && !wready);
    @(negedge clk);
    consumer_on = 1'b0;
    wait (!bus_busy);
    discard_before = discarded;
    reg_write(RegCtrl, CtrlEnable | CtrlSoftReset);
    model_soft_reset = 1'b1;

    // Count from the write: a burst, an overflow burst too, may start before it
    aw_at_reset = aw_count + (awvalid ? 1 : 0);
    repeat (200) @(negedge clk);
    local_mode = 0;
    error_mode = 0;
    repeat (100) @(negedge clk);
    if (aw_count > aw_at_reset) begin
      fail("a burst started in software reset");
    end
    expect_equal("bursts left outstanding", outstanding, 0);
    expect_equal("data beats left over", w_queue.size(), 0);
    expect_reg("HEAD in software reset", RegHead, 0);
    expect_reg("PENDING in software reset", RegPending, 0);
    reg_read(RegDropCount, value);
    expect_equal("records counted in software reset", longint'(value), discarded -
                 discard_before);

    // Release, then a register access and a record in the first cycle
    reg_req.valid = 1'b1;
    reg_req.write = 1'b1;
    reg_req.addr  = WIN_DMA | REG_ADDR_W'(RegCtrl);
    reg_req.wdata = CtrlEnable;
    @(negedge clk);
    reg_req = '0;
    model_soft_reset = 1'b0;
    sent.delete();
    sent_enabled = 0;
    found_records = 0;
    source_seen = '{default: 0};
    source_found = '{default: 0};
    source_sent = '{default: 0};
    beats_addressed = 0;
    acked_records = 0;
    host_tail = 0;
    host_phase = 1'b1;
    oneshot_local.push_back(3);
    expect_reg("HEAD in the first cycle after software reset", RegHead, 0);
    reg_write(RegDropCount, 0);
    reg_write(RegRecordDropCount, 0);
    aw_ready_percent = 100;
    w_ready_percent = 100;
    repeat (60) @(negedge clk);
    expect_reg("HEAD after the first record", RegHead, 1);
    consume();
    expect_equal("first record after reset found", found_records, 1);
    consumer_on = 1'b1;
    local_mode = 2;
    repeat (1000) @(negedge clk);
    drain();
    check_accounting("after software reset", 1'b1);
  endtask

  // Disable, remote enables and the error watermark
  task automatic test_record_path();
    logic [31:0] value;
    $display("dma: records while disabled are neither kept nor counted");
    hard_reset();
    setup_ring(64'h0000_0000_0040_0000, 1024);
    remote_enable = '1;
    random_percent = 20;
    local_mode = 2;
    remote_mode = 2;
    error_mode = 2;
    repeat (300) @(negedge clk);
    stop_stimulus();
    expect_equal("bursts while disabled", aw_count, 0);
    expect_reg("DROP_COUNT while disabled", RegDropCount, 0);
    expect_reg("RECORD_DROP_COUNT while disabled", RegRecordDropCount, 0);

    $display("dma: remote results only of enabled channels");
    enable_dma();
    consumer_on = 1'b1;
    remote_enable = 16'h00F0;
    random_percent = 5;
    remote_mode = 2;
    repeat (1000) @(negedge clk);
    drain();
    check_accounting("remote enables", 1'b1);
    for (int c = 0; c < NumChannels; c++) begin
      if (c < 4 || c >= 8) begin
        expect_equal($sformatf("remote records of disabled channel %0d", c),
                     source_sent[SourceRemote+c], 0);
      end
    end

    $display("dma: error records dropped past the watermark keep room for local results");
    consumer_on = 1'b0;
    aw_ready_percent = 0;
    remote_mode = 0;
    error_mode = 1;
    repeat (300) @(negedge clk);
    reg_read(RegRecordDropCount, value);
    if (value == 0) begin
      fail("no error record dropped past the watermark");
    end
    if (record_drop_pulses == 0) begin
      fail("no RECORD_DROP cause");
    end
    local_phase = cycle + 3;
    local_mode  = 1;
    repeat (8) @(negedge clk);
    local_mode = 0;
    repeat (100) @(negedge clk);
    error_mode = 0;
    aw_ready_percent = 100;
    consumer_on = 1'b1;
    drain();
    check_accounting("watermark", 1'b0);
    reg_read(RegRecordDropCount, value);
    expect_equal("watermark: record path drops in overflow records", path_overflow_sum,
                 longint'(value));
    for (int c = 0; c < NumChannels; c++) begin
      expect_equal($sformatf("local results of channel %0d past the watermark", c),
                   source_found[c], source_sent[c]);
    end
  endtask

  // A slave that stalls longer than the buffer holds: local results are lost
  // in the record path, and overflow records bring every loss to the ring
  task automatic test_slave_stall();
    logic [31:0] drops;
    logic [31:0] record_drops;
    $display("dma: stalled slave, record path drops reach the ring");
    hard_reset();
    b_delay_min = 2;
    b_delay_max = 6;
    setup_ring(64'h0000_0000_0080_0000, 4096);
    enable_dma();
    remote_enable = '1;
    consumer_on = 1'b1;
    for (int round = 0; round < 3; round++) begin
      aw_ready_percent = 0;
      local_phase = cycle + 3;
      local_mode = 1;
      remote_mode = 1;
      error_mode = 1;
      repeat (300 + 37 * round) @(negedge clk);
      aw_ready_percent = 100;
      repeat (150 + 11 * round) @(negedge clk);
    end
    drain();
    check_accounting("stalled slave", 1'b0);
    reg_read(RegDropCount, drops);
    reg_read(RegRecordDropCount, record_drops);
    if (record_drops == 0) begin
      fail("no record dropped in the record path");
    end
    expect_equal("stalled slave: ring drops", longint'(drops), 0);
    expect_equal("stalled slave: record path drops in overflow records", path_overflow_sum,
                 longint'(record_drops));
    $display("stalled slave: %0d overflow records count %0d record path drops",
             overflow_records, path_overflow_sum);
  endtask

  // The record path drops all the time, so every burst is led by an overflow
  // record, and a burst that starts at an index of 15 modulo 16 holds the
  // overflow record alone. The next burst must carry the buffered records.
  task automatic test_buffered_turn();
    logic [31:0] drops;
    logic [31:0] record_drops;
    $display("dma: buffered records take their turn after an overflow record alone");
    hard_reset();
    b_delay_min = 1;
    b_delay_max = 3;
    setup_ring(64'h0000_0000_00A0_0000, 256);
    enable_dma();
    remote_enable = '1;
    consumer_on = 1'b1;
    turn_check_on = 1'b1;
    local_phase = cycle + 3;
    local_mode = 1;
    remote_mode = 1;
    error_mode = 1;
    repeat (4000) @(negedge clk);
    drain();
    turn_check_on = 1'b0;
    check_accounting("buffered turn", 1'b0);
    reg_read(RegDropCount, drops);
    reg_read(RegRecordDropCount, record_drops);
    $display("buffered turn: %0d overflow records alone followed by records, %0d by another",
             turns_taken, turns_missed);
    expect_equal("buffered turn: ring drops", longint'(drops), 0);
    if (record_drops == 0) begin
      fail("buffered turn: no record dropped in the record path");
    end
    if (turns_taken == 0) begin
      fail("buffered turn: no overflow record alone before a burst of records");
    end
    expect_equal("buffered turn: overflow records right after one alone", turns_missed, 0);
    expect_equal("buffered turn: record path drops in overflow records", path_overflow_sum,
                 longint'(record_drops));
  endtask

  // Wait until STATUS busy reads 0
  task automatic wait_not_busy(string what);
    logic [31:0] status;
    longint start;
    start = cycle;
    forever begin
      reg_read(RegStatus, status);
      if (!status[1]) break;
      if (cycle - start > 20_000) begin
        fail({what, ": STATUS busy does not clear"});
        break;
      end
      repeat (10) @(negedge clk);
    end
  endtask

  // Fill a ring of 16 with the host stopped, faster than drops empty the
  // buffer, so records are dropped both on the ring and in the record path
  task automatic fill_ring(longint base);
    hard_reset();
    setup_ring(base, 16);
    enable_dma();
    remote_enable = '1;
    random_percent = 20;
    local_mode = 2;
    remote_mode = 1;
    error_mode = 1;
    repeat (400) @(negedge clk);
    stop_stimulus();
    reg_write(RegCtrl, 0);
    model_enable = 1'b0;
  endtask

  // Check the record at a ring index against an expected overflow record
  task automatic expect_overflow_at(string what, longint base, longint index, longint ring_count,
                                    longint path_count);
    logic [DMA_DATA_W-1:0] record;
    if (!memory.exists((base >> 4) + index)) begin
      fail($sformatf("%s: ring index %0d was never written", what, index));
      return;
    end
    record = memory[(base>>4)+index];
    expect_equal({what, ": record type"}, longint'(record[126:124]), 5);
    expect_equal({what, ": ring count"}, longint'(record[31:0]), ring_count);
    expect_equal({what, ": record path count"}, longint'(record[63:32]), path_count);
  endtask

  // Drops counted before a ring set-up lead the first burst into the new ring.
  // No record is behind the overflow record, so it waits for enable while the
  // set-up writes come a few cycles apart.
  task automatic test_setup_keeps_counts();
    logic [31:0] drops;
    logic [31:0] record_drops;
    longint ring_expected;
    longint path_expected;
    longint aw_before;
    longint new_base;
    $display("dma: ring set-up with overflow counts pending");
    new_base = 64'h0000_0001_00B0_0000;
    fill_ring(64'h0000_0000_0090_0000);
    wait_not_busy("set-up with counts");
    expect_reg("PENDING of the full ring", RegPending, 15);

    // Work out the counts that no overflow record has reported
    read_ring();
    reg_read(RegDropCount, drops);
    reg_read(RegRecordDropCount, record_drops);
    ring_expected = longint'(drops) - overflow_sum;
    path_expected = longint'(record_drops) - path_overflow_sum;
    $display("set-up with counts: %0d ring drops and %0d record path drops pending",
             ring_expected, path_expected);
    if (ring_expected == 0 || path_expected == 0) begin
      fail("set-up with counts: a count is not pending before the set-up");
    end
    aw_before = aw_count;

    // Write the set-up a few cycles apart with enable clear
    ring_base = new_base;
    ring_size = 64;
    beats_addressed = 0;
    host_tail = 0;
    host_phase = 1'b1;
    reg_write(RegBaseLo, new_base[31:0]);
    repeat (6) @(negedge clk);
    expect_reg("STATUS between the set-up writes", RegStatus, 0);
    reg_write(RegBaseHi, new_base[63:32]);
    repeat (6) @(negedge clk);
    reg_write(RegRingSize, 64);
    repeat (40) @(negedge clk);
    expect_equal("set-up with counts: bursts before enable", aw_count, aw_before);
    expect_reg("HEAD before enable", RegHead, 0);
    expect_reg("STATUS before enable", RegStatus, 0);

    // Enable with no traffic, so the overflow record goes alone to index 0
    $display("set-up with counts: enable with the overflow record pending");
    enable_dma();
    repeat (40) @(negedge clk);
    expect_equal("set-up with counts: bursts after enable", aw_count, aw_before + 1);
    expect_reg("HEAD after the overflow burst", RegHead, 1);
    expect_overflow_at("set-up with counts, index 0", new_base, 0, ring_expected, path_expected);
    overflow_records = 0;
    consume();
    expect_equal("overflow records in the new ring", overflow_records, 1);

    // Check that traffic into the new ring loses nothing
    consumer_on = 1'b1;
    random_percent = 3;
    local_mode = 2;
    repeat (2000) @(negedge clk);
    drain();
    check_accounting("set-up with counts", 1'b0);
    reg_read(RegDropCount, drops);
    reg_read(RegRecordDropCount, record_drops);
    expect_equal("set-up with counts: ring drops reported", overflow_sum, longint'(drops));
    expect_equal("set-up with counts: record path drops reported", path_overflow_sum,
                 longint'(record_drops));
  endtask

  // With enable clear, an overflow record with records behind it in the buffer
  // starts as soon as the ring has space, and one with none behind it waits.
  task automatic test_overflow_while_disabled();
    logic [31:0] drops;
    logic [31:0] record_drops;
    logic [31:0] status;
    logic [DMA_DATA_W-1:0] record;
    longint base;
    longint aw_before;
    longint position;
    $display("dma: overflow records with enable clear");
    base = 64'h0000_0000_00C0_0000;
    fill_ring(base);

    // Hand the full ring back while the buffer still holds records
    reg_read(RegStatus, status);
    if (!status[1]) begin
      fail("overflow with enable clear: the buffer is empty before the ring is handed back");
    end
    consume();
    position = host_tail;
    wait_not_busy("overflow with enable clear");

    // Expect the overflow record first and a buffered record after it
    reg_read(RegRecordDropCount, record_drops);
    if (!memory.exists((base >> 4) + position)) begin
      fail("overflow with enable clear: no burst started after the ring was handed back");
    end else begin
      record = memory[(base>>4)+position];
      expect_equal("overflow with enable clear: first record type", longint'(record[126:124]), 5);
      expect_equal("overflow with enable clear: record path count", longint'(record[63:32]),
                   longint'(record_drops) - path_overflow_sum);
      record = memory[(base>>4)+(position+1)%16];
      if (record[126:124] == 3'd5) begin
        fail("overflow with enable clear: no buffered record follows the overflow record");
      end
    end
    read_ring();
    expect_reg("PENDING of the refilled ring", RegPending, 15);

    // Hand the ring back again with the buffer empty, and expect no burst
    reg_read(RegDropCount, drops);
    if (longint'(drops) == overflow_sum) begin
      fail("overflow with enable clear: no ring drop after the refill");
    end
    aw_before = aw_count;
    position  = host_tail;
    reg_write(RegTail, 32'(host_tail));
    repeat (40) @(negedge clk);
    expect_equal("overflow with enable clear: bursts with the buffer empty", aw_count, aw_before);
    expect_reg("STATUS with the overflow record held", RegStatus, 0);

    // Enable, and expect the held overflow record alone
    reg_read(RegRecordDropCount, record_drops);
    enable_dma();
    repeat (40) @(negedge clk);
    expect_equal("overflow with enable clear: bursts after enable", aw_count, aw_before + 1);
    expect_overflow_at("overflow with enable clear, after enable", base, position,
                       longint'(drops) - overflow_sum, longint'(record_drops) - path_overflow_sum);
    drain();
    check_accounting("overflow with enable clear", 1'b0);
    reg_read(RegDropCount, drops);
    reg_read(RegRecordDropCount, record_drops);
    expect_equal("overflow with enable clear: ring drops reported", overflow_sum, longint'(drops));
    expect_equal("overflow with enable clear: record path drops reported", path_overflow_sum,
                 longint'(record_drops));
  endtask

  // Wait for an acknowledged record count, then note the cycle
  task automatic wait_acked(longint count, output longint at);
    while (acked_records < count) begin
      @(posedge clk);
    end
    at = cycle;
  endtask

  // Notification by count, by timer and by an arm with records pending
  task automatic test_notify();
    longint at;
    longint fired;
    $display("dma: notification by count");
    hard_reset();
    setup_ring(64'h0000_0000_0050_0000, 256);
    reg_write(RegCoalesceCount, 5);
    reg_write(RegCoalesceTimer, 100_000);
    enable_dma();
    reg_write(RegNotifyArm, 1);
    for (int k = 0; k < 4; k++) begin
      oneshot_local.push_back(k);
      repeat (60) @(negedge clk);
    end
    expect_equal("notifications below the count", notify_cycles.size(), 0);
    oneshot_local.push_back(9);
    wait_acked(5, at);
    repeat (10) @(negedge clk);
    expect_equal("notifications at the count", notify_cycles.size(), 1);
    if (notify_cycles.size() == 1 && (notify_cycles[0] < at || notify_cycles[0] > at + 3)) begin
      fail($sformatf("count notification at %0d, fifth record at %0d", notify_cycles[0], at));
    end
    oneshot_local.push_back(10);
    repeat (60) @(negedge clk);
    expect_equal("notifications once disarmed", notify_cycles.size(), 1);

    $display("dma: notification by timer");
    consume();
    notify_cycles.delete();
    reg_write(RegCoalesceTimer, 200);
    reg_write(RegNotifyArm, 1);
    repeat (20) @(negedge clk);
    oneshot_local.push_back(11);
    wait_acked(7, at);
    repeat (300) @(negedge clk);
    expect_equal("timer notifications", notify_cycles.size(), 1);
    if (notify_cycles.size() == 1) begin
      fired = notify_cycles[0] - at;
      if (fired < 200 || fired > 203) begin
        fail($sformatf("timer notification %0d cycles after the record", fired));
      end
    end

    $display("dma: arm with records pending fires at once");
    notify_cycles.delete();
    oneshot_local.push_back(12);
    wait_acked(8, at);
    repeat (5) @(negedge clk);
    at = cycle;
    reg_write(RegNotifyArm, 1);
    repeat (5) @(negedge clk);
    expect_equal("notifications of an arm with records pending", notify_cycles.size(), 1);
    if (notify_cycles.size() == 1 && notify_cycles[0] > at + 3) begin
      fail($sformatf("arm at %0d fired at %0d", at, notify_cycles[0]));
    end

    $display("dma: arm racing the record that makes PENDING non-zero");
    reg_write(RegCoalesceCount, 1);
    reg_write(RegCoalesceTimer, 100_000);
    for (int offset = 0; offset < 12; offset++) begin
      longint acked_before;
      consume();
      notify_cycles.delete();
      acked_before = acked_records;
      oneshot_local.push_back(offset % NumChannels);
      repeat (offset) @(negedge clk);
      reg_write(RegNotifyArm, 1);
      repeat (40) @(negedge clk);
      expect_equal($sformatf("notifications with the arm %0d cycles after the record", offset),
                   notify_cycles.size(), 1);
      expect_equal("record acknowledged", acked_records, acked_before + 1);
    end
    drain();
    check_accounting("notify", 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string scenario;
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "all";
    end
    errors = 0;
    checks = 0;
    cycle = 0;
    bus_busy = 1'b0;
    next_id = 1;
    local_phase = 0;
    rst_n = 1'b0;

    if (scenario == "all" || scenario == "directed" || scenario == "registers") begin
      test_registers();
    end
    if (scenario == "all" || scenario == "directed" || scenario == "wrap") begin
      test_wrap(64'h0000_0000_0000_0000, 16, 100, 3000);
      test_wrap(64'h0000_0000_FFFF_E000, 1024, 70, 6000);
    end
    if (scenario == "all" || scenario == "directed" || scenario == "outstanding") begin
      test_outstanding();
    end
    if (scenario == "all" || scenario == "directed" || scenario == "peak") begin
      test_peak(1'b0);
      test_peak(1'b1);
    end
    if (scenario == "all" || scenario == "directed" || scenario == "full") begin
      test_full_ring();
    end
    if (scenario == "all" || scenario == "directed" || scenario == "error") begin
      test_error_response(SlvErr);
      test_error_response(DecErr);
    end
    if (scenario == "all" || scenario == "directed" || scenario == "soft_reset") begin
      test_soft_reset();
    end
    if (scenario == "all" || scenario == "directed" || scenario == "record_path") begin
      test_record_path();
    end
    if (scenario == "all" || scenario == "directed" || scenario == "stall") begin
      test_slave_stall();
    end
    if (scenario == "all" || scenario == "directed" || scenario == "turn") begin
      test_buffered_turn();
    end
    if (scenario == "all" || scenario == "directed" || scenario == "notify") begin
      test_notify();
    end
    if (scenario == "all" || scenario == "directed" || scenario == "setup") begin
      test_setup_keeps_counts();
      test_overflow_while_disabled();
    end
    if (scenario == "all" || scenario == "random") begin
      test_wrap(64'h0000_0000_0060_0000, 64, 60, 20000);
      test_wrap(64'h0000_7FFF_FFFF_F000, 512, 85, 20000);
      test_wrap(64'h0000_0000_0070_0000, 16, 40, 10000);
    end

    if (errors == 0) begin
      $display("PASS dma: %0d checks in %0d cycles", checks, cycle);
    end else begin
      $display("FAIL dma: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
