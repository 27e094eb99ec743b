// Barrier testbench

module tb_krk_barrier
  import krk_pkg::*;
;

  localparam int NumSeq = N_SEQUENCERS;
  localparam longint WatchdogCycles = 200000;
  localparam logic [63:0] TsBase = 64'h0000_0000_ffff_ff00;
  // Answer to the last arrival, one more with the sixth stage past 16 members
  localparam longint ReleaseLatency = NumSeq > 16 ? 6 : 5;
  localparam int RandomRounds = 400;

  typedef logic [NumSeq-1:0] mask_t;

  logic clk;
  logic rst_n;
  longint cyc;
  int errors;
  time_info_t time_info;
  barrier_req_t req[NumSeq];
  barrier_rsp_t rsp[NumSeq];
  error_event_t error;

  krk_barrier dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .time_i (time_info),
      .req_i  (req),
      .rsp_o  (rsp),
      .error_o(error)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial forever begin
    @(posedge clk);
    cyc++;
    if (cyc > WatchdogCycles) begin
      $display("FAIL watchdog expired");
      $fatal(1);
    end
    #1;
    time_info.now = TsBase + 64'(cyc);
  end

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("FAIL %s (cycle %0d)", what, cyc);
    end
  endtask

  task automatic step(int cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // Member models: a member leaves in the cycle after its answer
  logic [NumSeq-1:0] answered;
  logic [NumSeq-1:0] released;
  logic [NumSeq-1:0] broken;
  longint answer_cycle[NumSeq];
  logic [63:0] answer_cursor[NumSeq];
  phase_t answer_phase[NumSeq];

  typedef struct packed {
    logic [63:0] cycle;
    error_event_t err;
  } error_rec_t;

  error_rec_t error_log[$];

  initial forever begin
    @(negedge clk);
    if (rst_n) begin
      for (int s = 0; s < NumSeq; s++) begin
        if (rsp[s].release_now || rsp[s].broken) begin
          check(req[s].waiting, $sformatf("answer to member %0d that is not waiting", s));
          check(!(rsp[s].release_now && rsp[s].broken), "release and break together");
          answered[s] = 1'b1;
          released[s] = rsp[s].release_now;
          broken[s] = rsp[s].broken;
          answer_cycle[s] = cyc;
          answer_cursor[s] = rsp[s].cursor;
          answer_phase[s] = rsp[s].cursor_phase;
        end
      end
      if (error.valid) error_log.push_back('{cycle: cyc, err: error});
    end
  end

  initial forever begin
    @(posedge clk);
    #1;
    for (int s = 0; s < NumSeq; s++) begin
      if (answered[s] && answer_cycle[s] == cyc - 1) req[s].waiting = 1'b0;
    end
  end

  task automatic arrive(int s, mask_t mask, logic [63:0] cursor, phase_t phase,
                        int timeout);
    req[s].active = 1'b1;
    req[s].waiting = 1'b1;
    req[s].mask = mask | mask_t'(1) << s;
    req[s].cursor = cursor;
    req[s].cursor_phase = phase;
    req[s].timeout_at = 32'(TsBase + 64'(cyc)) + 32'(timeout);
    answered[s] = 1'b0;
    released[s] = 1'b0;
    broken[s] = 1'b0;
  endtask

  // Members above sixteen exist only in the larger size
  function automatic longint answer_cycle_of(int s);
    foreach (answer_cycle[m]) if (m == s) return answer_cycle[m];
    return -1;
  endfunction

  task automatic set_active(int s, bit active);
    req[s%NumSeq].active = active;
    if (!active) req[s%NumSeq].waiting = 1'b0;
  endtask

  task automatic idle_all();
    for (int s = 0; s < NumSeq; s++) begin
      req[s] = '0;
      answered[s] = 1'b0;
      released[s] = 1'b0;
      broken[s] = 1'b0;
    end
    step(3);
    error_log.delete();
  endtask

  task automatic wait_answers(mask_t members, int limit = 200);
    int waited = 0;
    while ((answered & members) != members && waited < limit) begin
      step();
      waited++;
    end
    check((answered & members) == members, $sformatf("members %0h not all answered", members));
    step(2);
  endtask

  task automatic expect_release(mask_t members, logic [63:0] cursor, phase_t phase,
                                string what);
    longint cycle = -1;
    for (int s = 0; s < NumSeq; s++) begin
      if (members[s]) begin
        check(released[s] && !broken[s], $sformatf("%s: member %0d released", what, s));
        check(answer_cursor[s] == cursor && answer_phase[s] == phase, $sformatf(
              "%s: member %0d cursor %0h.%0d, expected %0h.%0d", what, s, answer_cursor[s],
              answer_phase[s], cursor, phase));
        if (cycle < 0) cycle = answer_cycle[s];
        check(answer_cycle[s] == cycle, $sformatf("%s: member %0d leaves alone", what, s));
      end
    end
  endtask

  task automatic expect_break(mask_t members, string what);
    longint cycle = -1;
    for (int s = 0; s < NumSeq; s++) begin
      if (members[s]) begin
        check(broken[s] && !released[s], $sformatf("%s: member %0d broken", what, s));
        if (cycle < 0) cycle = answer_cycle[s];
        check(answer_cycle[s] == cycle, $sformatf("%s: member %0d leaves alone", what, s));
      end
    end
  endtask

  task automatic expect_error(int index, error_cause_e cause, mask_t mask, string what);
    bit found = 0;
    foreach (error_log[i]) begin
      if (error_log[i].err.source == '{unit: SRC_BARRIER, index: SEQ_W'(index)}
          && error_log[i].err.cause == cause
          && error_log[i].err.detail == ERROR_DETAIL_W'(FORMAT_MASK_W'(mask))) begin
        found = 1;
      end
    end
    check(found, $sformatf("%s: error record from member %0d", what, index));
  endtask

  // Test: normal release with the largest cursor
  task automatic test_release();
    longint last_arrival;
    $display("[%0d] release with the largest cursor", cyc);
    idle_all();
    for (int s = 0; s < NumSeq; s++) req[s].active = 1'b1;
    arrive(1, 'h0212, 64'h0000_0001_0000_0005, 3'd5, 1000);
    step(3);
    arrive(4, 'h0212, 64'h0000_0001_0000_0007, 3'd2, 1000);
    step(7);
    check(answered == '0, "no answer before the last member");
    arrive(9, 'h0212, 64'h0000_0001_0000_0007, 3'd4, 1000);
    last_arrival = cyc;
    wait_answers('h0212);
    expect_release('h0212, 64'h0000_0001_0000_0007, 3'd4, "three members");
    check(answer_cycle[9] - last_arrival == ReleaseLatency, $sformatf(
          "release %0d cycles after the last arrival", answer_cycle[9] - last_arrival));
    check(error_log.size() == 0, "no error record for a release");

    // A barrier of the sequencer alone
    arrive(3, 'h0000, 64'h1234, 3'd1, 1000);
    wait_answers('h0008);
    expect_release('h0008, 64'h1234, 3'd1, "sequencer alone");

    // Two groups complete in the same cycle
    arrive(0, 'h0003, 64'h100, 3'd0, 1000);
    arrive(1, 'h0003, 64'h200, 3'd0, 1000);
    arrive(2, 'h000c, 64'h50, 3'd3, 1000);
    arrive(3, 'h000c, 64'h40, 3'd5, 1000);
    wait_answers('h000f);
    expect_release('h0003, 64'h200, 3'd0, "first of two groups");
    expect_release('h000c, 64'h50, 3'd3, "second of two groups");
    check(answer_cycle[2] == answer_cycle[0] + 1, "second group one cycle later");
  endtask

  // Test: level-sensitive breaks
  task automatic test_breaks();
    $display("[%0d] member never started", cyc);
    idle_all();
    for (int s = 1; s < NumSeq; s++) req[s].active = 1'b1;
    arrive(5, 'h0001, 64'h10, 3'd0, 1000);
    wait_answers('h0020);
    expect_break('h0020, "member never started");
    check(answer_cycle[5] <= cyc, "break answered");
    step(4);
    expect_error(5, ERR_BARRIER_BROKEN, 'h0021, "member never started");
    check(error_log.size() == 1, "one record");

    $display("[%0d] member halted before the others arrive", cyc);
    idle_all();
    for (int s = 0; s < NumSeq; s++) req[s].active = 1'b1;
    arrive(2, 'h0064, 64'h10, 3'd0, 1000);
    arrive(5, 'h0064, 64'h20, 3'd0, 1000);
    step(10);
    check(answered == '0, "members wait while the third runs");
    set_active(6, 1'b0);
    wait_answers('h0024);
    expect_break('h0024, "member halted");
    step(4);
    check(error_log.size() == 1, "one record for the group");
    expect_error(2, ERR_BARRIER_BROKEN, 'h0064, "member halted");

    $display("[%0d] cyclic mismatched masks", cyc);
    idle_all();
    for (int s = 0; s < NumSeq; s++) req[s].active = 1'b1;
    arrive(7, 'h0180, 64'h10, 3'd0, 1000);
    arrive(8, 'h0500, 64'h10, 3'd0, 1000);
    arrive(10, 'h0480, 64'h10, 3'd0, 1000);
    wait_answers('h0580);
    expect_break('h0580, "cyclic masks");
    step(6);
    check(error_log.size() == 3, $sformatf("%0d records for three groups", error_log.size()));
    expect_error(7, ERR_BARRIER_BROKEN, 'h0180, "cyclic masks");
    expect_error(8, ERR_BARRIER_BROKEN, 'h0500, "cyclic masks");
    expect_error(10, ERR_BARRIER_BROKEN, 'h0480, "cyclic masks");

    $display("[%0d] member in reset or done while waiting", cyc);
    idle_all();
    for (int s = 0; s < NumSeq; s++) req[s].active = 1'b1;
    arrive(12, 'h3000, 64'h10, 3'd0, 1000);
    step(3);
    arrive(13, 'h3000, 64'h20, 3'd0, 1000);
    set_active(13, 1'b0);
    wait_answers('h1000);
    expect_break('h1000, "member left");
  endtask

  // Test: timeouts
  task automatic test_timeout();
    longint arrival;
    $display("[%0d] timeout", cyc);
    idle_all();
    for (int s = 0; s < NumSeq; s++) req[s].active = 1'b1;
    arrive(11, 'h1800, 64'h10, 3'd0, 20);
    arrival = cyc;
    wait_answers('h0800);
    expect_break('h0800, "timeout");
    check(answer_cycle[11] == arrival + 21, $sformatf("timeout answered %0d cycles after arrival",
                                                      answer_cycle[11] - arrival));
    step(3);
    expect_error(11, ERR_BARRIER_TIMEOUT, 'h1800, "timeout");

    // The earliest timeout of a group breaks every waiting member
    idle_all();
    for (int s = 0; s < NumSeq; s++) req[s].active = 1'b1;
    arrive(0, 'h0007, 64'h10, 3'd0, 500);
    arrive(1, 'h0007, 64'h10, 3'd0, 15);
    wait_answers('h0003);
    expect_break('h0003, "group timeout");
    step(3);
    check(error_log.size() == 1, "one record for a group timeout");
    expect_error(0, ERR_BARRIER_TIMEOUT, 'h0007, "group timeout");

    // Completion wins over a timeout that passes while the maximum is formed
    idle_all();
    for (int s = 0; s < NumSeq; s++) req[s].active = 1'b1;
    arrive(4, 'h0030, 64'h77, 3'd1, 8);
    step(7);
    arrive(5, 'h0030, 64'h66, 3'd0, 1000);
    wait_answers('h0030);
    expect_release('h0030, 64'h77, 3'd1, "completion before the timeout");
  endtask

  // Test: groups that reach past the sixteenth member
  task automatic test_wide();
    mask_t everyone;
    mask_t upper;
    longint last_arrival;
    everyone = '1;
    upper = everyone & ~mask_t'('hffff);

    $display("[%0d] every member, the largest cursor on the last one", cyc);
    idle_all();
    for (int s = 0; s < NumSeq; s++) req[s].active = 1'b1;
    for (int s = 0; s < NumSeq - 1; s++) begin
      arrive(s, everyone, 64'h0000_0002_0000_0000 + 64'(s), 3'(s % 6), 1000);
      if (s % 5 == 4) step();
    end
    step(4);
    check(answered == '0, "no answer before the last member");
    arrive(NumSeq - 1, everyone, 64'h0000_0002_0000_0100, 3'd1, 1000);
    last_arrival = cyc;
    wait_answers(everyone);
    expect_release(everyone, 64'h0000_0002_0000_0100, 3'd1, "every member");
    check(answer_cycle[0] - last_arrival == ReleaseLatency, $sformatf(
          "release %0d cycles after the last arrival", answer_cycle[0] - last_arrival));

    // The padding keys are zero and lose to a member whose cursor is zero
    arrive(NumSeq - 1, mask_t'(1) << (NumSeq - 2), 64'h0, 3'd0, 1000);
    arrive(NumSeq - 2, mask_t'(1) << (NumSeq - 1), 64'h0, 3'd0, 1000);
    wait_answers(mask_t'(3) << (NumSeq - 2));
    expect_release(mask_t'(3) << (NumSeq - 2), 64'h0, 3'd0, "top pair at cursor zero");

    $display("[%0d] groups above sixteen complete together", cyc);
    idle_all();
    for (int s = 0; s < NumSeq; s++) req[s].active = 1'b1;
    arrive(2, mask_t'(1) << 20, 64'h300, 3'd2, 1000);
    arrive(20, mask_t'(1) << 2, 64'h301, 3'd0, 1000);
    arrive(17, mask_t'(1) << 22, 64'h500, 3'd4, 1000);
    arrive(22, mask_t'(1) << 17, 64'h400, 3'd5, 1000);
    last_arrival = cyc;
    wait_answers(mask_t'(1) << 2 | mask_t'(1) << 17 | mask_t'(1) << 20 | mask_t'(1) << 22);
    expect_release(mask_t'(1) << 2 | mask_t'(1) << 20, 64'h301, 3'd0, "members 2 and 20");
    expect_release(mask_t'(1) << 17 | mask_t'(1) << 22, 64'h500, 3'd4, "members 17 and 22");
    check(answer_cycle[2] - last_arrival == ReleaseLatency, "lower group first");
    check(answer_cycle_of(17) == answer_cycle[2] + 1, "upper group one cycle later");

    $display("[%0d] member above sixteen never started", cyc);
    idle_all();
    for (int s = 0; s < NumSeq - 1; s++) req[s].active = 1'b1;
    arrive(0, mask_t'(1) << (NumSeq - 1), 64'h10, 3'd0, 1000);
    arrive(18, mask_t'(1) << (NumSeq - 1), 64'h10, 3'd0, 1000);
    wait_answers(mask_t'(1) | mask_t'(1) << 18);
    expect_break(mask_t'(1), "member never started, lower waiter");
    expect_break(mask_t'(1) << 18, "member never started, upper waiter");
    step(4);
    check(error_log.size() == 2, $sformatf("%0d records for two groups", error_log.size()));
    expect_error(0, ERR_BARRIER_BROKEN, mask_t'(1) | mask_t'(1) << (NumSeq - 1),
                 "member never started");
    expect_error(18, ERR_BARRIER_BROKEN, mask_t'(1) << 18 | mask_t'(1) << (NumSeq - 1),
                 "member never started");

    $display("[%0d] mismatched masks across sixteen", cyc);
    idle_all();
    for (int s = 0; s < NumSeq; s++) req[s].active = 1'b1;
    arrive(15, mask_t'(1) << 16, 64'h10, 3'd0, 1000);
    arrive(16, mask_t'(1) << 15 | mask_t'(1) << 21, 64'h10, 3'd0, 1000);
    arrive(21, mask_t'(1) << 15 | mask_t'(1) << 16 | mask_t'(1) << 23, 64'h10, 3'd0, 1000);
    wait_answers(mask_t'(1) << 15 | mask_t'(1) << 16 | mask_t'(1) << 21);
    expect_break(mask_t'(1) << 15 | mask_t'(1) << 16 | mask_t'(1) << 21, "mismatched masks");
    step(6);
    check(error_log.size() == 3, $sformatf("%0d records for three groups", error_log.size()));
    expect_error(15, ERR_BARRIER_BROKEN, mask_t'(3) << 15, "mismatched masks");
    expect_error(16, ERR_BARRIER_BROKEN, mask_t'(1) << 15 | mask_t'(1) << 16 | mask_t'(1) << 21,
                 "mismatched masks");
    expect_error(21, ERR_BARRIER_BROKEN, mask_t'(1) << 15 | mask_t'(1) << 16 | mask_t'(1) << 21 |
                 mask_t'(1) << 23, "mismatched masks");

    $display("[%0d] timeout of a group above sixteen", cyc);
    idle_all();
    for (int s = 0; s < NumSeq; s++) req[s].active = 1'b1;
    for (int s = 16; s < NumSeq - 2; s++) arrive(s, upper, 64'h10, 3'd0, 200);
    step(3);
    arrive(NumSeq - 2, upper, 64'h10, 3'd0, 12);
    last_arrival = cyc;
    wait_answers(upper & ~(mask_t'(1) << (NumSeq - 1)));
    expect_break(upper & ~(mask_t'(1) << (NumSeq - 1)), "upper group timeout");
    check(answer_cycle_of(16) == last_arrival + 13, $sformatf(
          "timeout answered %0d cycles after arrival", answer_cycle_of(16) - last_arrival));
    step(3);
    check(error_log.size() == 1, "one record for the upper group");
    expect_error(16, ERR_BARRIER_TIMEOUT, upper, "upper group timeout");
  endtask

  // Test: reset in the middle of a wait
  task automatic test_reset();
    $display("[%0d] reset while members wait", cyc);
    idle_all();
    for (int s = 0; s < NumSeq; s++) req[s].active = 1'b1;
    arrive(0, 'h0003, 64'h10, 3'd0, 1000);
    arrive(1, 'h0003, 64'h20, 3'd0, 1000);
    step(2);
    rst_n = 1'b0;
    step(3);
    for (int s = 0; s < NumSeq; s++) begin
      check(!rsp[s].release_now && !rsp[s].broken, "no answer in reset");
    end
    check(!error.valid, "no record in reset");
    rst_n = 1'b1;
    wait_answers('h0003);
    expect_release('h0003, 64'h20, 3'd0, "release after reset");
  endtask

  // Test: random arrivals, checked for whole-group exits and liveness
  task automatic test_random();
    mask_t masks[4];
    int group_of[NumSeq];
    int released_groups = 0;
    int broken_members = 0;
    $display("[%0d] random groups", cyc);
    idle_all();
    for (int round = 0; round < RandomRounds; round++) begin
      mask_t members;
      logic [66:0] best;
      int first;
      mask_t expected_release;
      answered = '0;
      released = '0;
      broken = '0;
      for (int s = 0; s < NumSeq; s++) begin
        req[s] = '0;
        req[s].active = $urandom_range(9) != 0;
        group_of[s] = -1;
      end
      for (int g = 0; g < 4; g++) masks[g] = mask_t'($urandom) & mask_t'($urandom);
      members = '0;
      for (int s = 0; s < NumSeq; s++) begin
        for (int g = 0; g < 4; g++) begin
          if (masks[g][s] && group_of[s] < 0 && req[s].active) group_of[s] = g;
        end
      end

      // Members arrive in random order over a few cycles
      for (int t = 0; t < 8; t++) begin
        for (int s = 0; s < NumSeq; s++) begin
          if (group_of[s] >= 0 && !members[s] && $urandom_range(3) == 0) begin
            arrive(s, masks[group_of[s]], 64'($urandom_range(1000)), 3'($urandom_range(5)),
                   int'($urandom_range(40, 5)));
            members[s] = 1'b1;
          end
        end
        step();
      end
      wait_answers(members, 100);

      // A group whose members all arrived and stayed active leaves as one
      expected_release = '0;
      for (int g = 0; g < 4; g++) begin
        mask_t group;
        group = '0;
        for (int s = 0; s < NumSeq; s++) if (members[s] && group_of[s] == g) group[s] = 1'b1;
        if (group != '0 && (released & group) != '0) begin
          best = '0;
          first = -1;
          for (int s = 0; s < NumSeq; s++) begin
            if (group[s] && {req[s].cursor, req[s].cursor_phase} > best) begin
              best = {req[s].cursor, req[s].cursor_phase};
            end
            if (group[s] && first < 0) first = s;
          end
          check((released & group) == group, "released group leaves whole");
          check((masks[g] & ~group) == '0, "released group has every member of its mask");
          for (int s = 0; s < NumSeq; s++) begin
            if (group[s]) begin
              check({answer_cursor[s], answer_phase[s]} == best, "random release cursor");
              check(answer_cycle[s] == answer_cycle[first], "random group leaves in one cycle");
            end
          end
          expected_release |= group;
          released_groups++;
        end
      end
      check((released & ~expected_release) == '0, "release outside a complete group");
      broken_members += $countones(broken);
      step(2);
    end
    $display("[%0d] %0d groups released, %0d members broken", cyc, released_groups,
             broken_members);
    check(released_groups > RandomRounds / 4, "random rounds release groups");
    check(broken_members > RandomRounds / 4, "random rounds break groups");
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    rst_n = 1'b0;
    time_info = '0;
    answered = '0;
    released = '0;
    broken = '0;
    for (int s = 0; s < NumSeq; s++) req[s] = '0;
    $display("[0] barrier testbench");
    step(4);
    rst_n = 1'b1;
    step(2);

    test_release();
    test_breaks();
    test_timeout();
    if (NumSeq > 16) test_wide();
    test_reset();
    test_random();

    if (errors == 0) begin
      $display("PASS tb_krk_barrier after %0d cycles", cyc);
      $finish;
    end else begin
      $display("FAIL tb_krk_barrier with %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
