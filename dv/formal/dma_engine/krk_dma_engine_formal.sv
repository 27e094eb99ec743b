// DMA engine proof harness

module krk_dma_engine_formal
  import krk_pkg::*;
#(
    parameter int BufferDepth = 4,
    parameter int RingIndexW = 8,
    parameter int MaxRing = 16,
    parameter int MaxBurst = 2,
    parameter int MaxOutstanding = 2,
    parameter int BurstWait = 2,
    parameter int DropW = 2,
    parameter int SlaveWait = 1,
    parameter int DeliveryBound = 18,
    parameter bit PathDrops = 1,
    localparam int BufferCountW = $clog2(BufferDepth + 1),
    localparam int PageW = 12
) (
    input logic                      clk_i,
    input logic                      enable_i,
    input logic                      soft_reset_i,
    input logic                      setup_i,
    input logic [DMA_ADDR_W-1:PageW] ring_base_i,
    input logic [    RingIndexW-1:0] ring_mask_i,
    input logic [    RingIndexW-1:0] tail_i,
    input logic                      push_valid_i,
    input logic [      RECORD_W-1:0] push_record_i,
    input logic [         DropW-1:0] path_drop_count_i,
    input logic                      awready_i,
    input logic                      wready_i,
    input logic                      bvalid_i,
    input logic [               1:0] bresp_i,
    input logic                      watch_i
);

  localparam int SerialW = 4;
  localparam int CountW = 32;
  localparam int BurstW = $clog2(MaxBurst + 1);
  localparam int BeatW = $clog2(MaxBurst);
  localparam int BufferAddrW = $clog2(BufferDepth);
  localparam int BufferPtrW = BufferAddrW + 1;
  localparam int OutDepth = 4;
  localparam int OutPtrW = $clog2(OutDepth);
  localparam int OutCountW = $clog2(OutDepth + 1);
  localparam int WaitW = $clog2(BurstWait + 1);
  localparam int SpanW = RingIndexW + 1;
  localparam int SumW = 8;
  localparam int FlightDepth = OutDepth + 1;
  localparam int FlightW = $clog2(FlightDepth + 1);
  localparam int QueueW = $clog2(MaxOutstanding + 1);
  localparam int QueuePtrW = $clog2(MaxOutstanding);
  localparam int TypeLsb = 124;
  localparam logic [CountW-1:0] CountMax = '1;
  localparam int StallW = $clog2(SlaveWait + 1);
  localparam int AgeW = $clog2(DeliveryBound + 2);

  typedef logic [RingIndexW-1:0] index_t;

  // Hold reset for the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  logic [BufferCountW-1:0] buffer_count;
  logic awvalid;
  logic [DMA_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic [DMA_DATA_W-1:0] wdata;
  logic [DMA_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic bready;
  index_t head;
  logic error;
  logic error_set;
  logic busy;
  logic drop;
  logic reset_done;

  krk_dma_engine #(
      .BufferDepth   (BufferDepth),
      .RingIndexW    (RingIndexW),
      .MaxBurst      (MaxBurst),
      .MaxOutstanding(MaxOutstanding),
      .BurstWait     (BurstWait),
      .DropW         (DropW)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .enable_i         (enable_i),
      .soft_reset_i     (soft_reset_i),
      .setup_i          (setup_i),
      .ring_base_i      (ring_base_i),
      .ring_mask_i      (ring_mask_i),
      .tail_i           (tail_i),
      .push_valid_i     (push_valid_i),
      .push_record_i    (push_record_i),
      .buffer_count_o   (buffer_count),
      .path_drop_count_i(path_drop_count_i),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (awready_i),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (wready_i),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_bvalid_i   (bvalid_i),
      .m_axi_bready_o   (bready),
      .m_axi_bresp_i    (bresp_i),
      .head_o           (head),
      .error_o          (error),
      .error_set_o      (error_set),
      .busy_o           (busy),
      .drop_o           (drop),
      .reset_done_o     (reset_done)
  );

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------

  // A started burst as the harness sees it, laid out like the engine's own
  typedef struct packed {
    logic [BurstW-1:0] length;
    logic phase;
    logic overflow;
    logic [CountW-1:0] path_count;
    logic [CountW-1:0] count;
  } burst_mark_t;

  // A beat read for W and not yet taken by the slave
  typedef struct packed {
    logic watched;
    logic overflow;
    logic last;
    logic phase;
    logic [SerialW-1:0] serial;
    logic [CountW-1:0] path_count;
    logic [CountW-1:0] count;
  } beat_mark_t;

  function automatic logic [CountW-1:0] saturating_add(logic [CountW-1:0] count,
                                                       logic [CountW-1:0] step);
    logic [CountW:0] sum;
    sum = {1'b0, count} + {1'b0, step};
    return sum[CountW] ? CountMax : sum[CountW-1:0];
  endfunction

  // Records pushed and records read or dropped, by serial number
  logic [SerialW-1:0] push_serial_q;
  logic [SerialW-1:0] read_serial_q;
  logic [SerialW-1:0] push_serial_d;
  logic [SerialW-1:0] read_serial_d;

  // Ring position, head and overflow counts
  index_t issue_q;
  index_t issue_d;
  logic phase_q;
  logic phase_d;
  index_t head_q;
  index_t head_d;
  logic error_q;
  logic error_d;
  logic [CountW-1:0] ring_count_q;
  logic [CountW-1:0] ring_count_d;
  logic [CountW-1:0] path_count_q;
  logic [CountW-1:0] path_count_d;

  // Bursts whose beats are not all read, and the beat next read
  burst_mark_t burst_q[MaxOutstanding];
  burst_mark_t burst_d[MaxOutstanding];
  logic [QueueW-1:0] burst_count_q;
  logic [QueueW-1:0] burst_count_d;
  logic [BeatW-1:0] beat_q;
  logic [BeatW-1:0] beat_d;

  // Beats read and not yet accepted on W, oldest first
  beat_mark_t flight_q[FlightDepth];
  beat_mark_t flight_d[FlightDepth];
  logic [FlightW-1:0] flight_count_q;
  logic [FlightW-1:0] flight_count_d;

  // Lengths of the bursts waiting for their response, oldest first
  logic [BurstW-1:0] response_q[MaxOutstanding];
  logic [BurstW-1:0] response_d[MaxOutstanding];
  logic [QueueW-1:0] response_count_q;
  logic [QueueW-1:0] response_count_d;

  // Bursts with the address accepted, and with the last beat accepted
  logic [QueueW-1:0] aw_done_q;
  logic [QueueW-1:0] aw_done_d;
  logic [QueueW-1:0] w_done_q;
  logic [QueueW-1:0] w_done_d;

  // Address and length expected on AW
  logic [DMA_ADDR_W-1:0] aw_addr_q;
  logic [DMA_ADDR_W-1:0] aw_addr_d;
  logic [7:0] aw_len_q;
  logic [7:0] aw_len_d;

  // Inputs and outputs of the cycle before
  logic [DMA_ADDR_W-1:PageW] base_prev_q;
  index_t mask_prev_q;
  index_t tail_prev_q;
  index_t head_prev_q;
  logic busy_prev_q;
  logic soft_reset_prev_q;
  logic reset_done_prev_q;
  logic setup_prev_q;
  logic drop_prev_q;
  logic push_prev_q;
  logic last_response_q;
  logic last_response_d;

  // Events of this cycle
  logic start;
  logic read;
  logic read_record;
  logic read_overflow;
  logic read_last;
  logic read_watched;
  logic aw_take;
  logic w_take;
  logic response;

  assign start = dut.start;
  assign read = dut.beat_issue;
  assign read_overflow = burst_q[0].overflow && beat_q == '0;
  assign read_record = read && !read_overflow;
  assign read_last = BurstW'(beat_q) == burst_q[0].length - 1'b1;
  assign aw_take = awvalid && awready_i;
  assign w_take = wvalid && wready_i;
  assign response = bvalid_i && bready;

  always_comb begin
    burst_mark_t started;
    beat_mark_t beat;
    logic [RingIndexW:0] issue_sum;

    push_serial_d = push_serial_q + SerialW'(push_valid_i);
    read_serial_d = read_serial_q + SerialW'(read_record) + SerialW'(dut.drop);
    issue_d = issue_q;
    phase_d = phase_q;
    head_d = head_q;
    error_d = error_q;
    ring_count_d = ring_count_q;
    path_count_d = path_count_q;
    burst_d = burst_q;
    burst_count_d = burst_count_q;
    beat_d = beat_q;
    flight_d = flight_q;
    flight_count_d = flight_count_q;
    response_d = response_q;
    response_count_d = response_count_q;
    aw_done_d = aw_done_q + QueueW'(aw_take) - QueueW'(response);
    w_done_d = w_done_q + QueueW'(w_take && wlast) - QueueW'(response);
    aw_addr_d = aw_addr_q;
    aw_len_d = aw_len_q;
    last_response_d = response && dut.outstanding_q == QueueW'(1) && !start;

    // Retire the oldest beat on W and the oldest burst on B
    if (w_take) begin
      for (int i = 0; i + 1 < FlightDepth; i++) begin
        flight_d[i] = flight_q[i+1];
      end
      flight_count_d = flight_count_q - 1'b1;
    end
    if (response) begin
      if (bresp_i != 2'b00) begin
        error_d = 1'b1;
      end else if (!error_q) begin
        head_d = (head_q + RingIndexW'(response_q[0])) & ring_mask_i;
      end
      for (int i = 0; i + 1 < MaxOutstanding; i++) begin
        response_d[i] = response_q[i+1];
      end
      response_count_d = response_count_q - 1'b1;
    end

    // Read a beat of the oldest burst
    if (read) begin
      beat.watched = read_watched;
      beat.overflow = read_overflow;
      beat.last = read_last;
      beat.phase = burst_q[0].phase;
      beat.serial = read_serial_q;
      beat.path_count = burst_q[0].path_count;
      beat.count = burst_q[0].count;
      flight_d[flight_count_d] = beat;
      flight_count_d = flight_count_d + 1'b1;
      beat_d = read_last ? '0 : beat_q + 1'b1;
      if (read_last) begin
        for (int i = 0; i + 1 < MaxOutstanding; i++) begin
          burst_d[i] = burst_q[i+1];
        end
        burst_count_d = burst_count_q - 1'b1;
      end
    end

    // Start a burst, taking the counts when the overflow record leads it
    started.length = dut.start_length;
    started.phase = phase_q;
    started.overflow = dut.start_overflow;
    started.path_count = dut.start_overflow ? path_count_q : '0;
    started.count = dut.start_overflow ? ring_count_q : '0;
    if (start) begin
      burst_d[burst_count_d] = started;
      burst_count_d = burst_count_d + 1'b1;
      response_d[response_count_d] = dut.start_length;
      response_count_d = response_count_d + 1'b1;
      aw_addr_d = {ring_base_i, PageW'(0)} + (DMA_ADDR_W'(issue_q) << 4);
      aw_len_d = 8'(dut.start_length - 1'b1);
      issue_sum = {1'b0, issue_q} + (RingIndexW + 1)'(dut.start_length);
      issue_d = issue_sum[RingIndexW-1:0] & ring_mask_i;
      if (issue_sum > {1'b0, ring_mask_i}) begin
        phase_d = !phase_q;
      end
      if (dut.start_overflow) begin
        ring_count_d = '0;
        path_count_d = '0;
      end
    end

    // Count drops for the next overflow record
    if (dut.drop && !error_q) begin
      ring_count_d = saturating_add(ring_count_d, CountW'(1));
    end
    if (!error_q && !soft_reset_i) begin
      path_count_d = saturating_add(path_count_d, CountW'(path_drop_count_i));
    end

    // A ring set-up keeps the counts
    if (setup_i) begin
      issue_d = '0;
      phase_d = 1'b1;
      head_d  = '0;
    end

    // Software reset clears the buffer, the ring position, the error and the counts
    if (reset_done) begin
      read_serial_d = push_serial_d;
      issue_d = '0;
      phase_d = 1'b1;
      head_d = '0;
      error_d = 1'b0;
      ring_count_d = '0;
      path_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      push_serial_q <= '0;
      read_serial_q <= '0;
      issue_q <= '0;
      phase_q <= 1'b1;
      head_q <= '0;
      error_q <= 1'b0;
      ring_count_q <= '0;
      path_count_q <= '0;
      burst_count_q <= '0;
      beat_q <= '0;
      flight_count_q <= '0;
      response_count_q <= '0;
      aw_done_q <= '0;
      w_done_q <= '0;
      last_response_q <= 1'b0;
      drop_prev_q <= 1'b0;
      push_prev_q <= 1'b0;
    end else begin
      push_serial_q <= push_serial_d;
      read_serial_q <= read_serial_d;
      issue_q <= issue_d;
      phase_q <= phase_d;
      head_q <= head_d;
      error_q <= error_d;
      ring_count_q <= ring_count_d;
      path_count_q <= path_count_d;
      burst_count_q <= burst_count_d;
      beat_q <= beat_d;
      flight_count_q <= flight_count_d;
      response_count_q <= response_count_d;
      aw_done_q <= aw_done_d;
      w_done_q <= w_done_d;
      last_response_q <= last_response_d;
      drop_prev_q <= dut.drop;
      push_prev_q <= push_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    burst_q <= burst_d;
    flight_q <= flight_d;
    response_q <= response_d;
    aw_addr_q <= aw_addr_d;
    aw_len_q <= aw_len_d;
    base_prev_q <= ring_base_i;
    mask_prev_q <= ring_mask_i;
    tail_prev_q <= tail_i;
    head_prev_q <= head;
    busy_prev_q <= busy;
    soft_reset_prev_q <= soft_reset_i;
    reset_done_prev_q <= reset_done;
    setup_prev_q <= setup_i;
  end

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------

  // The ring holds a power of two of whole bursts, at most MaxRing records,
  // and TAIL lies in it. A
  // pushed record carries its serial number in its low bits and is never an
  // overflow record.
  always_comb begin
    assume (((ring_mask_i + 1'b1) & ring_mask_i) == '0);
    assume (ring_mask_i >= index_t'(MaxBurst - 1));
    assume (ring_mask_i < index_t'(MaxRing));
    assume ((tail_i & ~ring_mask_i) == '0);
    assume (!push_valid_i || push_record_i[SerialW-1:0] == push_serial_q);
    assume (!push_valid_i || push_record_i[TypeLsb+:3] != REC_OVERFLOW);
  end

  // The record path never pushes into a full buffer
  push_has_room :
  assume property (@(posedge clk_i) disable iff (!rst_n)
      !push_valid_i || buffer_count < BufferCountW'(BufferDepth));

  // The ring changes only with a set-up, which the register window accepts
  // only while the DMA is idle and out of software reset
  ring_stable :
  assume property (@(posedge clk_i) disable iff (!rst_n)
      setup_i || (ring_base_i == base_prev_q && ring_mask_i == mask_prev_q));
  setup_when_idle :
  assume property (@(posedge clk_i) disable iff (!rst_n)
      !setup_i || (!busy_prev_q && !soft_reset_prev_q && !soft_reset_i && tail_i == '0));

  // TAIL moves forward up to the HEAD of the cycle before, and returns to 0
  // with a set-up or after a software reset. The register window counts no
  // record pending in the cycle of the set-up, while HEAD is still the old one.
  tail_legal :
  assume property (@(posedge clk_i) disable iff (!rst_n)
      (setup_i || reset_done_prev_q || setup_prev_q) ? tail_i == '0 :
      ((tail_i - tail_prev_q) & ring_mask_i) <= ((head_prev_q - tail_prev_q) & ring_mask_i));

  // The slave answers a burst only after its address and its last beat
  response_after_data :
  assume property (@(posedge clk_i) disable iff (!rst_n)
      !bvalid_i || (aw_done_q != '0 && w_done_q != '0));

  // The slave keeps awready and wready low for at most SlaveWait cycles of a
  // presented address or beat, and answers within SlaveWait cycles once a
  // burst has its address and its last beat accepted
  logic [StallW-1:0] aw_stall_q;
  logic [StallW-1:0] w_stall_q;
  logic [StallW-1:0] b_stall_q;
  logic response_owed;

  assign response_owed = aw_done_q != '0 && w_done_q != '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      aw_stall_q <= '0;
      w_stall_q <= '0;
      b_stall_q <= '0;
    end else begin
      aw_stall_q <= awvalid && !awready_i ? aw_stall_q + 1'b1 : '0;
      w_stall_q <= wvalid && !wready_i ? w_stall_q + 1'b1 : '0;
      b_stall_q <= response_owed && !bvalid_i ? b_stall_q + 1'b1 : '0;
    end
  end

  // Without PathDrops the record path drops nothing, so only the ring's own
  // drops lead an overflow record
  path_quiet :
  assume property (@(posedge clk_i) disable iff (!rst_n) PathDrops || path_drop_count_i == '0);

  // The host holds a software reset until the clear at its end, and TAIL
  // leaves reset at 0
  soft_reset_held :
  assume property (@(posedge clk_i) disable iff (!rst_n) !soft_reset_prev_q || reset_done_prev_q ||
      soft_reset_i);
  tail_from_reset :
  assume property (@(posedge clk_i) started_q || tail_i == '0);

  aw_accepted_in_time :
  assume property (@(posedge clk_i) disable iff (!rst_n)
      !(awvalid && aw_stall_q >= StallW'(SlaveWait)) || awready_i);
  w_accepted_in_time :
  assume property (@(posedge clk_i) disable iff (!rst_n)
      !(wvalid && w_stall_q >= StallW'(SlaveWait)) || wready_i);
  answered_in_time :
  assume property (@(posedge clk_i) disable iff (!rst_n)
      !(response_owed && b_stall_q >= StallW'(SlaveWait)) || bvalid_i);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  beat_mark_t flight_head;
  logic [2:0] wdata_type;

  assign flight_head = flight_q[0];
  assign wdata_type = wdata[TypeLsb+:3];

  // Every record beat on W is the oldest record read and not dropped, so
  // records reach the ring in push order and none twice
  record_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !w_take || flight_head.overflow || (wdata[SerialW-1:0] == flight_head.serial &&
      wdata_type != REC_OVERFLOW && wdata[DMA_DATA_W-1] == flight_head.phase));

  // An overflow record carries the counts taken when its burst started
  overflow_record_counts :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !w_take || !flight_head.overflow || (wdata_type == REC_OVERFLOW &&
      wdata[123:64] == '0 && wdata[63:32] == flight_head.path_count &&
      wdata[31:0] == flight_head.count && wdata[DMA_DATA_W-1] == flight_head.phase));

  w_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !wvalid || (flight_count_q != '0 && wlast == flight_head.last));

  aw_at_issue_position :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !awvalid || (awaddr == aw_addr_q && awlen == aw_len_q && awsize == 3'd4 && awburst == 2'b01));

  // A burst fits the ring space, ends by the next multiple of MaxBurst, and
  // starts only when no set-up, software reset or error stops it
  burst_fits :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !start || (dut.start_length != '0 && dut.start_length <= BurstW'(MaxBurst) &&
      (BurstW + 1)'(issue_q[BeatW-1:0]) + (BurstW + 1)'(dut.start_length) <=
      (BurstW + 1)'(MaxBurst) && SpanW'((issue_q - tail_i) & ring_mask_i) +
      SpanW'(dut.start_length) <= SpanW'(ring_mask_i) && !setup_i && !soft_reset_i && !error_q));

  // Every drop reaches DROP_COUNT in the next cycle
  drop_reported :
  assert property (@(posedge clk_i) disable iff (!rst_n) drop == drop_prev_q);

  head_at_acknowledged :
  assert property (@(posedge clk_i) disable iff (!rst_n) head == head_q);

  // The engine is idle in the cycle after the response to its last burst
  idle_after_last_response :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !last_response_q || dut.quiet);

  // Records pushed and not yet claimed by a burst or a drop, and ring space
  // left after the issued records
  logic [BufferPtrW-1:0] burst_records;
  logic [SerialW-1:0] unclaimed;
  index_t ring_space;
  logic may_start;

  assign unclaimed = SerialW'(push_serial_q - read_serial_q) - SerialW'(burst_records);
  assign ring_space = ring_mask_i - ((issue_q - tail_i) & ring_mask_i);
  assign may_start = !setup_i && !soft_reset_i && !error_q && !awvalid &&
      response_count_q < QueueW'(MaxOutstanding);

  // The burst after one that carried an overflow record alone goes to the
  // waiting records, unless a set-up, a software reset or a drop comes between
  logic alone_q;
  logic records_turn;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      alone_q <= 1'b0;
    end else if (setup_i || reset_done || dut.drop) begin
      alone_q <= 1'b0;
    end else if (start) begin
      alone_q <= dut.start_overflow && dut.start_length == BurstW'(1);
    end
  end

  assign records_turn = alone_q && unclaimed != '0;

  // An overflow record leads the burst exactly when a count is pending and
  // the waiting records do not have their turn
  overflow_leads :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !start || dut.start_overflow == ((ring_count_q != '0 || path_count_q != '0) && !records_turn));

  // The turn of the waiting records starts as soon as a burst can start and
  // the ring has space, and the burst carries waiting records only
  records_take_turn :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !(may_start && records_turn && ring_space != '0) || (start && !dut.start_overflow));

  // With enable clear, a burst starts only with a record in the buffer behind
  // its first beat
  lone_overflow_waits_for_enable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !start || enable_i || unclaimed != '0);

  // A pending overflow record starts as soon as a burst can start and the ring
  // has space, once enable is set or a record waits behind it, unless the
  // waiting records have their turn
  overflow_starts :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !(may_start && (ring_count_q != '0 || path_count_q != '0) && !records_turn &&
      ring_space != '0 && (enable_i || unclaimed != '0)) || (start && dut.start_overflow));

  // With enable clear, an idle engine that takes no record stays idle, so
  // every write of a ring set-up finds STATUS busy clear
  idle_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      busy_prev_q || push_prev_q || enable_i || !busy);

  // One record, picked by watch_i as it is pushed, is followed through the
  // buffer and the beats in flight until its beat is accepted on W, it is
  // dropped at the ring or a software reset clears the buffer. Its age is 0
  // in the cycle after the push, when the record is in the buffer.
  logic watch_q;
  logic watch_d;
  logic watch_buffered_q;
  logic [SerialW-1:0] watch_serial_q;
  logic [AgeW-1:0] watch_age_q;
  logic watch_take;
  logic watch_at_read;
  logic watch_written;
  logic watch_dropped;
  logic watch_done;

  assign watch_take = watch_i && push_valid_i && !reset_done && !watch_q;
  assign watch_at_read = watch_q && watch_buffered_q && read_serial_q == watch_serial_q;
  assign read_watched = read_record && watch_at_read;
  assign watch_written = w_take && flight_head.watched;
  assign watch_dropped = dut.drop && watch_at_read;
  assign watch_done = watch_q && (watch_written || watch_dropped || reset_done);
  assign watch_d = watch_take || (watch_q && !watch_done);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= 1'b0;
      watch_buffered_q <= 1'b0;
      watch_serial_q <= '0;
      watch_age_q <= '0;
    end else begin
      watch_q <= watch_d;
      if (watch_take) begin
        watch_buffered_q <= 1'b1;
        watch_serial_q <= push_serial_q;
        watch_age_q <= '0;
      end else begin
        if (read_watched || watch_done) begin
          watch_buffered_q <= 1'b0;
        end
        if (watch_d && watch_age_q <= AgeW'(DeliveryBound)) begin
          watch_age_q <= watch_age_q + 1'b1;
        end
      end
    end
  end

  // A buffered record reaches the ring or is dropped or cleared by the time
  // its age is DeliveryBound
  delivered_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !watch_q || watch_age_q <= AgeW'(DeliveryBound));

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------

  logic [BufferPtrW-1:0] held;
  logic [BufferPtrW-1:0] claimed;
  logic [FlightW-1:0] lasts_in_flight;
  logic buffer_matches;
  logic buffer_serials_match;
  logic bursts_match;
  logic flight_matches;
  logic flight_data_matches;
  logic responses_match;
  logic [RingIndexW+MaxOutstanding:0] response_records;

  assign held = dut.write_ptr_q - dut.read_ptr_q;
  assign claimed = dut.claim_ptr_q - dut.read_ptr_q;

  always_comb begin
    buffer_matches = held <= BufferPtrW'(BufferDepth) && claimed <= held &&
        SerialW'(push_serial_q - read_serial_q) == SerialW'(held);
    buffer_serials_match = 1'b1;
    for (int i = 0; i < BufferDepth; i++) begin
      logic [RECORD_W-1:0] entry;
      entry = dut.u_buffer.g_flops.mem_q[BufferAddrW'(dut.read_ptr_q + BufferPtrW'(i))];
      if (BufferPtrW'(i) < held && (entry[SerialW-1:0] != read_serial_q + SerialW'(i) ||
                                    entry[TypeLsb+:3] == REC_OVERFLOW)) begin
        buffer_serials_match = 1'b0;
      end
    end

    // The burst queue holds the same bursts, and its unread record beats are
    // the claimed records
    bursts_match = dut.u_burst_fifo.count_q == burst_count_q && dut.beat_q == beat_q &&
        burst_count_q <= QueueW'(MaxOutstanding) &&
        dut.u_burst_fifo.write_ptr_q == QueuePtrW'(dut.u_burst_fifo.read_ptr_q + burst_count_q);
    burst_records = '0;
    for (int i = 0; i < MaxOutstanding; i++) begin
      burst_mark_t entry;
      entry = burst_mark_t'(dut.u_burst_fifo.entry_q[QueuePtrW'(dut.u_burst_fifo.read_ptr_q +
                                                                 QueuePtrW'(i))]);
      if (QueueW'(i) < burst_count_q) begin
        if (entry != burst_q[i] || burst_q[i].length == '0 ||
            burst_q[i].length > BurstW'(MaxBurst) ||
            (burst_q[i].overflow && burst_q[i].count == '0 && burst_q[i].path_count == '0)) begin
          bursts_match = 1'b0;
        end
        if (i == 0) begin
          burst_records = burst_records + BufferPtrW'(burst_q[i].length) -
              BufferPtrW'(beat_q) - BufferPtrW'(read_overflow);
        end else begin
          burst_records = burst_records + BufferPtrW'(burst_q[i].length) -
              BufferPtrW'(burst_q[i].overflow);
        end
      end
    end
    if (burst_count_q == '0 && beat_q != '0) begin
      bursts_match = 1'b0;
    end
    if (burst_count_q != '0 && BurstW'(beat_q) >= burst_q[0].length) begin
      bursts_match = 1'b0;
    end
    if (burst_records != claimed) begin
      bursts_match = 1'b0;
    end

    // Beats in flight are the read-data register and the output queue
    flight_matches = flight_count_q == FlightW'(dut.out_count) + FlightW'(dut.read_pending_q) &&
        dut.u_out_fifo.write_ptr_q == OutPtrW'(dut.u_out_fifo.read_ptr_q + dut.out_count) &&
        dut.out_count <= OutCountW'(OutDepth) &&
        (!dut.read_pending_q || dut.out_count < OutCountW'(OutDepth));
    flight_data_matches = 1'b1;
    lasts_in_flight = '0;
    for (int i = 0; i < FlightDepth; i++) begin
      logic [DMA_DATA_W-1:0] data;
      logic last;
      logic in_queue;
      in_queue = FlightW'(i) < FlightW'(dut.out_count);
      if (in_queue) begin
        data = dut.u_out_fifo.entry_q[OutPtrW'(dut.u_out_fifo.read_ptr_q + OutPtrW'(i))].data;
        last = dut.u_out_fifo.entry_q[OutPtrW'(dut.u_out_fifo.read_ptr_q + OutPtrW'(i))].last;
      end else begin
        data = dut.read_overflow_q ? {1'b0, REC_OVERFLOW, 60'd0, dut.read_path_count_q,
                                      dut.read_count_q} : dut.u_buffer.g_flops.rdata_q;
        data[DMA_DATA_W-1] = dut.read_phase_q;
        last = dut.read_last_q;
      end
      if (FlightW'(i) < flight_count_q) begin
        if (!in_queue && dut.read_overflow_q != flight_q[i].overflow) begin
          flight_matches = 1'b0;
        end
        if (flight_q[i].last) begin
          lasts_in_flight = lasts_in_flight + 1'b1;
        end
        if (last != flight_q[i].last) begin
          flight_matches = 1'b0;
        end
        if (data[DMA_DATA_W-1] != flight_q[i].phase) begin
          flight_data_matches = 1'b0;
        end
        if (flight_q[i].overflow) begin
          if (data[DMA_DATA_W-2:TypeLsb] != REC_OVERFLOW || data[123:64] != '0 ||
              data[63:32] != flight_q[i].path_count || data[31:0] != flight_q[i].count) begin
            flight_data_matches = 1'b0;
          end
        end else if (data[SerialW-1:0] != flight_q[i].serial ||
                     data[TypeLsb+:3] == REC_OVERFLOW) begin
          flight_data_matches = 1'b0;
        end
      end
    end

    // Beats after the last one in flight belong to the burst being read
    if (flight_count_q != '0 && !flight_q[flight_count_q-1'b1].last &&
        (burst_count_q == '0 || beat_q == '0)) begin
      flight_matches = 1'b0;
    end

    // Beats in flight come in whole bursts, apart from the first and the one
    // being read, so no more than MaxBurst - 1 beats in a row lack wlast
    begin
      int run;
      run = 0;
      for (int i = 0; i < FlightDepth; i++) begin
        if (FlightW'(i) < flight_count_q) begin
          run = flight_q[i].last ? 0 : run + 1;
          if (run >= MaxBurst) begin
            flight_matches = 1'b0;
          end
        end
      end
      if (burst_count_q != '0 && run != int'(beat_q)) begin
        flight_matches = 1'b0;
      end
    end

    // Responses come back in start order with the lengths of their bursts
    responses_match = response_count_q == dut.outstanding_q &&
        dut.outstanding_q <= QueueW'(MaxOutstanding) &&
        dut.response_write_q == QueuePtrW'(dut.response_read_q + dut.outstanding_q) &&
        SumW'(dut.outstanding_q) == SumW'(aw_done_q) + SumW'(dut.aw_valid_q) &&
        SumW'(dut.outstanding_q) == SumW'(w_done_q) + SumW'(burst_count_q) +
        SumW'(lasts_in_flight) &&
        (!dut.aw_valid_q || (dut.aw_addr_q == aw_addr_q && 8'(dut.aw_len_q) == aw_len_q));
    response_records = '0;
    for (int i = 0; i < MaxOutstanding; i++) begin
      if (QueueW'(i) < response_count_q) begin
        if (dut.response_length_q[QueuePtrW'(dut.response_read_q + QueuePtrW'(i))] !=
            response_q[i] || response_q[i] == '0) begin
          responses_match = 1'b0;
        end
        response_records = response_records + (RingIndexW + MaxOutstanding + 1)'(response_q[i]);
      end
    end
  end

  // The watched record is either in the buffer or in flight, exactly once
  logic watch_placed;

  always_comb begin
    int places;
    places = 0;
    if (watch_buffered_q) begin
      places++;
      if (SerialW'(watch_serial_q - read_serial_q) >= SerialW'(held)) begin
        places = 2;
      end
    end
    for (int i = 0; i < FlightDepth; i++) begin
      if (FlightW'(i) < flight_count_q && flight_q[i].watched) begin
        places++;
        if (flight_q[i].overflow) begin
          places = 2;
        end
      end
    end
    watch_placed = watch_q ? places == 1 : places == 0;
  end

  lemma_watch_placed :
  assert property (@(posedge clk_i) disable iff (!rst_n) watch_placed);
  lemma_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_n) buffer_matches);
  lemma_buffer_serials :
  assert property (@(posedge clk_i) disable iff (!rst_n) buffer_serials_match);
  lemma_bursts :
  assert property (@(posedge clk_i) disable iff (!rst_n) bursts_match);
  lemma_flight :
  assert property (@(posedge clk_i) disable iff (!rst_n) flight_matches);
  lemma_flight_data :
  assert property (@(posedge clk_i) disable iff (!rst_n) flight_data_matches);
  lemma_responses :
  assert property (@(posedge clk_i) disable iff (!rst_n) responses_match);

  // The engine's ring state equals the shadow, and TAIL, HEAD and the issue
  // position stay in ring order with the unanswered records between the last
  // two. A set-up cycle already has the new size and still the old positions.
  lemma_ring_state :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      dut.issue_q == issue_q && dut.phase_q == phase_q && dut.head_q == head_q &&
      dut.error_q == error_q && dut.wait_q <= WaitW'(BurstWait) &&
      dut.overflow_alone_q == alone_q);
  lemma_counts :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      dut.overflow_q == ring_count_q && dut.path_drops_q == path_count_q);
  lemma_ring_order :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      setup_i || (issue_q & ~ring_mask_i) == '0 && (head_q & ~ring_mask_i) == '0 &&
      SpanW'((head_q - tail_i) & ring_mask_i) + SpanW'((issue_q - head_q) & ring_mask_i) <=
      SpanW'(ring_mask_i));
  lemma_unanswered :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      setup_i || error_q ||
      (RingIndexW + MaxOutstanding + 1)'((issue_q - head_q) & ring_mask_i) ==
      response_records);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  cover_overflow_after_setup :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      w_take && flight_head.overflow && flight_head.count != '0 && flight_head.path_count != '0 &&
      issue_q == index_t'(1) && phase_q);
  cover_turn_with_overflow_pending :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      start && records_turn && (ring_count_q != '0 || path_count_q != '0));
  cover_second_lap :
  cover property (@(posedge clk_i) disable iff (!rst_n) start && !phase_q);
  cover_two_outstanding :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      dut.outstanding_q == QueueW'(MaxOutstanding) && drop);
  cover_overflow_held :
  cover property (@(posedge clk_i) disable iff (!rst_n)
      may_start && ring_count_q != '0 && path_count_q != '0 && ring_space != '0 && !enable_i &&
      setup_prev_q);
  cover_watch_written :
  cover property (@(posedge clk_i) disable iff (!rst_n) watch_written && watch_age_q > AgeW'(6));
  cover_watch_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_n) watch_dropped);
  cover_watch_cleared :
  cover property (@(posedge clk_i) disable iff (!rst_n) watch_q && reset_done);
  cover_idle_after_soft_reset :
  cover property (@(posedge clk_i) disable iff (!rst_n) last_response_q && reset_done);

endmodule
