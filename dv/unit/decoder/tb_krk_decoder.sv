// Decoder testbench

`include "krk_assert.svh"

module tb_krk_decoder;

  import krk_pkg::*;
  import krk_decoder_pkg::*;
  import krk_decoder_model_pkg::*;

  localparam int WatchdogCycles = 600000;
  localparam int RandomCycles = 150000;
  localparam int EpisodeCycles = 1500;
  localparam int TableLatencyMax = 16;
  localparam int SlotWaitMax = 64;
  localparam int Qubits = 9;
  localparam int Ancillas = 8;
  localparam int PatchEntries = 256;
  localparam string PatchTable = "dv/tests/cases/surface_d3/table.hex";

  // Patch layout: X-type stabilizers on syndrome bits 0 to 3, Z-type on 4 to 7
  localparam logic [Qubits-1:0] XStabilizers[4] = '{9'h01b, 9'h1b0, 9'h006, 9'h0c0};
  localparam logic [Qubits-1:0] ZStabilizers[4] = '{9'h036, 9'h0d8, 9'h009, 9'h120};
  localparam logic [Qubits-1:0] LogicalZ = 9'h007;
  localparam logic [Qubits-1:0] LogicalX = 9'h049;

  logic clk;
  logic rst_n;
  bus_result_t member[NumMembers];
  bus_result_t last[NumMembers];
  decoder_config_t settings_in;
  logic arm_valid;
  decode_arm_t arm;
  epoch_t epoch_in;
  logic load;
  logic cancel;
  logic clear_reference;
  table_request_t table_request;
  logic table_ready;
  logic table_done;
  logic [REG_DATA_W-1:0] table_rdata;
  logic armed;
  logic busy;
  decoder_slot_t slot;
  decode_event_t decode;
  syndrome_t reference_out;

  krk_decoder #(
      .NumChannels(NumChannels)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .member_i         (member),
      .last_i           (last),
      .config_i         (settings_in),
      .arm_valid_i      (arm_valid),
      .arm_i            (arm),
      .epoch_i          (epoch_in),
      .load_i           (load),
      .cancel_i         (cancel),
      .clear_reference_i(clear_reference),
      .table_i          (table_request),
      .table_ready_o    (table_ready),
      .table_done_o     (table_done),
      .table_rdata_o    (table_rdata),
      .armed_o          (armed),
      .busy_o           (busy),
      .slot_o           (slot),
      .decode_o         (decode),
      .reference_o      (reference_out)
  );

  // Properties of the decoder proof, as concurrent assertions
  krk_decoder_check #(
      .NumChannels(NumChannels)
  ) u_check (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .member_i         (member),
      .last_i           (last),
      .config_i         (settings_in),
      .arm_valid_i      (arm_valid),
      .arm_i            (arm),
      .epoch_i          (epoch_in),
      .load_i           (load),
      .cancel_i         (cancel),
      .clear_reference_i(clear_reference),
      .table_i          (table_request),
      .table_ready_i    (table_ready),
      .table_done_i     (table_done),
      .table_rdata_i    (table_rdata),
      .armed_i          (armed),
      .slot_i           (slot),
      .decode_i         (decode),
      .reference_i      (reference_out)
  );

  // Slot and record valid together, for one cycle each
  `KRK_ASSERT(slot_with_record, slot.valid == decode.valid, clk, rst_n)
  `KRK_ASSERT(slot_one_cycle, slot.valid |=> !slot.valid, clk, rst_n)
  `KRK_ASSERT(slot_not_while_armed_busy, slot.valid |-> !busy, clk, rst_n)
  `KRK_ASSERT(done_one_cycle, table_done |=> !table_done, clk, rst_n)

  decoder_model model;
  result_keeper keeper;
  stimulus_t next;
  table_request_t next_table;
  decoder_config_t settings;
  outputs_t expected;
  string test_name;
  int errors;
  int cycle_count;
  deadline_t now;
  epoch_t epoch;
  logic started;

  // Table handshake
  logic table_pending;
  int table_accepted_at;
  logic [REG_DATA_W-1:0] table_expected;
  bit table_expected_known;
  logic table_request_accepted;
  logic [REG_DATA_W-1:0] table_answer;
  int table_dones;
  int table_accepts;
  int table_refused;
  int idle_cycles;
  logic in_reset;
  int ready_in_reset;

  // Bus slots seen
  decoder_slot_t seen_slot;
  decode_event_t seen_decode;
  int slot_cycle;
  int slot_count;

  // Data qubits of the patch, as Pauli frames, and the first stabilizer values
  logic [Qubits-1:0] x_frame;
  logic [Qubits-1:0] z_frame;
  syndrome_t first_values;
  int round_serial;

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
    if (armed !== expected.armed) begin
      fail($sformatf("armed_o %b, expected %b", armed, expected.armed));
    end
    if (busy !== expected.busy) begin
      fail($sformatf("busy_o %b, expected %b", busy, expected.busy));
    end
    if (expected.reference_known && reference_out !== expected.reference_value) begin
      fail($sformatf("reference_o %h, expected %h", reference_out, expected.reference_value));
    end
    if (slot.valid !== expected.slot.valid) begin
      fail($sformatf("slot_o valid %b, expected %b", slot.valid, expected.slot.valid));
    end else if (slot.valid) begin
      if (expected.correction_known && slot.correction !== expected.slot.correction) begin
        fail($sformatf(
             "slot_o correction %h, expected %h", slot.correction, expected.slot.correction));
      end
      if (slot.flags !== expected.slot.flags || slot.epoch !== expected.slot.epoch
          || slot.loads !== expected.slot.loads || slot.open_cycle !== expected.slot.open_cycle) begin
        fail($sformatf(
             "slot_o flags %h epoch %0d loads %0d open %h, expected %h %0d %0d %h",
             slot.flags,
             slot.epoch,
             slot.loads,
             slot.open_cycle,
             expected.slot.flags,
             expected.slot.epoch,
             expected.slot.loads,
             expected.slot.open_cycle
             ));
      end
    end
    if (decode.valid !== expected.decode.valid) begin
      fail($sformatf("decode_o valid %b, expected %b", decode.valid, expected.decode.valid));
    end else if (decode.valid) begin
      if (decode.syndrome !== expected.decode.syndrome
          || decode.address !== expected.decode.address) begin
        fail($sformatf(
             "decode_o syndrome %h address %h, expected %h %h",
             decode.syndrome,
             decode.address,
             expected.decode.syndrome,
             expected.decode.address
             ));
      end
      if (expected.correction_known && decode.correction !== expected.decode.correction) begin
        fail($sformatf(
             "decode_o correction %h, expected %h", decode.correction, expected.decode.correction));
      end
      if (decode.flags !== expected.decode.flags || decode.epoch !== expected.decode.epoch
          || decode.not_before !== expected.decode.not_before) begin
        fail($sformatf(
             "decode_o flags %h epoch %0d not-before %h, expected %h %0d %h",
             decode.flags,
             decode.epoch,
             decode.not_before,
             expected.decode.flags,
             expected.decode.epoch,
             expected.decode.not_before
             ));
      end
    end
    if (slot.valid === 1'b1) begin
      seen_slot   = slot;
      seen_decode = decode;
      slot_cycle  = cycle_count;
      slot_count++;
    end
  endtask

  // One request at a time: accepted on ready, answered once with done
  task automatic table_port();
    bit known;
    table_request_accepted = 1'b0;
    if (next.reset) begin
      table_pending = 1'b0;
      if (table_done !== 1'b0) fail("table_done_o in reset");
      if (table_ready !== 1'b0 && !in_reset) begin
        if (ready_in_reset == 0) fail("table_ready_o high in reset");
        ready_in_reset++;
      end
      in_reset = 1'b1;
      return;
    end
    in_reset = 1'b0;
    if (table_done === 1'b1) begin
      if (!table_pending || cycle_count == table_accepted_at) begin
        fail("table_done_o without a request");
      end else begin
        if (table_expected_known && table_rdata !== table_expected) begin
          fail($sformatf("table_rdata_o %h, expected %h", table_rdata, table_expected));
        end
        table_answer  = table_rdata;
        table_pending = 1'b0;
        table_dones++;
      end
    end else if (table_done !== 1'b0) begin
      fail("table_done_o unknown");
    end
    if (table_pending && cycle_count > table_accepted_at && table_ready !== 1'b0) begin
      fail("table_ready_o high before table_done_o");
    end
    if (table_pending && cycle_count - table_accepted_at > TableLatencyMax) begin
      fail("no table_done_o for an accepted request");
      table_pending = 1'b0;
    end

    // The decoder is idle: a table request must find the port ready
    idle_cycles = expected.armed || expected.busy ? 0 : idle_cycles + 1;
    if (!table_pending && table_done !== 1'b1 && idle_cycles > 4 && table_ready !== 1'b1) begin
      fail("table_ready_o low while idle");
    end

    if (next_table.valid && table_ready !== 1'b1) table_refused++;
    if (next_table.valid && table_ready === 1'b1) begin
      table_accepts++;
      table_expected = model.table_access(next_table, known);
      table_expected_known = known;
      table_pending = 1'b1;
      table_accepted_at = cycle_count;
      table_request_accepted = 1'b1;
    end
  endtask

  // Random contents under every invalid input
  task automatic idle_inputs();
    next.reset = 1'b0;
    for (int m = 0; m < NumMembers; m++) begin
      next.member[m] = bus_result_t'({$urandom, $urandom});
      next.member[m].valid = 1'b0;
    end
    next.arm_valid = 1'b0;
    next.arm = decode_arm_t'({$urandom, $urandom});
    next.load = 1'b0;
    next.cancel = 1'b0;
    next.clear_reference = 1'b0;
    next_table = table_request_t'({$urandom, $urandom});
    next_table.valid = 1'b0;
  endtask

  // Each cycle: drive the prepared inputs, let them settle, check the outputs
  event applied;

  initial
    forever begin
      @(negedge clk);
      if (started) begin
        now++;
        next.settings = settings;
        next.epoch = epoch;
        keeper.view(next.load, next.last);
        rst_n = !next.reset;
        member = next.member;
        last = next.last;
        settings_in = next.settings;
        arm_valid = next.arm_valid;
        arm = next.arm;
        epoch_in = next.epoch;
        load = next.load;
        cancel = next.cancel;
        clear_reference = next.clear_reference;
        table_request = next_table;
        #2;
        expected = model.step(next);
        check_outputs();
        table_port();
        if (next.reset) keeper.reset();
        else keeper.update(next.member, next.load);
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

  task automatic settle(int cycles);
    repeat (cycles) cycle();
  endtask

  // Stimulus helpers

  function automatic bus_result_t make_result(int serial, int state, deadline_t open_cycle,
                                              epoch_t result_epoch, int loads);
    bus_result_t result;
    result = '0;
    result.valid = 1'b1;
    result.serial = SERIAL_W'(serial);
    result.state = STATE_W'(state);
    result.epoch = result_epoch;
    result.loads = load_count_t'(loads);
    result.open_cycle = open_cycle;
    return result;
  endfunction

  function automatic decoder_source_t make_source(logic remote, int channel);
    decoder_source_t source;
    source.enable  = 1'b1;
    source.remote  = remote;
    source.channel = CHANNEL_W'(channel);
    return source;
  endfunction

  task automatic send(logic remote, int channel, bus_result_t result);
    next.member[remote?NumChannels+channel : channel] = result;
  endtask

  task automatic arm_decode(int serial, logic first_round, deadline_t not_before);
    next.arm_valid = 1'b1;
    next.arm.serial = SERIAL_W'(serial);
    next.arm.first_round = first_round;
    next.arm.not_before = not_before;
  endtask

  // The load cycle already carries the new epoch
  task automatic load_timestamp();
    epoch++;
    next.load = 1'b1;
    now = now + deadline_t'($urandom_range(4000, 1));
  endtask

  // The next cycle's timestamp, which the prepared inputs will see
  function automatic deadline_t coming();
    return now + 1;
  endfunction

  task automatic clear_the_reference();
    next.clear_reference = 1'b1;
    cycle();
  endtask

  // Wait for a bus slot after the count given; found is clear after
  // SlotWaitMax cycles
  task automatic wait_slot_after(int count, output logic found);
    found = slot_count != count;
    for (int i = 0; i < SlotWaitMax && !found; i++) begin
      cycle();
      found = slot_count != count;
    end
  endtask

  task automatic wait_slot(output logic found);
    wait_slot_after(slot_count, found);
  endtask

  task automatic wait_idle();
    int i;
    i = 0;
    while ((armed !== 1'b0 || busy !== 1'b0 || table_pending) && i < SlotWaitMax) begin
      cycle();
      i++;
    end
    settle(5);
  endtask

  task automatic expect_slots(int count, int since, string what);
    if (slot_count - since != count) begin
      fail($sformatf("%s: %0d bus slots, expected %0d", what, slot_count - since, count));
    end
  endtask

  // Table access, retried until accepted and then waited for
  task automatic table_access(logic write, int entry, table_word_e word,
                              logic [REG_DATA_W-1:0] data, output logic [REG_DATA_W-1:0] rdata);
    int tries;
    tries = 0;
    do begin
      next_table.valid = 1'b1;
      next_table.write = write;
      next_table.entry = syndrome_t'(entry);
      next_table.word  = word;
      next_table.wdata = data;
      cycle();
      tries++;
    end while (!table_request_accepted && tries < TableLatencyMax);
    if (!table_request_accepted) begin
      fail("table request never accepted");
      rdata = '0;
      return;
    end
    while (table_pending) cycle();
    rdata = table_answer;
  endtask

  task automatic table_write(int entry, table_word_e word, logic [REG_DATA_W-1:0] data);
    logic [REG_DATA_W-1:0] unused;
    table_access(1'b1, entry, word, data, unused);
  endtask

  task automatic table_read(int entry, table_word_e word, output logic [REG_DATA_W-1:0] data);
    table_access(1'b0, entry, word, '0, data);
  endtask

  task automatic write_entry(int entry, correction_t correction, logic [REG_DATA_W-1:0] flip);
    table_write(entry, TABLE_WORD_LOW, correction[CORRECTION_HALF_W-1:0]);
    table_write(entry, TABLE_WORD_HIGH, correction[CORRECTION_W-1:CORRECTION_HALF_W]);
    table_write(entry, TABLE_WORD_FLIP, flip);
  endtask

  task automatic load_random_table(int entries);
    $display("decoder: load %0d random table entries", entries);
    for (int n = 0; n < entries; n++) begin
      write_entry(n, correction_t'({$urandom, $urandom}), $urandom);
    end
  endtask

  task automatic load_patch_table();
    logic [79:0] patch[TABLE_DEPTH];
    $display("decoder: load the surface-code patch table from %s", PatchTable);
    $readmemh(PatchTable, patch);
    for (int n = 0; n < PatchEntries; n++) begin
      write_entry(n, patch[n][CORRECTION_W-1:0], REG_DATA_W'(patch[n][79:CORRECTION_W]));
    end
  endtask

  task automatic apply_reset(int cycles);
    repeat (cycles) begin
      next.reset = 1'b1;
      cycle();
    end
  endtask

  // Surface-code patch

  function automatic syndrome_t true_syndrome();
    syndrome_t value;
    value = '0;
    for (int i = 0; i < 4; i++) begin
      value[i]   = ^(z_frame & XStabilizers[i]);
      value[4+i] = ^(x_frame & ZStabilizers[i]);
    end
    return value ^ first_values;
  endfunction

  function automatic logic logical_error();
    return ^(x_frame & LogicalZ) || ^(z_frame & LogicalX);
  endfunction

  function automatic decoder_source_t ancilla_source(int b);
    return b == Ancillas - 1 ? make_source(1'b1, 3) : make_source(1'b0, 9 + b);
  endfunction

  task automatic patch_setup(logic difference, syndrome_t first_mask);
    settings = '0;
    settings.difference = difference;
    settings.first_mask = first_mask;
    for (int b = 0; b < Ancillas; b++) begin
      settings.sources[b] = ancilla_source(b);
    end
    x_frame = '0;
    z_frame = '0;
    first_values = '0;
    clear_the_reference();
    settle(2);
  endtask

  task automatic inject(string kind, int q);
    if (kind != "Z") x_frame[q] = !x_frame[q];
    if (kind != "X") z_frame[q] = !z_frame[q];
  endtask

  // Play a correction on the data qubits
  task automatic apply_correction(correction_t correction);
    for (int q = 0; q < Qubits; q++) begin
      if (correction[PAIR_W*q+PAIR_X]) x_frame[q] = !x_frame[q];
      if (correction[PAIR_W*q+PAIR_Z]) z_frame[q] = !z_frame[q];
    end
    if (correction[CORRECTION_W-1:PAIR_W*Qubits] != '0) begin
      fail($sformatf("correction %h names a sequencer without a data qubit", correction));
    end
  endtask

  // Measurement results of one round for a given arm
  task automatic send_round(int serial, deadline_t opened, syndrome_t measured, int erased, int b);
    int state;
    decoder_source_t source;
    source = ancilla_source(b);
    state  = b == erased ? 2 : int'(measured[b]);
    send(source.remote, int'(source.channel), make_result(serial, state, opened, epoch, 0));
  endtask

  // One round: arm, the ancilla results around the arm, the slot, and the
  // correction played unless the slot is flagged
  task automatic patch_round(logic first_round, int flipped, int erased,
                             output correction_t played);
    syndrome_t measured;
    int serial;
    int delay[Ancillas];
    deadline_t not_before;
    logic found;
    int since;
    since = slot_count;
    measured = true_syndrome();
    if (flipped >= 0) measured[flipped] = !measured[flipped];
    serial = round_serial;
    round_serial = (round_serial + 1) % 16;
    not_before = coming();
    for (int b = 0; b < Ancillas; b++) delay[b] = $urandom_range(8);
    for (int i = 0; i <= 8; i++) begin
      if (i == 3) arm_decode(serial, first_round, not_before);
      for (int b = 0; b < Ancillas; b++) begin
        if (delay[b] == i) send_round(serial, not_before + 1, measured, erased, b);
      end
      cycle();
    end
    wait_slot_after(since, found);
    played = '0;
    if (!found) begin
      fail("no decode for a round");
      return;
    end
    if (seen_slot.flags.erasure != (erased >= 0)) begin
      fail($sformatf(
           "round with erased bit %0d has erasure flag %b", erased, seen_slot.flags.erasure));
    end
    if (!seen_slot.flags.erasure) begin
      played = seen_slot.correction;
      apply_correction(played);
    end
  endtask

  task automatic expect_corrected(string what);
    if (true_syndrome() != first_values || logical_error()) begin
      fail($sformatf("%s: data qubits left with X %b Z %b", what, x_frame, z_frame));
    end
  endtask

  // Closed loop in difference mode: every single data error is played once,
  // every measurement error twice (once wrongly, once undoing it)
  task automatic test_closed_loop();
    correction_t played;
    int nonzero;
    string kinds[3] = '{"X", "Z", "Y"};
    $display("decoder: closed loop in difference mode");
    patch_setup(1'b1, '1);
    patch_round(1'b1, -1, -1, played);
    if (played != '0) fail("first round without errors played a correction");
    foreach (kinds[k]) begin
      for (int q = 0; q < Qubits; q++) begin
        inject(kinds[k], q);
        nonzero = 0;
        for (int round = 0; round < 3; round++) begin
          patch_round(1'b0, -1, -1, played);
          if (played != '0) nonzero++;
        end
        if (nonzero != 1) begin
          fail($sformatf("%s error on qubit %0d: %0d corrections played", kinds[k], q, nonzero));
        end
        expect_corrected($sformatf("%s error on qubit %0d", kinds[k], q));
        if (reference_out !== '0) fail("reference not zero after a corrected error");
      end
      $display("decoder: every single %s data error corrected once", kinds[k]);
    end
    for (int b = 0; b < Ancillas; b++) begin
      nonzero = 0;
      for (int round = 0; round < 3; round++) begin
        patch_round(1'b0, round == 0 ? b : -1, -1, played);
        if (played != '0) nonzero++;
      end
      if (nonzero != 2) begin
        fail($sformatf("measurement error on ancilla %0d: %0d corrections played", b, nonzero));
      end
      expect_corrected($sformatf("measurement error on ancilla %0d", b));
    end
    $display("decoder: every ancilla measurement error undone in the next round");
  endtask

  // Direct mode: the syndrome is the address from the first decode on
  task automatic test_direct();
    correction_t played;
    $display("decoder: direct mode");
    patch_setup(1'b0, '0);
    inject("X", 4);
    patch_round(1'b1, -1, -1, played);
    if (played == '0) fail("direct mode: first decode played no correction");
    expect_corrected("direct mode, X on qubit 4");
    patch_round(1'b0, -1, -1, played);
    if (played != '0) fail("direct mode: a clean round played a correction");
    inject("Z", 7);
    patch_round(1'b0, -1, -1, played);
    expect_corrected("direct mode, Z on qubit 7");
    inject("Y", 2);
    patch_round(1'b1, -1, -1, played);
    expect_corrected("direct mode, Y on qubit 2");
    if (reference_out !== '0) fail("direct mode changed the reference");
  endtask

  // Erasure: the flagged correction is skipped and the next round covers it
  task automatic test_erasure();
    correction_t played;
    syndrome_t   kept_reference;
    $display("decoder: erased rounds");
    patch_setup(1'b1, '1);
    inject("X", 4);
    patch_round(1'b1, -1, 4, played);
    if (reference_out !== '0) fail("erased first round changed the reference");
    patch_round(1'b1, -1, -1, played);
    if (played == '0) fail("round after an erased first round played no correction");
    expect_corrected("erased first round");
    patch_round(1'b0, -1, -1, played);
    if (played != '0) fail("correction played twice after an erased first round");

    // An erased ancilla that the error does not touch
    inject("Z", 4);
    kept_reference = reference_out;
    patch_round(1'b0, -1, 3, played);
    if (reference_out !== kept_reference) fail("erased round changed the reference");
    patch_round(1'b0, -1, -1, played);
    expect_corrected("erased round in a sequence");
    patch_round(1'b0, -1, -1, played);
    if (played != '0) fail("correction played twice after an erased round");
  endtask

  // A re-arm in mid-collection: the decode after it covers both rounds
  task automatic test_rearm_rounds();
    syndrome_t first;
    syndrome_t second;
    int serial;
    deadline_t first_open;
    deadline_t second_open;
    logic found;
    int since;
    $display("decoder: re-arm in mid-collection");
    patch_setup(1'b1, '1);
    inject("X", 0);
    first = true_syndrome();
    serial = round_serial;
    first_open = coming();
    since = slot_count;
    arm_decode(serial, 1'b1, first_open);
    cycle();
    for (int b = 0; b < Ancillas / 2; b++) send_round(serial, first_open + 1, first, -1, b);
    settle(3);
    inject("Z", 8);
    second = true_syndrome();
    second_open = coming();
    arm_decode(serial + 1, 1'b1, second_open);
    for (int b = Ancillas / 2; b < Ancillas; b++) send_round(serial, first_open + 1, first, -1, b);
    cycle();
    settle(4);
    if (armed !== 1'b1) fail("re-armed decoder took the earlier round");
    expect_slots(0, since, "re-arm in mid-collection");
    for (int b = 0; b < Ancillas; b++) send_round(serial + 1, second_open + 1, second, -1, b);
    wait_slot(found);
    round_serial = (serial + 2) % 16;
    if (!found || seen_slot.flags.erasure) begin
      fail("no unflagged decode after the re-arm");
      return;
    end
    apply_correction(seen_slot.correction);
    expect_corrected("errors of both rounds");
  endtask

  // First round with a mixed mask: X-type stabilizers start at random values
  task automatic test_first_round();
    correction_t played;
    $display("decoder: first round with a mixed first-round mask");
    patch_setup(1'b1, 10'h0f0);
    first_values = 10'h00b;
    inject("X", 6);
    patch_round(1'b1, -1, -1, played);
    expect_corrected("first round, X on qubit 6");
    if (reference_out !== first_values) begin
      fail($sformatf(
           "reference %h after the first round, expected the first values %h",
           reference_out,
           first_values
           ));
    end
    patch_round(1'b0, -1, -1, played);
    if (played != '0) fail("random first values raised an event");
    inject("Z", 2);
    patch_round(1'b0, -1, -1, played);
    expect_corrected("second round, Z on qubit 2");
    patch_round(1'b0, -1, -1, played);
    if (played != '0) fail("correction played twice after the first round");
  endtask

  // Long closed loop: one random event at a time over hundreds of rounds,
  // with X-type stabilizers that start at random values
  task automatic test_patch_soak(int events);
    correction_t played;
    int nonzero;
    int expected_played;
    string kinds[3] = '{"X", "Z", "Y"};
    $display("decoder: closed loop over %0d random events", events);
    patch_setup(1'b1, 10'h0f0);
    first_values = syndrome_t'($urandom_range(15));
    patch_round(1'b1, -1, -1, played);
    for (int e = 0; e < events; e++) begin
      int kind;
      int erased;
      int flipped;
      kind = $urandom_range(2);
      erased = -1;
      flipped = -1;
      case (kind)
        0: expected_played = 1;
        1: begin
          flipped = $urandom_range(Ancillas - 1);
          expected_played = 2;
        end
        default: begin
          erased = $urandom_range(Ancillas - 1);
          expected_played = 1;
        end
      endcase
      if (kind != 1) inject(kinds[$urandom_range(2)], $urandom_range(Qubits - 1));
      nonzero = 0;
      for (int round = 0; round < 3; round++) begin
        patch_round(1'b0, round == 0 ? flipped : -1, round == 0 ? erased : -1, played);
        if (played != '0) nonzero++;
      end
      if (nonzero != expected_played) begin
        fail($sformatf(
             "event %0d of kind %0d: %0d corrections played, expected %0d",
             e,
             kind,
             nonzero,
             expected_played
             ));
      end
      expect_corrected($sformatf("event %0d of kind %0d", e, kind));
      if (reference_out !== first_values) fail("reference differs from the first values");
      if (e % 100 == 99) $display("decoder: %0d random events corrected", e + 1);
    end
  endtask

  // Directed rules

  task automatic plain_setup(logic difference, int sources);
    settings = '0;
    settings.difference = difference;
    settings.first_mask = syndrome_t'($urandom);
    for (int b = 0; b < sources; b++) begin
      settings.sources[b] = make_source(1'b0, 1 + b);
    end
    settle(2);
  endtask

  // A result of another serial never fills the syndrome
  task automatic test_serial();
    deadline_t opened;
    int since;
    $display("decoder: results of another serial");
    plain_setup(1'b1, 4);
    settings.sources[4] = make_source(1'b1, 5);
    since = slot_count;
    opened = coming();
    arm_decode(5, 1'b0, opened);
    cycle();
    for (int b = 0; b < 4; b++)
      send(1'b0, 1 + b, make_result(5, $urandom_range(1), opened, epoch, 0));
    send(1'b1, 5, make_result(6, 1, opened + 2, epoch, 0));
    settle(20);
    send(1'b1, 5, make_result(6, 0, opened + 30, epoch, 0));
    settle(20);
    if (armed !== 1'b1) fail("decoder disarmed without its serial");
    expect_slots(0, since, "wrong serial");
    next.cancel = 1'b1;
    cycle();
    cycle();
    if (armed !== 1'b0) fail("cancel left the decoder armed");
  endtask

  // Cancel, re-arm, or both, in each cycle from x to r + 3
  task automatic test_cancel_timing();
    string kinds[3] = '{"cancel", "re-arm", "cancel and arm"};
    $display("decoder: cancel and re-arm from x to r + 3");
    plain_setup(1'b1, 3);
    foreach (kinds[k]) begin
      for (int d = 0; d <= 6; d++) begin
        int since;
        int serial;
        int expected_slots;
        deadline_t opened;
        if (k == 1 && d == 0) continue;
        wait_idle();
        since  = slot_count;
        serial = $urandom_range(15);
        opened = coming();
        for (int i = 0; i <= 7; i++) begin
          if (i == 0) arm_decode(serial, 1'b0, opened);
          if (i >= 1 && i <= 3)
            send(1'b0, i, make_result(serial, $urandom_range(2), opened, epoch, 0));
          if (i == d) begin
            if (k != 1) next.cancel = 1'b1;
            if (k != 0) arm_decode(serial, 1'b0, opened);
          end
          cycle();
        end
        wait_idle();
        expected_slots = (d == 6 ? 1 : 0) + (k == 1 ? 1 : 0);
        expect_slots(expected_slots, since, $sformatf("%s in x + %0d", kinds[k], d));
      end
    end
  endtask

  // No enabled source completes in x + 1, loads counted from x to x + 4
  task automatic test_no_source();
    int   since;
    int   x;
    logic found;
    $display("decoder: no enabled source");
    for (int difference = 0; difference < 2; difference++) begin
      plain_setup(1'(difference), 0);
      since = slot_count;
      load_timestamp();
      arm_decode($urandom_range(15), 1'($urandom), coming());
      cycle();
      x = cycle_count - 1;
      settle(3);
      load_timestamp();
      wait_slot(found);
      if (!found || slot_cycle != x + 4) begin
        fail($sformatf("no source: slot in x + %0d", slot_cycle - x));
      end else if (seen_slot.loads != 2 || seen_decode.syndrome != '0) begin
        fail($sformatf("no source: loads %0d syndrome %h", seen_slot.loads, seen_decode.syndrome));
      end
      expect_slots(1, since, "no source");
    end
  endtask

  // Two sources on one channel take the same result
  task automatic test_shared_channel();
    deadline_t opened;
    logic found;
    $display("decoder: two sources on one channel");
    plain_setup(1'b0, 0);
    settings.sources[0] = make_source(1'b0, 2);
    settings.sources[1] = make_source(1'b0, 2);
    settings.sources[2] = make_source(1'b1, 2);
    settings.sources[3] = make_source(1'b0, 3);
    opened = coming();
    arm_decode(3, 1'b0, opened);
    cycle();
    send(1'b0, 2, make_result(3, 1, opened, epoch, 0));
    send(1'b1, 2, make_result(3, 0, opened, epoch, 0));
    next.member[NumChannels+2].flags.taint = 1'b1;
    send(1'b0, 3, make_result(3, 2, opened, epoch, 0));
    wait_slot(found);
    if (!found || seen_decode.syndrome != 10'h003 || !seen_slot.flags.erasure
        || !seen_slot.flags.taint) begin
      fail($sformatf("shared channel: syndrome %h flags %h", seen_decode.syndrome, seen_slot.flags
           ));
    end
    opened = coming();
    arm_decode(4, 1'b0, opened);
    cycle();
    send(1'b0, 2, make_result(4, 0, opened, epoch, 0));
    send(1'b1, 2, make_result(4, 1, opened, epoch, 0));
    send(1'b0, 3, make_result(4, 1, opened, epoch, 0));
    wait_slot(found);
    if (!found || seen_decode.syndrome != 10'h00c || seen_slot.flags != '0) begin
      fail($sformatf("shared channel: syndrome %h flags %h", seen_decode.syndrome, seen_slot.flags
           ));
    end
  endtask

  // Kept results from before the arm and from the arm cycle
  task automatic test_kept();
    deadline_t opened;
    int x;
    logic found;
    $display("decoder: kept results before the arm and in the arm cycle");
    plain_setup(1'b1, 3);
    for (int late = 0; late < 2; late++) begin
      opened = coming();
      send(1'b0, 1, make_result(7, 1, opened, epoch, 0));
      cycle();
      send(1'b0, 2, make_result(7, 1, opened, epoch, 0));
      settle(2);
      arm_decode(7, 1'b0, opened);
      if (late == 0) send(1'b0, 3, make_result(7, 0, opened, epoch, 0));
      cycle();
      x = cycle_count - 1;
      if (late == 1) begin
        cycle();
        send(1'b0, 3, make_result(7, 1, opened, epoch, 0));
      end
      wait_slot(found);
      if (!found || slot_cycle != x + 4 + late) begin
        fail($sformatf("kept results: slot in x + %0d, expected x + %0d", slot_cycle - x, 4 + late
             ));
      end
    end

    // A result entering in a load cycle is kept, older ones are dropped
    opened = coming();
    send(1'b0, 1, make_result(8, 1, opened, epoch, 0));
    cycle();
    load_timestamp();
    send(1'b0, 2, make_result(8, 1, opened, epoch, 0));
    cycle();
    send(1'b0, 3, make_result(8, 1, opened, epoch, 0));
    cycle();
    arm_decode(8, 1'b0, opened);
    cycle();
    settle(6);
    if (armed !== 1'b1) fail("result dropped by a load was taken");
    send(1'b0, 1, make_result(8, 0, opened, epoch, 0));
    wait_slot(found);
    if (!found) fail("kept results: no decode after the load");
  endtask

  // Epoch, loads, not-before and serial qualification, armed across loads
  task automatic test_qualification();
    deadline_t opened;
    epoch_t arm_epoch;
    logic found;
    $display("decoder: epoch, load and not-before qualification");
    plain_setup(1'b1, 5);
    opened = coming() + 100;
    arm_epoch = epoch;
    arm_decode(9, 1'b0, opened);
    cycle();
    send(1'b0, 1, make_result(9, 1, opened, arm_epoch + 1, 0));
    send(1'b0, 2, make_result(9, 1, opened, arm_epoch, 4));
    send(1'b0, 3, make_result(9, 1, opened - 1, arm_epoch, 0));
    send(1'b0, 4, make_result(10, 1, opened, arm_epoch, 0));
    cycle();
    settle(4);
    if (armed !== 1'b1) fail("a result of another epoch, four loads or an early opening was taken");
    send(1'b0, 1, make_result(9, 1, opened + 5, arm_epoch, 0));
    send(1'b0, 2, make_result(9, 1, opened, arm_epoch, 3));
    send(1'b0, 3, make_result(9, 0, opened, arm_epoch, 0));
    send(1'b0, 4, make_result(9, 1, opened + 32'h3fff_ffff, arm_epoch, 0));
    cycle();
    load_timestamp();
    cycle();
    load_timestamp();
    send(1'b0, 5, make_result(9, 1, opened + 7, arm_epoch + 2, 0));
    settle(3);
    if (armed !== 1'b1) fail("decoder disarmed by a load");
    send(1'b0, 5, make_result(9, 1, opened + 7, arm_epoch, 2));
    wait_slot(found);
    if (!found || seen_slot.loads != 2 || seen_slot.epoch != arm_epoch
        || seen_decode.syndrome != 10'h01b) begin
      fail($sformatf(
           "qualification: syndrome %h loads %0d epoch %0d",
           seen_decode.syndrome,
           seen_slot.loads,
           seen_slot.epoch
           ));
    end

    // A result entering in the arm cycle with three loads sees a fourth in x + 1
    wait_idle();
    opened = coming();
    arm_decode(11, 1'b0, opened);
    for (int b = 1; b <= 5; b++) send(1'b0, b, make_result(11, 0, opened, epoch, b == 3 ? 3 : 0));
    cycle();
    load_timestamp();
    cycle();
    settle(4);
    if (armed !== 1'b1) fail("a kept result with four loads was taken");
    next.cancel = 1'b1;
    cycle();
  endtask

  // Four and more loads during collection saturate the count
  task automatic test_four_loads();
    deadline_t opened;
    epoch_t arm_epoch;
    logic found;
    $display("decoder: results with four loads");
    plain_setup(1'b1, 1);
    opened = coming();
    arm_epoch = epoch;
    arm_decode(12, 1'b0, opened);
    cycle();
    for (int i = 0; i < 5; i++) begin
      load_timestamp();
      cycle();
      cycle();
    end
    // The epoch has come round again, so a new result qualifies and the slot
    // carries the saturated count
    send(1'b0, 1, make_result(12, 1, opened, arm_epoch, 4));
    settle(4);
    if (armed !== 1'b1) fail("a result with four loads was taken");
    send(1'b0, 1, make_result(12, 1, opened, epoch + 3, 0));
    cycle();
    send(1'b0, 1, make_result(12, 1, opened, arm_epoch, 3));
    wait_slot(found);
    if (!found || seen_slot.loads != 3'(LOAD_COUNT_MAX)) begin
      fail($sformatf("slot after five loads counts %0d", seen_slot.loads));
    end
  endtask

  // Resets in mid-collection and mid-decode, and access right after each
  task automatic test_reset();
    deadline_t opened;
    logic [REG_DATA_W-1:0] word;
    int since;
    logic found;
    $display("decoder: resets in mid-collection and mid-decode");
    plain_setup(1'b1, 3);
    since  = slot_count;
    opened = coming();
    arm_decode(1, 1'b0, opened);
    cycle();
    send(1'b0, 1, make_result(1, 1, opened, epoch, 0));
    settle(2);
    apply_reset(2);
    next_table.valid = 1'b1;
    next_table.write = 1'b1;
    next_table.entry = 10'd5;
    next_table.word  = TABLE_WORD_HIGH;
    next_table.wdata = 32'h0000_0003;
    cycle();
    if (!table_request_accepted) fail("table request in the first cycle after reset not accepted");
    while (table_pending) cycle();
    table_read(5, TABLE_WORD_LOW, word);
    if (word != '0) fail("write hold not zero after reset");
    expect_slots(0, since, "reset in mid-collection");

    // Reset in r + 1
    send(1'b0, 1, make_result(2, 1, opened, epoch, 0));
    send(1'b0, 2, make_result(2, 1, opened, epoch, 0));
    send(1'b0, 3, make_result(2, 1, opened, epoch, 0));
    cycle();
    arm_decode(2, 1'b0, opened);
    cycle();
    cycle();
    apply_reset(1);
    settle(6);
    expect_slots(0, since, "reset in r + 1");
    if (reference_out !== '0) fail("reference not zero after reset");

    // An arm in the first cycle after reset
    apply_reset(1);
    arm_decode(3, 1'b0, opened);
    cycle();
    send(1'b0, 1, make_result(3, 1, opened, epoch, 0));
    send(1'b0, 2, make_result(3, 0, opened, epoch, 0));
    send(1'b0, 3, make_result(3, 1, opened, epoch, 0));
    wait_slot(found);
    if (!found) fail("no decode for an arm in the first cycle after reset");
  endtask

  // Table port

  task automatic test_table_all();
    logic [REG_DATA_W-1:0] word;
    int nonzero_absent;
    correction_t absent;
    $display("decoder: every table entry written and read back");
    absent = ~present('1);
    nonzero_absent = 0;
    for (int n = 0; n < TABLE_DEPTH; n++) begin
      write_entry(n, correction_t'({$urandom, $urandom}), $urandom);
      if (n % 3 == 0) table_write(n, TABLE_WORD_ZERO, $urandom);
    end
    for (int n = 0; n < TABLE_DEPTH; n++) begin
      correction_t read_back;
      table_read(n, TABLE_WORD_LOW, word);
      read_back[CORRECTION_HALF_W-1:0] = word;
      table_read(n, TABLE_WORD_HIGH, word);
      read_back[CORRECTION_W-1:CORRECTION_HALF_W] = word;
      if ((read_back & absent) != '0) nonzero_absent++;
      table_read(n, TABLE_WORD_FLIP, word);
      if (word[REG_DATA_W-1:SYNDROME_W] != '0) fail("flip read with bits above 9");
      table_read(n, TABLE_WORD_ZERO, word);
      if (n % 256 == 255) $display("decoder: %0d entries read back", n + 1);
    end
    if (nonzero_absent != 0) begin
      fail($sformatf("%0d entries read pairs of absent sequencers", nonzero_absent));
    end
  endtask

  task automatic test_write_hold();
    logic [REG_DATA_W-1:0] word;
    $display("decoder: write hold");
    table_write(10, TABLE_WORD_LOW, 32'h1234_5678);
    table_write(20, TABLE_WORD_HIGH, 32'h9abc_def0);
    table_write(30, TABLE_WORD_HIGH, 32'h0fed_cba9);
    table_read(20, TABLE_WORD_LOW, word);
    table_read(30, TABLE_WORD_LOW, word);
    table_read(10, TABLE_WORD_LOW, word);
    table_read(30, TABLE_WORD_HIGH, word);
    table_write(40, TABLE_WORD_LOW, 32'h5555_aaaa);
    table_write(40, TABLE_WORD_LOW, 32'hffff_0000);
    table_write(40, TABLE_WORD_HIGH, 32'h0000_ffff);
    table_read(40, TABLE_WORD_LOW, word);
  endtask

  // A request while the port is not ready is ignored
  task automatic test_not_ready();
    int refused;
    $display("decoder: table requests while not ready");
    refused = table_refused;
    next_table.valid = 1'b1;
    next_table.write = 1'b0;
    next_table.entry = 10'd7;
    next_table.word = TABLE_WORD_FLIP;
    cycle();
    if (!table_request_accepted) fail("table request on ready not accepted");
    for (int i = 0; i < 4 && table_pending; i++) begin
      next_table.valid = 1'b1;
      next_table.write = 1'b1;
      next_table.entry = 10'd7;
      next_table.word  = TABLE_WORD_FLIP;
      next_table.wdata = 32'h3ff;
      cycle();
    end
    while (table_pending) cycle();
    settle(4);
    if (table_refused == refused) fail("no request met the port not ready");
    if (table_dones != table_accepts) begin
      fail($sformatf("%0d table requests accepted, %0d answered", table_accepts, table_dones));
    end
  endtask

  // A decode reads the entry written last
  task automatic test_decode_after_write();
    deadline_t opened;
    logic found;
    $display("decoder: decode after a table write");
    plain_setup(1'b0, 2);
    for (int i = 0; i < 2; i++) begin
      write_entry(3, correction_t'({$urandom, $urandom}), $urandom);
      opened = coming();
      arm_decode(i, 1'b0, opened);
      cycle();
      send(1'b0, 1, make_result(i, 1, opened, epoch, 0));
      send(1'b0, 2, make_result(i, 1, opened, epoch, 0));
      wait_slot(found);
      if (!found || seen_decode.address != 10'd3) fail("decode after a table write");
      wait_idle();
    end
  endtask

  // Random traffic

  int hot_channels[4];
  logic [SERIAL_W-1:0] armed_serial;
  logic [SERIAL_W-1:0] next_serial;

  task automatic random_settings(int enable_odds);
    settings = '0;
    settings.difference = 1'($urandom_range(3) != 0);
    settings.first_mask = syndrome_t'($urandom);
    for (int b = 0; b < SYNDROME_W; b++) begin
      if ($urandom_range(9) < enable_odds) begin
        settings.sources[b].enable  = 1'b1;
        settings.sources[b].remote  = 1'($urandom_range(3) == 0);
        settings.sources[b].channel = CHANNEL_W'(hot_channels[$urandom_range(3)]);
      end else begin
        settings.sources[b] = decoder_source_t'($urandom);
        settings.sources[b].enable = 1'b0;
      end
    end
  endtask

  function automatic bus_result_t random_result(int tightness);
    bus_result_t result;
    result = bus_result_t'({$urandom, $urandom});
    result.valid = 1'b1;
    case ($urandom_range(
        3
    ))
      0: result.serial = SERIAL_W'($urandom);
      1: result.serial = next_serial;
      default: result.serial = armed_serial;
    endcase
    result.state = STATE_W'($urandom_range(29) == 0 ? 2 : $urandom_range(1));
    result.flags = $urandom_range(29) == 0 ? result_flags_t'($urandom) : '0;
    result.epoch = $urandom_range(9) < 8 ? epoch : epoch_t'($urandom);
    result.loads = $urandom_range(9) < 7 ? '0 : load_count_t'($urandom_range(LOAD_COUNT_MAX));
    result.open_cycle = now - deadline_t'($urandom_range(tightness));
    return result;
  endfunction

  task automatic test_random();
    int cycles;
    int episode;
    int rates[3] = '{10, 40, 120};
    $display("decoder: random traffic, %0d cycles", RandomCycles);
    load_random_table(TABLE_DEPTH);
    cycles  = 0;
    episode = 0;
    while (cycles < RandomCycles) begin
      int rate;
      int length;
      int enable_odds;
      wait_idle();

      // Set-up while idle: reset, table, sources, reference
      if ($urandom_range(7) == 0) apply_reset($urandom_range(3, 1));
      repeat ($urandom_range(
          6
      )) begin
        logic [REG_DATA_W-1:0] word;
        if ($urandom_range(1) == 0) begin
          table_read($urandom_range(TABLE_DEPTH - 1), table_word_e'($urandom_range(3)), word);
        end else begin
          table_write($urandom_range(TABLE_DEPTH - 1), table_word_e'($urandom_range(3)), $urandom);
        end
      end
      for (int h = 0; h < 4; h++) hot_channels[h] = $urandom_range(NumChannels - 1);
      rate = rates[$urandom_range(2)];
      enable_odds = $urandom_range(9, 2);
      random_settings(enable_odds);
      if ($urandom_range(1) == 0) clear_the_reference();

      length = EpisodeCycles;
      for (int i = 0; i < length; i++) begin
        if ($urandom_range(rate) == 0) begin
          armed_serial = next_serial;
          if ($urandom_range(1) == 0) next_serial = SERIAL_W'($urandom);
          arm_decode(int'(armed_serial), 1'($urandom_range(3) == 0),
                     now - deadline_t'($urandom_range(20)));
        end
        if ($urandom_range(600) == 0 && !next.arm_valid) next.cancel = 1'b1;
        if ($urandom_range(1500) == 0) load_timestamp();
        if ($urandom_range(8000) == 0) next.reset = 1'b1;
        for (int h = 0; h < 4; h++) begin
          if ($urandom_range(2) == 0) send(1'($urandom), hot_channels[h], random_result(12));
        end
        cycle();
      end
      next.cancel = 1'b1;
      cycle();
      cycles += length;
      episode++;
      $display("decoder: %0d random cycles, %0d arms, %0d decodes, %0d erased, %0d cancelled",
               cycles, model.arms, model.decodes, model.erased_decodes, model.decodes_cancelled);
    end
    wait_idle();
    $display("decoder: %0d kept and %0d entering results taken, %0d reference changes",
             model.taken_kept, model.taken_member, model.reference_changes);
    $display("decoder: rejected for serial %0d, epoch %0d, loads %0d, not-before %0d",
             model.serial_rejects, model.epoch_rejects, model.load_rejects, model.time_rejects);
    $display("decoder: %0d collections and %0d decodes cancelled", model.collections_cancelled,
             model.decodes_cancelled);

    // Every rule must have been reached
    if (model.decodes < 1500) fail("few decodes");
    if (model.erased_decodes < 50) fail("few erased decodes");
    if (model.reference_changes < 100) fail("few reference changes");
    if (model.collections_cancelled < 50) fail("few collections cancelled");
    if (model.decodes_cancelled < 20) fail("few decodes cancelled in r + 1 or r + 2");
    if (model.taken_kept < 500) fail("few kept results taken");
    if (model.taken_member < 500) fail("few results taken as they entered");
    if (model.serial_rejects < 100) fail("few results of another serial");
    if (model.epoch_rejects < 20) fail("few results of another epoch");
    if (model.load_rejects < 20) fail("few results with four loads");
    if (model.time_rejects < 100) fail("few results opened before not-before");
  endtask

  initial begin
    model = new();
    keeper = new();
    errors = 0;
    cycle_count = 0;
    now = 32'hffff_f000;
    epoch = '0;
    settings = '0;
    table_pending = 1'b0;
    table_dones = 0;
    table_accepts = 0;
    table_refused = 0;
    idle_cycles = 0;
    in_reset = 1'b0;
    ready_in_reset = 0;
    slot_count = 0;
    round_serial = 0;
    x_frame = '0;
    z_frame = '0;
    first_values = '0;
    idle_inputs();
    rst_n = 1'b0;
    arm_valid = 1'b0;
    cancel = 1'b0;
    load = 1'b0;
    clear_reference = 1'b0;
    table_request = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";

    $display("decoder: %s at %0d channels, reset", test_name, NumChannels);
    started = 1'b1;
    apply_reset(2);
    settle(2);

    case (test_name)
      "loop": begin
        load_patch_table();
        test_closed_loop();
        test_direct();
        test_erasure();
        test_rearm_rounds();
        test_first_round();
        test_patch_soak(400);
      end
      "rules": begin
        load_random_table(TABLE_DEPTH);
        test_serial();
        test_cancel_timing();
        test_no_source();
        test_shared_channel();
        test_kept();
        test_qualification();
        test_four_loads();
        test_reset();
      end
      "table": begin
        test_table_all();
        test_write_hold();
        test_not_ready();
        test_decode_after_write();
      end
      "random": test_random();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    wait_idle();
    if (ready_in_reset > 1) begin
      $display("FAIL decoder: table_ready_o high in %0d resets", ready_in_reset);
    end

    if (errors != 0) begin
      $fatal(1, "decoder %s: %0d errors", test_name, errors);
    end
    $display("PASS decoder %s: %0d cycles, %0d decodes, %0d table accesses", test_name,
             cycle_count, model.decodes, table_dones);
    $finish;
  end

endmodule
