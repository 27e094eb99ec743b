// Error collector testbench

module tb_krk_error_collector #(
    parameter int Sources = 6
);

  import krk_pkg::*;

  localparam int Depth = 8;
  localparam int DropWidth = $clog2(Sources + 1);
  localparam int RandomCycles = 20_000;
  localparam longint WatchdogCycles = 100_000;

  logic clk;
  logic rst_n;
  timestamp_t now;
  error_event_t [Sources-1:0] events;
  logic record_valid;
  logic record_ready;
  error_record_t record;
  logic [DropWidth-1:0] drop;
  logic [N_IRQ_CAUSES-1:0] irq_set;

  int errors;
  int checks;
  longint cycle;

  always #5 clk = ~clk;

  krk_error_collector #(
      .N_SOURCES(Sources),
      .DEPTH    (Depth)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .now_i         (now),
      .event_i       (events),
      .record_valid_o(record_valid),
      .record_ready_i(record_ready),
      .record_o      (record),
      .drop_o        (drop),
      .irq_set_o     (irq_set)
  );

  // Interrupt cause of each error cause, from the cause table
  function automatic logic [N_IRQ_CAUSES-1:0] expected_irq(error_cause_e cause);
    logic [N_IRQ_CAUSES-1:0] irq;
    irq = '0;
    case (cause)
      ERR_ILLEGAL_OPCODE, ERR_IMEM_PARITY, ERR_PC_RANGE, ERR_TIMELINE, ERR_NOT_OWNER,
          ERR_ACQUIRE_ILLEGAL:
      irq[2] = 1'b1;
      ERR_LATE_EVENT, ERR_CHAIN_END: irq[4] = 1'b1;
      ERR_FROZEN_LANE: irq[5] = 1'b1;
      ERR_SYNC_ALARM, ERR_SYNC_MISSING: irq[3] = 1'b1;
      ERR_BARRIER_BROKEN, ERR_BARRIER_TIMEOUT: irq[6] = 1'b1;
      ERR_LINK_CRC, ERR_LINK_FRAMING, ERR_LINK_GAP, ERR_LINK_TX_DROP, ERR_LINK_VERSION,
          ERR_LINK_CHANNEL:
      irq[8] = 1'b1;
      default: ;
    endcase
    return irq;
  endfunction

  localparam int NumCauses = 20;
  localparam error_cause_e Causes[NumCauses] = '{
      ERR_ILLEGAL_OPCODE,
      ERR_IMEM_PARITY,
      ERR_PC_RANGE,
      ERR_TIMELINE,
      ERR_NOT_OWNER,
      ERR_ACQUIRE_ILLEGAL,
      ERR_LATE_EVENT,
      ERR_CHAIN_END,
      ERR_FROZEN_LANE,
      ERR_SYNC_ALARM,
      ERR_SYNC_MISSING,
      ERR_BARRIER_BROKEN,
      ERR_BARRIER_TIMEOUT,
      ERR_LINK_CRC,
      ERR_LINK_FRAMING,
      ERR_LINK_GAP,
      ERR_LINK_TX_DROP,
      ERR_LINK_VERSION,
      ERR_LINK_CHANNEL,
      ERR_ACQUIRE_REFUSED
  };

  // Source of each input: the last one is the link receiver's channel source,
  // and the others count down from the highest instance index
  function automatic error_source_t source_of(int s);
    error_source_t source;
    if (s == Sources - 1) begin
      source.unit  = SRC_LINK_RX;
      source.index = FORMAT_INDEX_W'(LINK_RX_CHANNEL_INDEX);
    end else begin
      source.unit  = SRC_TRIGGER_QUEUE;
      source.index = FORMAT_INDEX_W'(FORMAT_UNITS - 1 - s);
    end
    return source;
  endfunction

  // Scoreboard: every event carries a unique serial in its detail field
  typedef struct {
    error_source_t source;
    error_cause_e  cause;
    timestamp_t    raised;
  } sent_t;

  sent_t sent[longint];
  int sent_count;
  int received_count;
  int dropped_count;
  timestamp_t last_raised;
  logic [N_IRQ_CAUSES-1:0] irq_expected;
  longint serial;
  error_source_t order[$];
  int event_percent;
  int ready_percent;

  task automatic check(string what, logic ok);
    checks++;
    if (!ok) begin
      $display("FAIL: %s (cycle %0d)", what, cycle);
      errors++;
    end
  endtask

  // Count drops and check causes of the previous rising edge
  always @(negedge clk) begin
    if ($time > 0 && rst_n) begin
      cycle <= cycle + 1;
      if (cycle > WatchdogCycles) begin
        $display("FAIL: watchdog expired");
        $finish;
      end
      dropped_count <= dropped_count + int'(drop);
      check($sformatf("interrupt causes %h, expected %h", irq_set, irq_expected),
            irq_set == irq_expected);
    end
  end

  logic [RECORD_W-1:0] record_bits;
  assign record_bits = record;

  // Check the record taken at the next rising edge, after the inputs settle
  always @(negedge clk) begin
    #2;
    if ($time > 0 && rst_n && record_valid && record_ready) begin
      received_count <= received_count + 1;
      check("record type", record.rtype == REC_ERROR && record.ring_phase == 1'b0);
      if (!sent.exists(longint'(record.detail))) begin
        check($sformatf("record %0d was sent once", record.detail), 1'b0);
      end else begin
        sent_t entry;
        entry = sent[longint'(record.detail)];
        check("record source", record.source == entry.source);

        // Check the field positions of the error record table
        check("ring phase and type in 127:124", record_bits[127:124] == 4'h4);
        check("timestamp in 63:0", record_bits[63:0] == entry.raised);
        check("source unit in 123:120", record_bits[123:120] == entry.source.unit);
        check("source instance in 119:115", record_bits[119:115] == entry.source.index);
        check("cause in 114:107", record_bits[114:107] == entry.cause);
        check("detail in 106:64", record_bits[106:64] == record.detail);
        check("record cause", record.cause == entry.cause);
        check($sformatf("record time %0d, raised %0d", record.time_stamp, entry.raised),
              record.time_stamp == entry.raised);
        check("records in order of arrival", record.time_stamp >= last_raised);
        last_raised <= record.time_stamp;
        order.push_back(record.source);
        sent.delete(longint'(record.detail));
      end
    end
  end

  // New events for the next rising edge
  task automatic raise(logic [Sources-1:0] mask);
    irq_expected = '0;
    for (int s = 0; s < Sources; s++) begin
      events[s] = '0;
      if (mask[s]) begin
        error_cause_e cause;
        cause = Causes[$urandom_range(0, NumCauses-1)];
        events[s].valid = 1'b1;
        events[s].source = source_of(s);
        events[s].cause = cause;
        events[s].detail = ERROR_DETAIL_W'(serial);
        sent[serial] = '{source: source_of(s), cause: cause, raised: now};
        serial++;
        sent_count++;
        irq_expected |= expected_irq(cause);
      end
    end
  endtask

  task automatic step(logic [Sources-1:0] mask, logic ready);
    @(negedge clk);
    #1;
    raise(mask);
    record_ready = ready;
  endtask

  task automatic drain();
    for (int n = 0; n < 4 * (Depth + Sources); n++) step('0, 1'b1);
  endtask

  task automatic expect_totals(string what, int drops);
    check($sformatf(
          "%s: %0d received, %0d dropped, %0d sent", what, received_count, dropped_count, sent_count
          ), received_count + dropped_count == sent_count);
    check($sformatf("%s: %0d dropped, expected %0d", what, dropped_count, drops),
          dropped_count == drops);
  endtask

  always @(posedge clk) begin
    now <= now + 1;
  end

  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    now = 64'h0000_0001_0000_0000;
    events = '0;
    record_ready = 1'b1;
    errors = 0;
    checks = 0;
    cycle = 0;
    sent_count = 0;
    received_count = 0;
    dropped_count = 0;
    last_raised = '0;
    irq_expected = '0;
    serial = 0;

    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every source at once: all kept, no drop
    $display("[%0d] all sources in one cycle", cycle);
    step('1, 1'b1);
    drain();
    expect_totals("simultaneous events", 0);

    // Events of one cycle leave round robin from the last source served
    $display("[%0d] round-robin order", cycle);
    step(Sources'(3'b111), 1'b1);
    drain();
    order.delete();
    step('1, 1'b1);
    drain();
    begin
      logic in_turn;
      in_turn = order.size() == Sources;
      foreach (order[n]) in_turn &= order[n] == source_of((n + 3) % Sources);
      check($sformatf("round-robin order %p", order), in_turn);
    end
    expect_totals("round robin", 0);

    // A source whose staged event has not yet left loses its next event
    $display("[%0d] second events behind staged ones", cycle);
    step('1, 1'b1);
    step('0, 1'b1);
    step('1, 1'b1);
    drain();
    expect_totals("second events two cycles later", Sources - 2);

    // A held buffer: eight records, one staged event, then drops
    $display("[%0d] buffer full", cycle);
    for (int n = 0; n < 12; n++) step(Sources'(1), 1'b0);
    step('0, 1'b0);
    drain();
    expect_totals("one source with the buffer held", Sources - 2 + 3);

    // Staged events of every source wait behind a full buffer
    $display("[%0d] staging behind a full buffer", cycle);
    for (int n = 0; n < Depth; n++) step(Sources'(2), 1'b0);
    step('1, 1'b0);
    step('1, 1'b0);
    drain();
    expect_totals("all sources behind a full buffer", Sources - 2 + 3 + Sources);

    // Random traffic with back-pressure
    $display("[%0d] random traffic", cycle);
    for (int phase = 0; phase < 4; phase++) begin
      event_percent = phase == 0 ? 5 : phase == 1 ? 15 : phase == 2 ? 30 : 60;
      ready_percent = phase == 3 ? 50 : 90;
      for (int n = 0; n < RandomCycles / 4; n++) begin
        logic [Sources-1:0] mask;
        for (int s = 0; s < Sources; s++) mask[s] = $urandom_range(0, 99) < event_percent;
        step(mask, $urandom_range(0, 99) < ready_percent);
      end
      drain();
      $display("[%0d] %0d events, %0d records, %0d dropped", cycle, sent_count, received_count,
               dropped_count);
    end
    check("every sent event received or dropped", received_count + dropped_count == sent_count);
    check("no record left over", sent.num() == dropped_count);

    // Reset with events staged and buffered
    $display("[%0d] reset with records held", cycle);
    for (int n = 0; n < 4; n++) step('1, 1'b0);
    step('0, 1'b0);
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    check("nothing valid in reset", !record_valid);
    rst_n = 1'b1;
    sent.delete();
    last_raised = '0;
    received_count = 0;
    dropped_count = 0;
    sent_count = 0;
    step('1, 1'b1);
    drain();
    expect_totals("events after reset", 0);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS error_collector");
    end else begin
      $display("FAIL error_collector: %0d errors", errors);
    end
    $finish;
  end

endmodule
