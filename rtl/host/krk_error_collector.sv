// Error record collector

`include "krk_assert.svh"

module krk_error_collector
  import krk_pkg::*;
#(
    parameter int N_SOURCES = 4,
    parameter int DEPTH = 8,
    localparam int DropWidth = $clog2(N_SOURCES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input timestamp_t                   now_i,
    input error_event_t [N_SOURCES-1:0] event_i,

    // Records in order of arrival
    output logic          record_valid_o,
    input  logic          record_ready_i,
    output error_record_t record_o,

    output logic [   DropWidth-1:0] drop_o,
    output logic [N_IRQ_CAUSES-1:0] irq_set_o
);

  // Every outstanding ticket holds at least one staged event
  localparam int TicketWidth = $clog2(N_SOURCES + 1);
  localparam int FifoCountWidth = $clog2(DEPTH + 1);

  // One arrival time per ticket, in a whole register-file macro whatever the
  // number of sources, because a smaller table would stay in flops
  localparam int TimeRows = 128;
  localparam int TimeRowWidth = $clog2(TimeRows);

  `KRK_ASSERT_INIT(tickets_fit_time_table, 2 ** TicketWidth <= TimeRows)

  typedef logic [TicketWidth-1:0] ticket_t;
  typedef logic [N_SOURCES-1:0] source_mask_t;

  typedef struct packed {
    error_source_t source;
    error_cause_e cause;
    logic [ERROR_DETAIL_W-1:0] detail;
    ticket_t ticket;
  } staged_t;

  // Map a cause to its interrupt
  function automatic logic [N_IRQ_CAUSES-1:0] cause_irq(error_cause_e cause);
    logic [N_IRQ_CAUSES-1:0] irq;
    irq = '0;
    case (cause)
      ERR_ILLEGAL_OPCODE, ERR_IMEM_PARITY, ERR_PC_RANGE, ERR_TIMELINE, ERR_NOT_OWNER,
          ERR_ACQUIRE_ILLEGAL:
      irq[IRQ_SEQ_HALT] = 1'b1;
      ERR_LATE_EVENT, ERR_CHAIN_END: irq[IRQ_LATE] = 1'b1;
      ERR_FROZEN_LANE: irq[IRQ_INGRESS] = 1'b1;
      ERR_SYNC_ALARM, ERR_SYNC_MISSING: irq[IRQ_SYNC_ALARM] = 1'b1;
      ERR_BARRIER_BROKEN, ERR_BARRIER_TIMEOUT: irq[IRQ_BARRIER] = 1'b1;
      ERR_LINK_CRC, ERR_LINK_FRAMING, ERR_LINK_GAP, ERR_LINK_TX_DROP, ERR_LINK_VERSION,
          ERR_LINK_CHANNEL:
      irq[IRQ_LINK] = 1'b1;
      default: ;
    endcase
    return irq;
  endfunction

  source_mask_t staged_valid_q;
  source_mask_t staged_valid_d;
  staged_t [N_SOURCES-1:0] staged_q;
  ticket_t issue_q;
  ticket_t issue_d;
  ticket_t serve_q;
  ticket_t serve_d;
  source_mask_t above_last_q;
  source_mask_t above_last_d;
  logic [DropWidth-1:0] drop_q;
  logic [N_IRQ_CAUSES-1:0] irq_set_q;

  source_mask_t arrive;
  source_mask_t accept;
  source_mask_t dropped;
  source_mask_t eligible;
  source_mask_t grant;
  logic push_ready;
  logic push_valid;
  error_record_t push_record;
  logic [DropWidth-1:0] drop_sum;
  logic [N_IRQ_CAUSES-1:0] irq_set;
  logic [FifoCountWidth-1:0] fifo_count;

  // Stage an event unless its source still holds one that is not leaving
  always_comb begin
    for (int s = 0; s < N_SOURCES; s++) begin
      arrive[s]   = event_i[s].valid;
      eligible[s] = staged_valid_q[s] && staged_q[s].ticket == serve_q;
    end
  end

  // Pick the next staged event of the oldest arrival cycle, round robin
  source_mask_t pick;
  source_mask_t pick_above;

  krk_rr_pick #(
      .WIDTH(N_SOURCES)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(eligible),
      .above_i  (above_last_q),
      .grant_o  (pick),
      .above_o  (pick_above)
  );

  assign grant = push_ready ? pick : '0;

  assign accept = arrive & (~staged_valid_q | grant);
  assign dropped = arrive & ~accept;
  assign push_valid = grant != '0;
  assign staged_valid_d = (staged_valid_q & ~grant) | accept;
  assign issue_d = accept != '0 ? issue_q + 1'b1 : issue_q;
  assign serve_d = serve_q != issue_q && (eligible & ~grant) == '0 ? serve_q + 1'b1 : serve_q;
  assign above_last_d = push_valid ? pick_above : above_last_q;

  // Keep the arrival time of each ticket. The table is read one cycle ahead
  // for the ticket served next. A time written in the cycle in which its row
  // is read passes around the table, because the macro then returns the old
  // row.
  timestamp_t table_time;
  timestamp_t bypass_time_q;
  logic bypass_q;
  timestamp_t serve_time;

  krk_ram_1r1w #(
      .DEPTH(TimeRows),
      .WIDTH(TS_W)
  ) u_time_table (
      .clk_i  (clk_i),
      .we_i   (accept != '0),
      .waddr_i(TimeRowWidth'(issue_q)),
      .wdata_i(now_i),
      .re_i   (1'b1),
      .raddr_i(TimeRowWidth'(serve_d)),
      .rdata_o(table_time)
  );

  always_ff @(posedge clk_i) begin
    bypass_time_q <= now_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= accept != '0 && serve_d == issue_q;
    end
  end

  assign serve_time = bypass_q ? bypass_time_q : table_time;

  // Build the granted record
  always_comb begin
    push_record = '0;
    push_record.rtype = REC_ERROR;
    push_record.cause = error_cause_e'('0);
    for (int s = 0; s < N_SOURCES; s++) begin
      if (grant[s]) begin
        push_record.source = error_source_t'(push_record.source | staged_q[s].source);
        push_record.cause  = error_cause_e'(push_record.cause | staged_q[s].cause);
        push_record.detail = push_record.detail | staged_q[s].detail;
      end
    end
    push_record.time_stamp = serve_time;
  end

  // Count drops and raise causes in the cycle after arrival
  always_comb begin
    drop_sum = '0;
    irq_set  = '0;
    for (int s = 0; s < N_SOURCES; s++) begin
      drop_sum = drop_sum + DropWidth'(dropped[s]);
      if (arrive[s]) begin
        irq_set = irq_set | cause_irq(event_i[s].cause);
      end
    end
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_valid_q <= '0;
      issue_q <= '0;
      serve_q <= '0;
      above_last_q <= '0;
      drop_q <= '0;
      irq_set_q <= '0;
    end else begin
      staged_valid_q <= staged_valid_d;
      issue_q <= issue_d;
      serve_q <= serve_d;
      above_last_q <= above_last_d;
      drop_q <= drop_sum;
      irq_set_q <= irq_set;
    end
  end

  // Staged events with their ticket
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < N_SOURCES; s++) begin
      if (accept[s]) begin
        staged_q[s].source <= event_i[s].source;
        staged_q[s].cause  <= event_i[s].cause;
        staged_q[s].detail <= event_i[s].detail;
        staged_q[s].ticket <= issue_q;
      end
    end
  end

  // Record buffer
  krk_fifo #(
      .T    (error_record_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_record),
      .pop_valid_o (record_valid_o),
      .pop_ready_i (record_ready_i),
      .pop_data_o  (record_o),
      .count_o     (fifo_count)
  );

  assign drop_o = drop_q;
  assign irq_set_o = irq_set_q;

  // Ticket and arbiter checks
  `KRK_ASSERT(tickets_match_staging, (serve_q != issue_q) == (staged_valid_q != '0), clk_i, rst_ni)
  `KRK_ASSERT(grant_one_hot, $onehot0(grant), clk_i, rst_ni)
  `KRK_ASSERT(grant_eligible, (grant & ~eligible) == '0, clk_i, rst_ni)
  `KRK_ASSERT(oldest_served, staged_valid_q != '0 |-> eligible != '0, clk_i, rst_ni)
  `KRK_ASSERT(granted_when_possible, eligible != '0 && push_ready |-> push_valid, clk_i, rst_ni)
  `KRK_ASSERT(count_in_bounds, fifo_count <= FifoCountWidth'(DEPTH), clk_i, rst_ni)
  `KRK_ASSERT(record_held, record_valid_o && !record_ready_i |=> record_valid_o && $stable(record_o
                                                                                              ),
              clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(record_valid_known, record_valid_o, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(record_source_known, record_valid_o ? record_o.source : '0, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(record_cause_known, record_valid_o ? record_o.cause : '0, clk_i, rst_ni)
  `KRK_COVER(events_together, $countones(arrive) > 1, clk_i, rst_ni)
  `KRK_COVER(event_dropped, dropped != '0, clk_i, rst_ni)

endmodule
