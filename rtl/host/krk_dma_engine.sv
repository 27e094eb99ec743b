// Result DMA engine

`include "krk_assert.svh"

module krk_dma_engine
  import krk_pkg::*;
#(
    parameter int BufferDepth = 128,
    parameter int RingIndexW = 20,
    parameter int MaxBurst = 16,
    parameter int MaxOutstanding = 4,
    parameter int BurstWait = 8,
    parameter int DropW = 6,
    localparam int BufferCountW = $clog2(BufferDepth + 1),
    localparam int PageW = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // Ring set-up from the register window
    input logic                      enable_i,
    input logic                      soft_reset_i,
    input logic                      setup_i,
    input logic [DMA_ADDR_W-1:PageW] ring_base_i,
    input logic [    RingIndexW-1:0] ring_mask_i,
    input logic [    RingIndexW-1:0] tail_i,

    // Records from the record path
    input  logic                    push_valid_i,
    input  logic [    RECORD_W-1:0] push_record_i,
    output logic [BufferCountW-1:0] buffer_count_o,
    input  logic [       DropW-1:0] path_drop_count_i,

    // AXI4 master, write channels
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [  DMA_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [  DMA_DATA_W-1:0] m_axi_wdata_o,
    output logic [DMA_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [             1:0] m_axi_bresp_i,

    output logic [RingIndexW-1:0] head_o,
    output logic                  error_o,
    output logic                  error_set_o,
    output logic                  busy_o,
    output logic                  drop_o,
    output logic                  reset_done_o
);

  localparam int BufferAddrW = $clog2(BufferDepth);
  localparam int BufferPtrW = BufferAddrW + 1;
  localparam int BurstW = $clog2(MaxBurst + 1);
  localparam int BeatW = $clog2(MaxBurst);
  localparam int OutstandingW = $clog2(MaxOutstanding + 1);
  localparam int WaitW = $clog2(BurstWait + 1);
  localparam int OutDepth = 4;
  localparam int OutCountW = $clog2(OutDepth + 1);
  localparam int CountW = 32;
  localparam int BeatBytesLog2 = $clog2(DMA_DATA_W / 8);
  localparam int PageRecordsLog2 = PageW - BeatBytesLog2;
  localparam logic [2:0] BeatSize = 3'(BeatBytesLog2);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;

  `KRK_ASSERT_INIT(buffer_depth_power_of_two, (BufferDepth & (BufferDepth - 1)) == 0)
  `KRK_ASSERT_INIT(burst_power_of_two, (MaxBurst & (MaxBurst - 1)) == 0 && MaxBurst <= 256)
  `KRK_ASSERT_INIT(record_is_one_beat, RECORD_W == DMA_DATA_W)

  typedef logic [RingIndexW-1:0] index_t;

  function automatic logic [CountW-1:0] saturating_add(logic [CountW-1:0] count,
                                                       logic [CountW-1:0] step);
    logic [CountW:0] sum;
    sum = {1'b0, count} + {1'b0, step};
    return sum[CountW] ? '1 : sum[CountW-1:0];
  endfunction

  typedef struct packed {
    logic [BurstW-1:0] length;
    logic phase;
    logic overflow;
    logic [CountW-1:0] path_count;
    logic [CountW-1:0] count;
  } burst_t;

  typedef struct packed {
    logic last;
    logic [DMA_DATA_W-1:0] data;
  } beat_t;

  // Buffer pointers: written, claimed by a burst or a drop, read out
  logic [BufferPtrW-1:0] write_ptr_q;
  logic [BufferPtrW-1:0] claim_ptr_q;
  logic [BufferPtrW-1:0] read_ptr_q;
  logic [BufferPtrW-1:0] write_ptr_d;
  logic [BufferPtrW-1:0] claim_ptr_d;
  logic [BufferPtrW-1:0] read_ptr_d;
  logic [BufferPtrW-1:0] available;

  // Ring state
  index_t issue_q;
  index_t issue_d;
  index_t head_q;
  index_t head_d;
  logic phase_q;
  logic phase_d;
  logic error_q;
  logic error_d;
  logic [CountW-1:0] overflow_q;
  logic [CountW-1:0] overflow_d;
  logic [CountW-1:0] path_drops_q;
  logic [CountW-1:0] path_drops_d;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] wait_d;
  logic overflow_alone_q;
  logic overflow_alone_d;

  // Address channel
  logic aw_valid_q;
  logic aw_valid_d;
  logic [DMA_ADDR_W-1:0] aw_addr_q;
  logic [DMA_ADDR_W-1:0] aw_addr_d;
  logic [BeatW-1:0] aw_len_q;
  logic [BeatW-1:0] aw_len_d;

  // Response bookkeeping, burst lengths in issue order
  logic [BurstW-1:0] response_length_q[MaxOutstanding];
  logic [$clog2(MaxOutstanding)-1:0] response_write_q;
  logic [$clog2(MaxOutstanding)-1:0] response_read_q;
  logic [OutstandingW-1:0] outstanding_q;
  logic [OutstandingW-1:0] outstanding_d;

  logic read_pending_q;
  logic beat_issue;
  logic overflow_beat;
  logic [BurstW-1:0] available_limit;

  assign available = write_ptr_q - claim_ptr_q;
  assign available_limit = available >= BufferPtrW'(MaxBurst) ? BurstW'(MaxBurst) :
      BurstW'(available);
  assign buffer_count_o = BufferCountW'(write_ptr_q - read_ptr_q);

  // Ring space left after the records already issued
  index_t ring_used;
  index_t ring_space;
  logic [BurstW-1:0] space_limit;
  logic [BurstW-1:0] edge_limit;
  logic [BurstW-1:0] burst_limit;
  logic [BurstW-1:0] burst_length;

  assign ring_used = (issue_q - tail_i) & ring_mask_i;
  assign ring_space = ring_mask_i - ring_used;
  assign space_limit = ring_space < index_t'(MaxBurst) ? BurstW'(ring_space) : BurstW'(MaxBurst);

  // Bursts end on a multiple of MaxBurst records, which never crosses a 4 KB
  // boundary or the ring end because both are multiples of it.
  assign edge_limit = BurstW'(MaxBurst) - BurstW'(issue_q[BeatW-1:0]);
  assign burst_limit = edge_limit < space_limit ? edge_limit : space_limit;
  assign burst_length = available_limit < burst_limit ? available_limit : burst_limit;

  // Decide this cycle's burst or drop. An overflow record leads a burst at
  // once, followed by the records already in the buffer. After an overflow
  // record written alone, the next burst goes to the buffered records, also
  // at once, so that a ring freed one index at a time cannot hold them back.
  logic reader_idle;
  logic may_start;
  logic overflow_pending;
  logic buffer_waiting;
  logic records_turn;
  logic start_overflow;
  logic start_records;
  logic start;
  logic drop;
  logic [BurstW-1:0] start_length;
  logic [BurstW-1:0] claim_length;
  logic [BurstW-1:0] follow_length;

  assign reader_idle = read_ptr_q == claim_ptr_q;

  // Start nothing in a set-up cycle, because the issue position and head
  // still belong to the old ring until the end of it.
  assign may_start = !soft_reset_i && !setup_i && !error_q && !aw_valid_q &&
      outstanding_q < OutstandingW'(MaxOutstanding);
  assign overflow_pending = overflow_q != '0 || path_drops_q != '0;
  assign buffer_waiting = available != '0;
  assign records_turn = overflow_alone_q && buffer_waiting;

  // Hold an overflow record with an empty buffer behind it until enable is
  // set. A ring set-up is written with enable clear and its first write gives
  // the ring space, so the burst would otherwise start between the set-up
  // writes and lock out the later ones with busy.
  assign start_overflow = may_start && overflow_pending && !records_turn && ring_space != '0 &&
      (enable_i || buffer_waiting);
  assign start_records = may_start && (!overflow_pending || records_turn) && buffer_waiting &&
      burst_limit != '0 &&
      (records_turn || available_limit >= burst_limit || wait_q == WaitW'(BurstWait));
  assign start = start_overflow || start_records;
  assign follow_length = available_limit < burst_limit - 1'b1 ? available_limit :
      burst_limit - 1'b1;
  assign claim_length = start_overflow ? follow_length : burst_length;
  assign start_length = start_overflow ? follow_length + 1'b1 : burst_length;
  assign drop = !soft_reset_i && available != '0 && reader_idle && (error_q || ring_space == '0);

  // Burst descriptors for the data channel
  burst_t burst_push;
  burst_t burst_head;
  logic burst_head_valid;
  logic burst_pop;
  logic burst_push_ready;
  logic [$clog2(MaxOutstanding+1)-1:0] unused_burst_count;

  always_comb begin
    burst_push.length = start_length;
    burst_push.phase = phase_q;
    burst_push.overflow = start_overflow;
    burst_push.path_count = start_overflow ? path_drops_q : '0;
    burst_push.count = start_overflow ? overflow_q : '0;
  end

  krk_fifo #(
      .T    (burst_t),
      .DEPTH(MaxOutstanding)
  ) u_burst_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(start),
      .push_ready_o(burst_push_ready),
      .push_data_i (burst_push),
      .pop_valid_o (burst_head_valid),
      .pop_ready_i (burst_pop),
      .pop_data_o  (burst_head),
      .count_o     (unused_burst_count)
  );

  // Responses
  logic response;
  logic response_okay;
  logic out_of_reset_q;

  // Hold bready low in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // A response with no burst outstanding breaks the protocol and is ignored
  assign m_axi_bready_o = out_of_reset_q;
  assign response = m_axi_bvalid_i && m_axi_bready_o && outstanding_q != '0;
  assign response_okay = m_axi_bresp_i == RespOkay;

  // Ring state update
  logic [RingIndexW:0] issue_sum;
  logic quiet;

  assign issue_sum = {1'b0, issue_q} + (RingIndexW + 1)'(start_length);
  assign quiet = outstanding_q == '0 && !aw_valid_q && !burst_head_valid && !m_axi_wvalid_o &&
      !read_pending_q;

  always_comb begin
    write_ptr_d = write_ptr_q + BufferPtrW'(push_valid_i);
    claim_ptr_d = claim_ptr_q;
    read_ptr_d = read_ptr_q;
    issue_d = issue_q;
    head_d = head_q;
    phase_d = phase_q;
    error_d = error_q;
    overflow_d = overflow_q;
    path_drops_d = path_drops_q;
    wait_d = wait_q;
    overflow_alone_d = overflow_alone_q;
    aw_valid_d = aw_valid_q && !m_axi_awready_i;
    aw_addr_d = aw_addr_q;
    aw_len_d = aw_len_q;
    outstanding_d = outstanding_q + OutstandingW'(start) - OutstandingW'(response);

    // Wait for more records, a bounded time
    if (start || available == '0) begin
      wait_d = '0;
    end else if (wait_q != WaitW'(BurstWait)) begin
      wait_d = wait_q + 1'b1;
    end

    // Start a burst
    if (start) begin
      aw_valid_d = 1'b1;
      aw_addr_d = {
        ring_base_i + (DMA_ADDR_W - PageW)'(issue_q >> PageRecordsLog2),
        issue_q[PageRecordsLog2-1:0],
        BeatBytesLog2'(0)
      };
      aw_len_d = BeatW'(start_length - 1'b1);
      issue_d = issue_sum[RingIndexW-1:0] & ring_mask_i;
      if ((issue_sum & ~{1'b0, ring_mask_i}) != '0) begin
        phase_d = !phase_q;
      end
      claim_ptr_d = claim_ptr_q + BufferPtrW'(claim_length);
      overflow_alone_d = start_overflow && claim_length == '0;
      if (start_overflow) begin
        overflow_d   = '0;
        path_drops_d = '0;
      end
    end

    // Count drops in the record path for the next overflow record, also in the
    // cycle in which an overflow record takes the count so far
    if (!error_q && !soft_reset_i) begin
      path_drops_d = saturating_add(path_drops_d, CountW'(path_drop_count_i));
    end

    // Drop a record on a full ring or after an error. A drop also ends the
    // turn of the buffered records, so the overflow record is again the first
    // record written once the ring frees space.
    if (drop) begin
      claim_ptr_d = claim_ptr_q + 1'b1;
      read_ptr_d = read_ptr_q + 1'b1;
      overflow_alone_d = 1'b0;
      if (!error_q && overflow_q != '1) begin
        overflow_d = overflow_q + 1'b1;
      end
    end

    // Advance the head on in-order OKAY responses, stop on any other
    if (response) begin
      if (!response_okay) begin
        error_d = 1'b1;
      end else if (!error_q) begin
        head_d = (head_q + RingIndexW'(response_length_q[response_read_q])) & ring_mask_i;
      end
    end

    // Data channel reads
    if (beat_issue && !overflow_beat) begin
      read_ptr_d = read_ptr_q + 1'b1;
    end

    // Set a new ring up, keeping the overflow counts for its first burst
    if (setup_i) begin
      issue_d = '0;
      head_d = '0;
      phase_d = 1'b1;
      overflow_alone_d = 1'b0;
    end

    // Clear everything once the outstanding bursts are complete
    if (soft_reset_i && quiet) begin
      write_ptr_d = '0;
      claim_ptr_d = '0;
      read_ptr_d = '0;
      issue_d = '0;
      head_d = '0;
      phase_d = 1'b1;
      error_d = 1'b0;
      overflow_d = '0;
      path_drops_d = '0;
      wait_d = '0;
      overflow_alone_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      claim_ptr_q <= '0;
      read_ptr_q <= '0;
      issue_q <= '0;
      head_q <= '0;
      phase_q <= 1'b1;
      error_q <= 1'b0;
      overflow_q <= '0;
      path_drops_q <= '0;
      wait_q <= '0;
      overflow_alone_q <= 1'b0;
      aw_valid_q <= 1'b0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
      outstanding_q <= '0;
      response_write_q <= '0;
      response_read_q <= '0;
      error_set_o <= 1'b0;
      drop_o <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_d;
      claim_ptr_q <= claim_ptr_d;
      read_ptr_q <= read_ptr_d;
      issue_q <= issue_d;
      head_q <= head_d;
      phase_q <= phase_d;
      error_q <= error_d;
      overflow_q <= overflow_d;
      path_drops_q <= path_drops_d;
      wait_q <= wait_d;
      overflow_alone_q <= overflow_alone_d;
      aw_valid_q <= aw_valid_d;
      aw_addr_q <= aw_addr_d;
      aw_len_q <= aw_len_d;
      outstanding_q <= outstanding_d;
      if (start) begin
        response_write_q <= response_write_q + 1'b1;
      end
      if (response) begin
        response_read_q <= response_read_q + 1'b1;
      end
      error_set_o <= response && !response_okay;
      drop_o <= drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      response_length_q[response_write_q] <= start_length;
    end
  end

  // Record buffer
  logic [RECORD_W-1:0] read_data;

  krk_ram_1r1w #(
      .DEPTH(BufferDepth),
      .WIDTH(RECORD_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (push_valid_i),
      .waddr_i(write_ptr_q[BufferAddrW-1:0]),
      .wdata_i(push_record_i),
      .re_i   (beat_issue && !overflow_beat),
      .raddr_i(read_ptr_q[BufferAddrW-1:0]),
      .rdata_o(read_data)
  );

  // Read one beat a cycle while the output queue has room
  logic [BeatW-1:0] beat_q;
  logic [OutCountW-1:0] out_count;
  logic beat_last;
  logic read_last_q;
  logic read_phase_q;
  logic read_overflow_q;
  logic [CountW-1:0] read_path_count_q;
  logic [CountW-1:0] read_count_q;

  assign beat_issue = burst_head_valid &&
      (OutCountW + 1)'(out_count) + (OutCountW + 1)'(read_pending_q) < (OutCountW + 1)'(OutDepth);
  assign beat_last = BurstW'(beat_q) == burst_head.length - 1'b1;
  assign burst_pop = beat_issue && beat_last;
  assign overflow_beat = burst_head.overflow && beat_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= beat_issue;
      if (beat_issue) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_issue) begin
      read_last_q <= beat_last;
      read_phase_q <= burst_head.phase;
      read_overflow_q <= overflow_beat;
      read_path_count_q <= burst_head.path_count;
      read_count_q <= burst_head.count;
    end
  end

  // Form the beat: the ring phase goes into bit 127, the overflow record is built here
  beat_t out_push;
  beat_t out_head;
  logic out_push_ready;
  result_record_t overflow_record;

  always_comb begin
    overflow_record = '0;
    overflow_record.rtype = REC_OVERFLOW;
    overflow_record[2*CountW-1:0] = {read_path_count_q, read_count_q};
    out_push.last = read_last_q;
    out_push.data = read_overflow_q ? overflow_record : read_data;
    out_push.data[DMA_DATA_W-1] = read_phase_q;
  end

  krk_fifo #(
      .T    (beat_t),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(read_pending_q),
      .push_ready_o(out_push_ready),
      .push_data_i (out_push),
      .pop_valid_o (m_axi_wvalid_o),
      .pop_ready_i (m_axi_wready_i),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  // Outputs
  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awaddr_o = aw_addr_q;
  assign m_axi_awlen_o = 8'(aw_len_q);
  assign m_axi_awsize_o = BeatSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_wdata_o = out_head.data;
  assign m_axi_wlast_o = out_head.last;
  assign m_axi_wstrb_o = '1;

  assign head_o = head_q;
  assign error_o = error_q;
  // Count a burst as busy from its start cycle, because it is outstanding from
  // then but not yet in the counters that make the engine quiet.
  assign busy_o = write_ptr_q != read_ptr_q || !quiet || start;
  assign reset_done_o = soft_reset_i && quiet;

  // Buffer and burst invariants
  `KRK_ASSERT(buffer_never_overfilled, (write_ptr_q - read_ptr_q) <= BufferPtrW'(BufferDepth),
              clk_i, rst_ni)
  `KRK_ASSERT(claims_within_buffer, (claim_ptr_q - read_ptr_q) <= (write_ptr_q - read_ptr_q),
              clk_i, rst_ni)
  `KRK_ASSERT(no_push_when_full,
              push_valid_i |-> (write_ptr_q - read_ptr_q) < BufferPtrW'(BufferDepth), clk_i, rst_ni)
  `KRK_ASSERT(burst_queue_has_room, start |-> burst_push_ready, clk_i, rst_ni)
  `KRK_ASSERT(out_queue_has_room, read_pending_q |-> out_push_ready, clk_i, rst_ni)
  `KRK_ASSERT(record_beat_claimed, beat_issue && !overflow_beat |-> !reader_idle, clk_i, rst_ni)
  `KRK_ASSERT(burst_length_legal,
              start |-> start_length != '0 && start_length <= BurstW'(MaxBurst), clk_i, rst_ni)
  `KRK_ASSERT(outstanding_bounded, outstanding_q <= OutstandingW'(MaxOutstanding), clk_i, rst_ni)
  `KRK_ASSERT(response_expected, m_axi_bvalid_i |-> outstanding_q != '0, clk_i, rst_ni)
  `KRK_ASSERT(setup_when_quiet, setup_i |-> quiet, clk_i, rst_ni)
  `KRK_ASSERT(record_read_written, beat_issue && !overflow_beat |-> read_ptr_q != write_ptr_q,
              clk_i, rst_ni)
  `KRK_ASSERT(drop_reported, drop |=> drop_o, clk_i, rst_ni)

  // Burst planning, also proved in the DMA engine harness
  `KRK_ASSERT(no_start_when_stopped, start |-> !setup_i && !soft_reset_i && !error_q, clk_i, rst_ni)
  `KRK_ASSERT(overflow_leads, start |-> start_overflow == (overflow_pending && !records_turn),
              clk_i, rst_ni)
  `KRK_ASSERT(records_take_turn,
              start && overflow_alone_q && buffer_waiting |-> claim_length != '0, clk_i, rst_ni)
  `KRK_ASSERT(turn_taken_at_once, may_start && records_turn && ring_space != '0 |-> start_records,
              clk_i, rst_ni)
  `KRK_ASSERT(lone_overflow_waits_for_enable, start && !enable_i |-> available != '0, clk_i, rst_ni)
  `KRK_ASSERT(
      burst_fits_ring,
      start |-> (RingIndexW + 1)'(ring_used) + (RingIndexW + 1)'(start_length) <= (RingIndexW + 1)'(ring_mask_i),
      clk_i, rst_ni)
  `KRK_ASSERT(
      burst_within_boundary,
      start |-> (BurstW + 1)'(issue_q[BeatW-1:0]) + (BurstW + 1)'(start_length) <= (BurstW + 1)'(MaxBurst),
      clk_i, rst_ni)
  `KRK_ASSERT(idle_after_last_response,
              response && outstanding_q == OutstandingW'(1) && !start |=> quiet, clk_i, rst_ni)

  // AXI4 master rules
  `KRK_ASSERT(aw_held, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o, clk_i, rst_ni)
  `KRK_ASSERT(aw_stable, m_axi_awvalid_o && !m_axi_awready_i |=> $stable({m_axi_awaddr_o,
                                                                          m_axi_awlen_o}), clk_i,
              rst_ni)
  `KRK_ASSERT(w_held, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o, clk_i, rst_ni)
  `KRK_ASSERT(w_stable, m_axi_wvalid_o && !m_axi_wready_i |=> $stable
                        ({m_axi_wdata_o, m_axi_wlast_o}), clk_i, rst_ni)
  `KRK_ASSERT(
      no_page_crossing,
      m_axi_awvalid_o |-> 32'(m_axi_awaddr_o[PageW-1:BeatBytesLog2]) + 32'(m_axi_awlen_o) < 32'(2 ** PageRecordsLog2),
      clk_i, rst_ni)
  `KRK_ASSERT(beat_aligned, m_axi_awvalid_o |-> m_axi_awaddr_o[BeatBytesLog2-1:0] == '0, clk_i,
              rst_ni)
  `KRK_ASSERT_KNOWN(aw_valid_known, m_axi_awvalid_o, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(w_valid_known, m_axi_wvalid_o, clk_i, rst_ni)
  `KRK_COVER(four_outstanding, outstanding_q == OutstandingW'(MaxOutstanding), clk_i, rst_ni)
  `KRK_COVER(overflow_written, start_overflow, clk_i, rst_ni)
  `KRK_COVER(overflow_with_records, start_overflow && claim_length != '0, clk_i, rst_ni)
  `KRK_COVER(turn_with_overflow_pending, start_records && records_turn && overflow_pending, clk_i,
             rst_ni)
  `KRK_COVER(path_drops_reported, start_overflow && path_drops_q != '0, clk_i, rst_ni)
  `KRK_COVER(setup_keeps_counts, setup_i && overflow_q != '0 && path_drops_q != '0, clk_i, rst_ni)
  `KRK_COVER(overflow_waits_for_enable,
             may_start && overflow_pending && ring_space != '0 && !enable_i && !buffer_waiting,
             clk_i, rst_ni)

endmodule
