// Router testbench

module tb_krk_router;

  import krk_pkg::*;
  import krk_router_model_pkg::*;

  localparam int RandomCycles = 120000;
  localparam int WatchdogCycles = 400000;
  localparam int HotChannels = 4;

  logic clk;
  logic rst_n;
  time_info_t time_info;
  result_t local_result[NumChannels];
  result_t remote_result[NumChannels];
  logic link_gap;
  arm_req_t arm[NumSequencers];
  parity_arm_t parity_arm[NumSequencers];
  logic [NumSequencers-1:0] release_valid;
  logic [SLOT_W-1:0] release_slot[NumSequencers];
  logic [NumSequencers-1:0] soft_reset;
  slot_status_t slot_status[NumSequencers][NumSlots];
  logic [NumParity-1:0] parity_enable;
  logic [SEQ_W-1:0] parity_owner[NumParity];
  result_t local_out[NumChannels];
  result_t remote_out[NumChannels];
  logic [NumChannels-1:0] remote_record_enable;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;

  krk_router u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .local_time_i          (time_info),
      .remote_time_i         (time_info),
      .parity_time_i         (time_info),
      .wait_time_i           (time_info),
      .local_i               (local_result),
      .remote_i              (remote_result),
      .link_gap_i            (link_gap),
      .arm_i                 (arm),
      .parity_arm_i          (parity_arm),
      .release_valid_i       (release_valid),
      .release_slot_i        (release_slot),
      .soft_reset_i          (soft_reset),
      .slot_status_o         (slot_status),
      .parity_enable_o       (parity_enable),
      .parity_owner_o        (parity_owner),
      .local_o               (local_out),
      .remote_o              (remote_out),
      .remote_record_enable_o(remote_record_enable),
      .reg_req_i             (reg_req),
      .reg_rsp_o             (reg_rsp)
  );

  // Delivery properties, also proven at a small size
  krk_router_check u_check (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_i         (time_info),
      .local_i        (local_result),
      .remote_i       (remote_result),
      .arm_i          (arm),
      .release_valid_i(release_valid),
      .release_slot_i (release_slot),
      .soft_reset_i   (soft_reset),
      .slot_status_i  (slot_status)
  );

  router_model model;
  stimulus_t next;
  int errors;
  int cycle_count;
  timestamp_t now;
  epoch_t epoch;
  int soft_reset_left[NumSequencers];
  logic started;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string message);
    $display("FAIL cycle %0d: %s", cycle_count, message);
    errors++;
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Compare every output with the model
  task automatic check_outputs();
    for (int s = 0; s < NumSequencers; s++) begin
      for (int k = 0; k < NumSlots; k++) begin
        if (slot_status[s][k] != model.requests[s][k].status) begin
          fail($sformatf(
               "sequencer %0d slot %0d status %h, expected %h",
               s,
               k,
               slot_status[s][k],
               model.requests[s][k].status
               ));
        end
      end
    end
    for (int u = 0; u < NumParity; u++) begin
      if (parity_enable[u] != model.bound[u] || parity_owner[u] != model.owner[u]) begin
        fail($sformatf(
             "parity %0d owner %b/%0d, expected %b/%0d",
             u,
             parity_enable[u],
             parity_owner[u],
             model.bound[u],
             model.owner[u]
             ));
      end
    end
    if (remote_record_enable != model.remote_record_enable) begin
      fail("remote record enable differs");
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (local_out[c].valid != model.local_out[c].valid
          || (local_out[c].valid && local_out[c] != model.local_out[c])) begin
        fail($sformatf("local stream %0d differs", c));
      end
      if (remote_out[c].valid != model.remote_out[c].valid
          || (remote_out[c].valid && remote_out[c] != model.remote_out[c])) begin
        fail($sformatf("remote stream %0d differs", c));
      end
    end
    if (reg_rsp.ack != model.response.ack) begin
      fail($sformatf("register ack %b, expected %b", reg_rsp.ack, model.response.ack));
    end else if (reg_rsp.ack && (reg_rsp.resp != model.response.resp
                                 || reg_rsp.rdata != model.response.rdata)) begin
      fail($sformatf(
           "register response %s %h, expected %s %h",
           reg_rsp.resp.name(),
           reg_rsp.rdata,
           model.response.resp.name(),
           model.response.rdata
           ));
    end
  endtask

  // Clear the inputs of the next cycle
  task automatic idle_inputs();
    next.reset = 1'b0;
    next.time_info = '0;
    next.link_gap = 1'b0;
    next.reg_req = '0;
    for (int c = 0; c < NumChannels; c++) begin
      next.local_result[c] = result_t'({$urandom, $urandom, $urandom, $urandom});
      next.local_result[c].valid = 1'b0;
      next.remote_result[c] = result_t'({$urandom, $urandom, $urandom, $urandom});
      next.remote_result[c].valid = 1'b0;
    end
    for (int s = 0; s < NumSequencers; s++) begin
      next.arm[s] = arm_req_t'({$urandom, $urandom, $urandom});
      next.arm[s].valid = 1'b0;
      next.parity_arm[s] = parity_arm_t'({$urandom, $urandom, $urandom});
      next.parity_arm[s].valid = 1'b0;
      next.release_valid[s] = 1'b0;
      next.release_slot[s] = SLOT_W'($urandom);
      next.soft_reset[s] = 1'b0;
    end
  endtask

  // Each cycle: check the outputs, drive the prepared inputs, step the model
  event applied;

  initial
    forever begin
      @(negedge clk);
      if (started) begin
        check_outputs();
        now++;
        next.time_info.now = now;
        next.time_info.epoch = epoch;
        rst_n = !next.reset;
        time_info = next.time_info;
        local_result = next.local_result;
        remote_result = next.remote_result;
        link_gap = next.link_gap;
        arm = next.arm;
        parity_arm = next.parity_arm;
        for (int s = 0; s < NumSequencers; s++) begin
          release_valid[s] = next.release_valid[s];
          release_slot[s] = next.release_slot[s];
          soft_reset[s] = next.soft_reset[s];
        end
        reg_req = next.reg_req;
        model.step(next);
        cycle_count++;
        if (cycle_count > WatchdogCycles) begin
          $fatal(1, "watchdog: test did not finish");
        end
        idle_inputs();
        ->applied;
      end
    end

  task automatic cycle();
    @(applied);
  endtask

  function automatic result_t make_result(int channel, int serial, deadline_t open_cycle,
                                          epoch_t result_epoch, int state, logic is_remote);
    result_t result;
    result = result_t'({$urandom, $urandom, $urandom, $urandom});
    result.valid = 1'b1;
    result.tag = {CHANNEL_W'(channel), SERIAL_W'(serial)};
    result.state = STATE_W'(state);
    result.epoch = result_epoch;
    result.loads = '0;
    result.open_time = {8'($urandom), open_cycle};
    result.flags = '0;
    result.flags.remote = is_remote;
    return result;
  endfunction

  function automatic deadline_t ago(int cycles);
    return deadline_t'(now) - deadline_t'(cycles);
  endfunction

  task automatic arm_slot(int s, int k, source_kind_e kind, int index, int serial,
                          deadline_t not_before);
    next.arm[s].valid = 1'b1;
    next.arm[s].slot = SLOT_W'(k);
    next.arm[s].kind = kind;
    next.arm[s].index = CHANNEL_W'(index);
    next.arm[s].serial = SERIAL_W'(serial);
    next.arm[s].not_before = not_before;
  endtask

  // Masks come in the format width, so one literal serves every size
  task automatic arm_parity(int s, int unit, logic [FORMAT_MASK_W-1:0] local_mask,
                            logic [FORMAT_MASK_W-1:0] remote_mask, deadline_t not_before);
    next.parity_arm[s].valid = 1'b1;
    next.parity_arm[s].unit = PARITY_W'(unit);
    next.parity_arm[s].local_mask = local_mask[NumChannels-1:0];
    next.parity_arm[s].remote_mask = remote_mask[NumChannels-1:0];
    next.parity_arm[s].not_before = not_before;
  endtask

  task automatic register_access(logic write, logic [11:0] offset, logic [31:0] data);
    next.reg_req.valid = 1'b1;
    next.reg_req.write = write;
    next.reg_req.addr  = WIN_ROUTER + REG_ADDR_W'(offset);
    next.reg_req.wdata = data;
  endtask

  task automatic bind_unit(int unit, int s);
    register_access(1'b1, 12'(4 * unit), 32'h100 | 32'(s));
    cycle();
  endtask

  task automatic load_timestamp();
    epoch++;
    next.time_info.load = 1'b1;
  endtask

  task automatic expect_status(int s, int k, logic filled, int state, string what);
    if (slot_status[s][k].filled != filled
        || (filled && int'(slot_status[s][k].state) != state)) begin
      fail($sformatf(
           "%s: sequencer %0d slot %0d filled %b state %0d",
           what,
           s,
           k,
           slot_status[s][k].filled,
           slot_status[s][k].state
           ));
    end
  endtask

  task automatic release_slot_of(int s, int k);
    next.release_valid[s] = 1'b1;
    next.release_slot[s]  = SLOT_W'(k);
  endtask

  task automatic settle(int cycles);
    repeat (cycles) cycle();
  endtask

  // Directed cases

  task automatic test_latency();
    $display("router: latency of a local result");
    arm_slot(0, 0, SRC_KIND_LOCAL, 5, 3, ago(0));
    cycle();
    next.local_result[5] = make_result(5, 3, ago(-2), epoch, 1, 1'b0);
    cycle();
    cycle();
    expect_status(0, 0, 1'b0, 0, "one cycle after the result");
    cycle();
    expect_status(0, 0, 1'b1, 1, "two cycles after the result");
    release_slot_of(0, 0);
    cycle();
    cycle();
    expect_status(0, 0, 1'b0, 0, "after release");
  endtask

  task automatic test_stale_round();
    deadline_t round_two;
    $display("router: stale result of an earlier round");
    round_two = ago(-100);
    arm_slot(1, 1, SRC_KIND_LOCAL, 6, 2, round_two);
    cycle();
    next.local_result[6] = make_result(6, 2, ago(20), epoch, 2, 1'b0);
    settle(4);
    expect_status(1, 1, 1'b0, 0, "stale result of the same serial");
    next.local_result[6] = make_result(6, 2, round_two, epoch, 2, 1'b0);
    settle(3);
    expect_status(1, 1, 1'b1, 2, "result of the requested round");
    next.local_result[6] = make_result(6, 2, round_two + 5, epoch, 0, 1'b0);
    settle(3);
    expect_status(1, 1, 1'b1, 2, "later result ignored");
    release_slot_of(1, 1);
    cycle();
  endtask

  task automatic test_result_before_arm();
    deadline_t opened;
    $display("router: result before the arm");
    opened = ago(10);
    next.local_result[7] = make_result(7, 1, opened, epoch, 1, 1'b0);
    settle(6);
    arm_slot(2, 3, SRC_KIND_LOCAL, 7, 1, opened + 1);
    cycle();
    cycle();
    expect_status(2, 3, 1'b0, 0, "kept result opened before not-before");
    arm_slot(2, 3, SRC_KIND_LOCAL, 7, 1, opened - 5);
    cycle();
    cycle();
    expect_status(2, 3, 1'b1, 1, "kept result found at arming");
    arm_slot(2, 2, SRC_KIND_LOCAL, 7, 0, opened - 5);
    cycle();
    cycle();
    expect_status(2, 2, 1'b0, 0, "kept result of another serial");
    release_slot_of(2, 3);
    cycle();
    release_slot_of(2, 2);
    cycle();
  endtask

  task automatic test_same_cycle();
    $display("router: arm and result in the same cycle");
    // Result enters in cycle r and is on the bus in r + 1 when the arm arrives
    next.remote_result[3] = make_result(3, 9, ago(4), epoch, 1, 1'b1);
    cycle();
    arm_slot(3, 0, SRC_KIND_REMOTE, 3, 9, ago(8));
    cycle();
    cycle();
    expect_status(3, 0, 1'b1, 1, "arm while the result is on the bus");
    // Result enters in the arming cycle itself
    next.local_result[9] = make_result(9, 4, ago(3), epoch, 2, 1'b0);
    arm_slot(3, 1, SRC_KIND_LOCAL, 9, 4, ago(8));
    cycle();
    cycle();
    expect_status(3, 1, 1'b0, 0, "result on the bus after the arm");
    cycle();
    expect_status(3, 1, 1'b1, 2, "arm as the result enters");
    release_slot_of(3, 0);
    cycle();
    release_slot_of(3, 1);
    cycle();
  endtask

  task automatic test_load_between();
    deadline_t opened;
    epoch_t old_epoch;
    $display("router: timestamp load between result and arm");
    opened = ago(5);
    old_epoch = epoch;
    next.local_result[10] = make_result(10, 5, opened, epoch, 1, 1'b0);
    settle(3);
    load_timestamp();
    cycle();
    settle(2);
    register_access(1'b0, 12'h100 + 12'(16 * 10) + 12'hc, 0);
    cycle();
    cycle();
    if (!reg_rsp.ack || reg_rsp.rdata[30:28] != 3'(REC_NONE)) fail("kept result after a load");
    arm_slot(4, 0, SRC_KIND_LOCAL, 10, 5, opened - 100);
    cycle();
    cycle();
    expect_status(4, 0, 1'b0, 0, "kept result of an earlier epoch");
    // A late result of the old epoch arrives after the load
    next.local_result[10] = make_result(10, 5, ago(0), old_epoch, 1, 1'b0);
    settle(3);
    expect_status(4, 0, 1'b0, 0, "late result of an earlier epoch");
    next.local_result[10] = make_result(10, 5, ago(0), epoch, 0, 1'b0);
    settle(3);
    expect_status(4, 0, 1'b1, 0, "result of the current epoch");
    // Load in the arming cycle hides the kept result
    next.local_result[11] = make_result(11, 6, ago(2), epoch, 1, 1'b0);
    settle(3);
    load_timestamp();
    arm_slot(4, 1, SRC_KIND_LOCAL, 11, 6, ago(50));
    cycle();
    cycle();
    expect_status(4, 1, 1'b0, 0, "arm in a load cycle");
    release_slot_of(4, 0);
    cycle();
    release_slot_of(4, 1);
    cycle();
  endtask

  // Requests armed four loads after a result carry its epoch again
  task automatic test_load_count();
    deadline_t opened;
    epoch_t old_epoch;
    $display("router: results that have seen three, four and five loads");
    opened = ago(5);
    old_epoch = epoch;
    arm_slot(6, 0, SRC_KIND_LOCAL, 12, 4, opened - 10);
    cycle();
    repeat (4) begin
      load_timestamp();
      cycle();
    end
    if (epoch != old_epoch) fail("epoch after four loads");

    // Four loads: the epoch matches, the count rejects it
    next.local_result[12] = make_result(12, 4, opened, old_epoch, 1, 1'b0);
    next.local_result[12].loads = 3'd4;
    settle(3);
    expect_status(6, 0, 1'b0, 0, "result after four loads");

    // Five loads saturate at four
    next.local_result[12] = make_result(12, 4, opened, old_epoch, 1, 1'b0);
    next.local_result[12].loads = 3'd4;
    cycle();
    load_timestamp();
    settle(3);
    expect_status(6, 0, 1'b0, 0, "result after five loads");
    old_epoch = epoch;
    arm_slot(6, 0, SRC_KIND_LOCAL, 12, 4, opened - 10);
    cycle();

    // Three loads before the bus cycle and a fourth in it
    next.local_result[12] = make_result(12, 4, opened, old_epoch, 1, 1'b0);
    next.local_result[12].loads = 3'd3;
    cycle();
    load_timestamp();
    settle(3);
    expect_status(6, 0, 1'b0, 0, "fourth load in the bus cycle");

    // Three loads: the epoch differs, so the epoch rule rejects it
    arm_slot(6, 1, SRC_KIND_LOCAL, 13, 2, opened - 10);
    cycle();
    next.local_result[13] = make_result(13, 2, opened, epoch - 2'd3, 1, 1'b0);
    next.local_result[13].loads = 3'd3;
    settle(3);
    expect_status(6, 1, 1'b0, 0, "result after three loads");

    // Three loads and the same epoch still fill
    next.local_result[13] = make_result(13, 2, opened, epoch, 2, 1'b0);
    next.local_result[13].loads = 3'd3;
    settle(3);
    expect_status(6, 1, 1'b1, 2, "result of the current epoch after three loads");

    // A parity member after four loads never joins
    bind_unit(2, 6);
    arm_parity(6, 2, 32'h0000_4000, 32'h0000_0000, opened - 10);
    arm_slot(6, 2, SRC_KIND_PARITY, 2, 0, opened - 10);
    cycle();
    next.local_result[14] = make_result(14, 1, opened, epoch, 1, 1'b0);
    next.local_result[14].loads = 3'd4;
    settle(3);
    expect_status(6, 2, 1'b0, 0, "parity member after four loads");
    next.local_result[14] = make_result(14, 1, opened, epoch, 1, 1'b0);
    settle(3);
    expect_status(6, 2, 1'b1, 1, "parity member without loads");
    for (int k = 0; k < 3; k++) begin
      release_slot_of(6, k);
      cycle();
    end
  endtask

  // Members and results on the bus in the cycle of a load, which counts
  task automatic test_load_cycle_members();
    deadline_t not_before;
    epoch_t arm_epoch;
    logic fresh;
    $display("router: members and results on the bus in a load cycle");
    bind_unit(0, 11);
    load_timestamp();
    cycle();
    not_before = ago(10);

    // Arm the unit and a slot as the member enters, then load on its bus cycle
    for (int loads = 0; loads <= 3; loads++) begin
      arm_epoch = epoch;
      fresh = loads < 3;
      arm_parity(11, 0, 32'h0000_0004, '0, not_before);
      arm_slot(11, 0, SRC_KIND_PARITY, 0, 0, not_before);
      arm_slot(12, 0, SRC_KIND_LOCAL, 2, 5, not_before);
      next.local_result[2] = make_result(2, 5, not_before + 3, arm_epoch, 1, 1'b0);
      next.local_result[2].loads = load_count_t'(loads);
      cycle();
      load_timestamp();
      settle(3);
      expect_status(11, 0, fresh, 1, $sformatf("member of %0d loads, bus load", loads));
      expect_status(12, 0, fresh, 1, $sformatf("result of %0d loads, bus load", loads));

      // Check that a stale member leaves the unit waiting for a later one
      if (!fresh) begin
        next.local_result[2] = make_result(2, 6, not_before + 4, arm_epoch, 0, 1'b0);
        next.local_result[2].loads = 3'd1;
        settle(3);
        expect_status(11, 0, 1'b1, 0, "later member after a stale one");
      end
      release_slot_of(11, 0);
      release_slot_of(12, 0);
      cycle();
    end

    // Repeat with a remote member, which has seen no load when it enters
    arm_epoch = epoch;
    arm_parity(11, 0, '0, 32'h0000_0008, not_before);
    arm_slot(11, 0, SRC_KIND_PARITY, 0, 0, not_before);
    next.remote_result[3] = make_result(3, 2, not_before + 3, arm_epoch, 1, 1'b1);
    cycle();
    load_timestamp();
    settle(3);
    expect_status(11, 0, 1'b1, 1, "remote parity member, load on the bus");
    release_slot_of(11, 0);
    cycle();

    // Enter in the load cycle, whose load the discriminator has counted
    for (int loads = 3; loads <= 4; loads++) begin
      arm_epoch = epoch;
      fresh = loads < 4;
      arm_parity(11, 0, 32'h0000_0010, '0, not_before);
      arm_slot(11, 0, SRC_KIND_PARITY, 0, 0, not_before);
      settle(2);
      load_timestamp();
      next.local_result[4] = make_result(4, 1, not_before + 3, arm_epoch, 1, 1'b0);
      next.local_result[4].loads = load_count_t'(loads);
      settle(3);
      expect_status(11, 0, fresh, 1, $sformatf("member of %0d loads entering at a load", loads));
      release_slot_of(11, 0);
      cycle();
    end

    // Parity units test a member as it enters, a cycle before the bus load
    arm_epoch = epoch;
    arm_parity(11, 0, 32'h0000_0020, '0, not_before);
    arm_slot(11, 0, SRC_KIND_PARITY, 0, 0, not_before);
    arm_slot(12, 0, SRC_KIND_LOCAL, 5, 3, not_before);
    settle(2);
    next.local_result[5] = make_result(5, 3, not_before + 3, arm_epoch, 1, 1'b0);
    next.local_result[5].loads = 3'd3;
    cycle();
    load_timestamp();
    settle(3);
    expect_status(11, 0, 1'b1, 1, "parity member of three loads before the bus load");
    expect_status(12, 0, 1'b0, 0, "result of three loads before the bus load");
    release_slot_of(11, 0);
    release_slot_of(12, 0);
    cycle();
  endtask

  task automatic test_parity_members();
    deadline_t not_before;
    $display("router: parity with members in state 2 or erased");
    bind_unit(1, 5);
    not_before = ago(0);
    arm_parity(5, 1, 32'h0000_0300, 32'h0000_0004, not_before);
    arm_slot(5, 2, SRC_KIND_PARITY, 1, 0, not_before);
    cycle();
    next.local_result[8] = make_result(8, 1, not_before + 1, epoch, 1, 1'b0);
    cycle();
    next.local_result[9] = make_result(9, 7, not_before + 2, epoch, 2, 1'b0);
    cycle();
    expect_status(5, 2, 1'b0, 0, "parity incomplete");
    next.remote_result[2] = make_result(2, 3, not_before + 2, epoch, 1, 1'b1);
    cycle();
    cycle();
    expect_status(5, 2, 1'b0, 0, "one cycle after the last member");
    cycle();
    expect_status(5, 2, 1'b1, 0, "parity of 1, 2, 1");
    if (!slot_status[5][2].flags.erasure) fail("state 2 member does not erase the parity");
    if (!slot_status[5][2].flags.remote) fail("remote member flag missing");
    release_slot_of(5, 2);
    cycle();

    // Erased member in state 1, with the other members from kept results
    next.local_result[12] = make_result(12, 0, ago(3), epoch, 1, 1'b0);
    next.local_result[13] = make_result(13, 0, ago(3), epoch, 1, 1'b0);
    next.local_result[13].flags.erasure = 1'b1;
    settle(2);
    arm_parity(5, 1, 32'h0000_3000, 32'h0000_0000, ago(10));
    arm_slot(5, 2, SRC_KIND_PARITY, 1, 0, ago(10));
    cycle();
    settle(3);
    expect_status(5, 2, 1'b1, 0, "parity of two kept members");
    if (!slot_status[5][2].flags.erasure) fail("erased member does not erase the parity");
    release_slot_of(5, 2);
    cycle();

    // Empty masks complete at once
    arm_parity(5, 1, '0, '0, ago(0));
    arm_slot(5, 2, SRC_KIND_PARITY, 1, 0, ago(0));
    cycle();
    settle(2);
    expect_status(5, 2, 1'b0, 0, "empty parity on the bus");
    cycle();
    expect_status(5, 2, 1'b1, 0, "empty parity");
    release_slot_of(5, 2);
    cycle();
  endtask

  task automatic test_parity_rearm();
    deadline_t not_before;
    $display("router: parity re-arm and ownership");
    bind_unit(2, 6);
    not_before = ago(0);
    arm_parity(6, 2, 32'h0000_0003, '0, not_before);
    arm_slot(6, 0, SRC_KIND_PARITY, 2, 0, not_before);
    cycle();
    next.local_result[0] = make_result(0, 1, not_before, epoch, 1, 1'b0);
    settle(2);
    // Re-arm on new members; the member already taken no longer counts
    arm_parity(6, 2, 32'h0000_000c, '0, not_before);
    arm_slot(6, 0, SRC_KIND_PARITY, 2, 0, not_before);
    next.local_result[1] = make_result(1, 1, not_before, epoch, 1, 1'b0);
    cycle();
    next.local_result[2] = make_result(2, 1, not_before + 1, epoch, 1, 1'b0);
    settle(3);
    expect_status(6, 0, 1'b0, 0, "re-armed parity waits for its members");
    next.local_result[3] = make_result(3, 1, not_before + 1, epoch, 0, 1'b0);
    settle(3);
    expect_status(6, 0, 1'b1, 1, "re-armed parity result");
    release_slot_of(6, 0);
    cycle();

    // Re-arm in the completion cycle discards the old result
    arm_parity(6, 2, 32'h0000_0010, '0, not_before);
    arm_slot(6, 0, SRC_KIND_PARITY, 2, 0, not_before);
    cycle();
    next.local_result[4] = make_result(4, 2, not_before, epoch, 1, 1'b0);
    arm_parity(6, 2, 32'h0000_0020, '0, not_before);
    arm_slot(6, 0, SRC_KIND_PARITY, 2, 0, not_before);
    cycle();
    settle(3);
    expect_status(6, 0, 1'b0, 0, "old parity discarded by re-arm");
    release_slot_of(6, 0);
    cycle();

    // A non-owner arm is ignored
    arm_parity(7, 2, '0, '0, ago(0));
    arm_slot(7, 0, SRC_KIND_PARITY, 2, 0, ago(0));
    settle(4);
    expect_status(7, 0, 1'b0, 0, "arm by a non-owner");
    release_slot_of(7, 0);
    cycle();
  endtask

  task automatic test_link_gap();
    $display("router: link gap while armed");
    arm_slot(8, 1, SRC_KIND_REMOTE, 4, 1, ago(0));
    cycle();
    cycle();
    if (slot_status[8][1].flags.link_gap) fail("gap flag before any gap");
    next.link_gap = 1'b1;
    cycle();
    cycle();
    if (!slot_status[8][1].flags.link_gap || slot_status[8][1].filled) begin
      fail("gap not remembered while armed");
    end
    release_slot_of(8, 1);
    cycle();
    cycle();
    if (slot_status[8][1].flags.link_gap) fail("gap survives release");
    next.link_gap = 1'b1;
    settle(2);
    if (slot_status[8][1].flags.link_gap) fail("gap marked on an unarmed slot");
  endtask

  task automatic test_soft_reset();
    $display("router: software reset of a sequencer");
    bind_unit(3, 9);
    arm_slot(9, 0, SRC_KIND_LOCAL, 14, 2, ago(0));
    cycle();
    arm_slot(9, 1, SRC_KIND_LOCAL, 15, 2, ago(0));
    arm_parity(9, 3, 32'h0000_4000, '0, ago(0));
    cycle();
    arm_slot(10, 0, SRC_KIND_PARITY, 3, 0, ago(0));
    next.local_result[15] = make_result(15, 2, ago(0), epoch, 1, 1'b0);
    settle(3);
    expect_status(9, 1, 1'b1, 1, "filled before reset");
    for (int i = 0; i < 3; i++) begin
      next.soft_reset[9] = 1'b1;
      arm_slot(9, 0, SRC_KIND_LOCAL, 14, 2, ago(0));
      arm_parity(9, 3, '0, '0, ago(0));
      cycle();
    end
    expect_status(9, 0, 1'b0, 0, "slot 0 in reset");
    expect_status(9, 1, 1'b0, 0, "slot 1 in reset");
    next.local_result[14] = make_result(14, 2, ago(0), epoch, 1, 1'b0);
    settle(4);
    expect_status(9, 0, 1'b0, 0, "slot 0 after reset");
    expect_status(10, 0, 1'b0, 0, "parity of a reset owner");
    release_slot_of(10, 0);
    cycle();
  endtask

  // The highest channel, remote slot and sequencer of the size, with a parity
  // mask over the top bits of both halves
  task automatic test_top_units();
    int top = NumChannels - 1;
    int top_seq = NumSequencers - 1;
    deadline_t not_before;
    logic [NumChannels-1:0] local_mask;
    logic [NumChannels-1:0] remote_mask;
    $display("router: channel %0d, sequencer %0d and parity over the top channels", top, top_seq);
    bind_unit(3, top_seq);
    not_before = ago(0);
    local_mask = '0;
    local_mask[top] = 1'b1;
    local_mask[top-1] = 1'b1;
    remote_mask = '0;
    remote_mask[top] = 1'b1;
    arm_parity(top_seq, 3, FORMAT_MASK_W'(local_mask), FORMAT_MASK_W'(remote_mask),
               not_before);
    arm_slot(top_seq, 0, SRC_KIND_PARITY, 3, 0, not_before);
    cycle();
    arm_slot(top_seq, 1, SRC_KIND_LOCAL, top, 5, not_before);
    cycle();
    arm_slot(top_seq, 2, SRC_KIND_REMOTE, top, 6, not_before);
    cycle();

    // Send all three members in one cycle
    next.local_result[top] = make_result(top, 5, not_before + 1, epoch, 1, 1'b0);
    next.local_result[top-1] = make_result(top - 1, 2, not_before + 1, epoch, 1, 1'b0);
    next.remote_result[top] = make_result(top, 6, not_before + 2, epoch, 1, 1'b1);
    cycle();
    cycle();
    expect_status(top_seq, 1, 1'b0, 0, "one cycle after the top results");
    cycle();
    expect_status(top_seq, 0, 1'b1, 1, "parity of three members in state 1");
    expect_status(top_seq, 1, 1'b1, 1, "local result of the top channel");
    expect_status(top_seq, 2, 1'b1, 1, "remote result of the top channel");

    // Read the kept result of the top channel, word 0 first
    for (int word = 0; word < 4; word++) begin
      register_access(1'b0, 12'h100 + 12'(16 * top) + 12'(4 * word), 0);
      cycle();
    end
    for (int k = 0; k < 3; k++) begin
      release_slot_of(top_seq, k);
      cycle();
    end

    // Unbind the unit again
    register_access(1'b1, 12'h00c, 32'h0);
    cycle();
  endtask

  task automatic test_registers();
    $display("router: register window");
    register_access(1'b1, 12'h020, 32'h0000_a5a5);
    cycle();
    register_access(1'b0, 12'h020, 0);
    cycle();
    register_access(1'b0, 12'h024, 0);
    cycle();
    register_access(1'b1, 12'h100, 32'hffff_ffff);
    cycle();
    register_access(1'b0, 12'h0f0, 0);
    cycle();
    register_access(1'b0, 12'h010, 0);
    cycle();
    // Word 0 snapshots, so a new result does not tear words 1 to 3
    next.local_result[1] = make_result(1, 1, ago(0), epoch, 1, 1'b0);
    settle(2);
    register_access(1'b0, 12'h110, 0);
    cycle();
    next.local_result[1] = make_result(1, 2, ago(0), epoch, 2, 1'b0);
    register_access(1'b0, 12'h114, 0);
    cycle();
    register_access(1'b0, 12'h118, 0);
    cycle();
    register_access(1'b0, 12'h11c, 0);
    cycle();
    register_access(1'b0, 12'h12c, 0);
    cycle();

    // Channels and sequencers that the chip lacks
    if (NumChannels < FORMAT_UNITS) begin
      register_access(1'b0, 12'h100 + 12'(16 * NumChannels), 0);
      cycle();
      register_access(1'b0, 12'h100 + 12'(16 * (FORMAT_UNITS - 1)) + 12'hc, 0);
      cycle();
      register_access(1'b1, 12'h100 + 12'(16 * NumChannels) + 12'h4, 32'hffff_ffff);
      cycle();
    end
    register_access(1'b0, 12'h100 + 12'(16 * FORMAT_UNITS), 0);
    cycle();
    register_access(1'b1, 12'h020, 32'hffff_ffff);
    cycle();
    register_access(1'b0, 12'h020, 0);
    cycle();
    register_access(1'b1, 12'h00c, 32'h0000_01ff);
    cycle();
    register_access(1'b0, 12'h00c, 0);
    cycle();

    // An owner beyond the last sequencer must not alias onto a present one
    if (NumSequencers < FORMAT_UNITS) begin
      int alias_seq = (FORMAT_UNITS - 1) % NumSequencers;
      bind_unit(3, FORMAT_UNITS - 1);
      arm_parity(alias_seq, 3, '0, '0, ago(0));
      arm_slot(alias_seq, 0, SRC_KIND_PARITY, 3, 0, ago(0));
      settle(4);
      expect_status(alias_seq, 0, 1'b0, 0, "arm of a unit bound to an absent owner");
      release_slot_of(alias_seq, 0);
      cycle();
    end
    cycle();
  endtask

  // Random traffic

  function automatic int pick_channel();
    return ($urandom_range(99) < 75) ? int'($urandom_range(HotChannels - 1)) :
        int'($urandom_range(NumChannels - 1));
  endfunction

  function automatic logic [NumChannels-1:0] sparse_mask();
    logic [NumChannels-1:0] mask;
    mask = '0;
    for (int c = 0; c < 6; c++) begin
      if ($urandom_range(99) < 25) mask[c] = 1'b1;
    end
    return mask;
  endfunction

  task automatic random_cycle(int result_chance);
    epoch_t result_epoch;
    // Results, some stale and some of an earlier epoch
    for (int c = 0; c < NumChannels; c++) begin
      if ($urandom_range(999) < result_chance) begin
        result_epoch = ($urandom_range(99) < 10) ? epoch - 1'b1 : epoch;
        next.local_result[c] = make_result(
            c,
            int'($urandom_range(
                3
            )),
            ago(
                int'($urandom_range(60))
            ),
            result_epoch,
            int'($urandom_range(
                2
            )),
            1'b0
        );
        next.local_result[c].flags = result_flags_t'($urandom_range(255));
        if ($urandom_range(99) < 10) begin
          next.local_result[c].loads = load_count_t'($urandom_range(LOAD_COUNT_MAX));
        end
      end
      if ($urandom_range(999) < result_chance / 2) begin
        next.remote_result[c] = make_result(
            c,
            int'($urandom_range(
                3
            )),
            ago(
                int'($urandom_range(60))
            ),
            epoch,
            int'($urandom_range(
                2
            )),
            1'b1
        );
      end
    end

    for (int s = 0; s < NumSequencers; s++) begin
      // Software reset held for a few cycles
      if (soft_reset_left[s] == 0 && $urandom_range(9999) < 15) begin
        soft_reset_left[s] = int'($urandom_range(1, 5));
      end
      if (soft_reset_left[s] > 0) begin
        next.soft_reset[s] = 1'b1;
        soft_reset_left[s]--;
      end

      if ($urandom_range(999) < 30) begin
        int kind_pick = int'($urandom_range(99));
        source_kind_e kind = kind_pick < 70 ? SRC_KIND_LOCAL
                           : kind_pick < 88 ? SRC_KIND_REMOTE
                           : kind_pick < 98 ? SRC_KIND_PARITY : source_kind_e'(2'd3);
        int index = kind == SRC_KIND_PARITY ? int'($urandom_range(4)) : pick_channel();
        deadline_t not_before = ($urandom_range(
            99
        ) < 70) ? ago(
            int'($urandom_range(70))
        ) : ago(
            -int'($urandom_range(20))
        );
        arm_slot(s, int'($urandom_range(NumSlots - 1)), kind, index, int'($urandom_range(3)),
                 not_before);
      end
      if ($urandom_range(999) < 30) begin
        release_slot_of(s, int'($urandom_range(NumSlots - 1)));
      end
      if ($urandom_range(999) < 8) begin
        int unit = int'($urandom_range(NumParity - 1));
        deadline_t not_before = ago(int'($urandom_range(60)));
        logic [NumChannels-1:0] local_mask = sparse_mask();
        logic [NumChannels-1:0] remote_mask = ($urandom_range(99) < 30) ? sparse_mask() : '0;
        arm_parity(s, unit, FORMAT_MASK_W'(local_mask), FORMAT_MASK_W'(remote_mask),
                   not_before);
        if ($urandom_range(99) < 80) begin
          arm_slot(s, int'($urandom_range(NumSlots - 1)), SRC_KIND_PARITY, unit, 0, not_before);
        end
      end
    end

    if ($urandom_range(999) < 10) next.link_gap = 1'b1;
    if ($urandom_range(9999) < 20) load_timestamp();

    // Register traffic, mostly reads of kept results and owner changes
    if ($urandom_range(99) < 10) begin
      int pick = int'($urandom_range(99));
      if (pick < 50) begin
        register_access(1'b0, 12'h100 + 12'($urandom_range(4 * FORMAT_UNITS - 1) * 4), 0);
      end else if (pick < 60) begin
        register_access(1'b1, 12'(4 * $urandom_range(NumParity - 1)),
                        (32'($urandom_range(1)) << 8) | 32'($urandom_range(FORMAT_UNITS - 1)));
      end else if (pick < 70) begin
        register_access(1'b0, 12'(4 * $urandom_range(NumParity - 1)), 0);
      end else if (pick < 80) begin
        register_access(1'b1, 12'h020, $urandom);
      end else if (pick < 90) begin
        register_access(1'b0, 12'h020, 0);
      end else begin
        register_access(int'($urandom_range(1)) == 1, 12'($urandom_range(4095) & 12'hffc),
                        $urandom);
      end
    end
    cycle();
  endtask

  task automatic reset_in_traffic();
    $display("router: reset in mid-traffic at cycle %0d", cycle_count);
    for (int i = 0; i < 3; i++) begin
      random_cycle(60);
    end
    next.reset = 1'b1;
    cycle();
    next.reset = 1'b1;
    cycle();
    // Access the registers in the first cycle after reset
    register_access(1'b0, 12'h000, 0);
    cycle();
    for (int s = 0; s < NumSequencers; s++) soft_reset_left[s] = 0;
    for (int u = 0; u < NumParity; u++) begin
      bind_unit(u, int'($urandom_range(NumSequencers - 1)));
    end
  endtask

  initial begin
    started = 1'b0;
    model = new();
    errors = 0;
    cycle_count = 0;
    now = 64'd1000;
    epoch = '0;
    for (int s = 0; s < NumSequencers; s++) soft_reset_left[s] = 0;
    idle_inputs();
    rst_n = 1'b0;
    time_info = '0;
    link_gap = 1'b0;
    reg_req = '0;
    release_valid = '0;
    soft_reset = '0;
    for (int c = 0; c < NumChannels; c++) begin
      local_result[c]  = '0;
      remote_result[c] = '0;
    end
    for (int s = 0; s < NumSequencers; s++) begin
      arm[s] = '0;
      parity_arm[s] = '0;
      release_slot[s] = '0;
    end

    $display("router: reset");
    next.reset = 1'b1;
    started = 1'b1;
    cycle();
    next.reset = 1'b1;
    cycle();
    register_access(1'b0, 12'h000, 0);
    cycle();
    settle(2);

    test_latency();
    test_stale_round();
    test_result_before_arm();
    test_same_cycle();
    test_load_between();
    test_load_count();
    test_load_cycle_members();
    test_parity_members();
    test_parity_rearm();
    test_link_gap();
    test_soft_reset();
    test_top_units();
    test_registers();

    $display("router: random traffic, %0d cycles", RandomCycles);
    for (int u = 0; u < NumParity; u++) begin
      bind_unit(u, int'($urandom_range(NumSequencers - 1)));
    end
    for (int i = 0; i < RandomCycles; i++) begin
      random_cycle(i % 20000 < 10000 ? 40 : 120);
      if (i % 20000 == 19999) begin
        $display("router: %0d random cycles, %0d bus fills, %0d arm fills, %0d parity results",
                 i + 1, model.fills_on_bus, model.fills_at_arm, model.parity_results);
        reset_in_traffic();
      end
    end
    settle(4);

    // Every rule must have been exercised
    if (model.fills_on_bus < 100) fail("few fills from the bus");
    if (model.fills_at_arm < 100) fail("few fills from kept results");
    if (model.parity_results < 100) fail("few parity results");
    if (model.parity_erasures < 10) fail("few erased parity results");
    if (model.stale_rejects < 100) fail("few stale results rejected");
    if (model.epoch_rejects < 10) fail("few results of another epoch rejected");
    if (model.load_rejects < 10) fail("few results rejected for four loads");
    if (model.gaps_marked < 10) fail("few link gaps marked");

    if (errors != 0) begin
      $fatal(1, "router: %0d errors", errors);
    end
    $display("PASS router: %0d cycles, %0d bus fills, %0d arm fills, %0d parity results",
             cycle_count, model.fills_on_bus, model.fills_at_arm, model.parity_results);
    $finish;
  end

endmodule
