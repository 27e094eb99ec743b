// Sequencer testbench

module tb_krk_sequencer
  import krk_pkg::*;
  import krk_event_queue_pkg::*;
#(
    parameter bit FULL_BUILD = 1'b1
);

  `include "krk_seq_asm.svh"

  localparam int Seq = 5;
  localparam int OtherSeq = 9;
  localparam longint WatchdogCycles = 400000;
  localparam logic [63:0] TsBase = 64'h0000_0000_ffff_f000;
  localparam int TakenPenaltyMax = 2;

  typedef logic [63:0] program_t[$];

  // Register addresses
  localparam logic [23:0] SeqBase = WIN_SEQUENCER + 24'(Seq * SEQUENCER_STRIDE);
  localparam logic [23:0] ImemBase = WIN_IMEM + 24'(Seq * IMEM_STRIDE);
  localparam logic [11:0] RegCtrl = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegPc = 12'h008;
  localparam logic [11:0] RegStartPc = 12'h00c;
  localparam logic [11:0] RegCursorLo = 12'h010;
  localparam logic [11:0] RegCursorHi = 12'h014;
  localparam logic [11:0] RegCursorPhase = 12'h018;
  localparam logic [11:0] RegParityInject = 12'h01c;
  localparam logic [11:0] RegFrame = 12'h020;
  localparam logic [11:0] RegReg = 12'h040;
  localparam logic [11:0] RegTqStatus = 12'h080;
  localparam logic [11:0] RegTqNextDeadline = 12'h084;
  localparam logic [11:0] RegTqLateCount = 12'h088;
  localparam logic [11:0] RegTqCancelMiss = 12'h08c;
  localparam logic [11:0] RegAqStatus = 12'h090;
  localparam logic [11:0] RegAqLateCount = 12'h098;
  localparam logic [11:0] RegQueueCancel = 12'h0a0;
  localparam logic [11:0] RegQueueFlush = 12'h0a4;
  localparam logic [31:0] CtrlStart = 32'h1;
  localparam logic [31:0] CtrlStop = 32'h2;
  localparam logic [31:0] CtrlSoftReset = 32'h4;
  localparam logic [31:0] CtrlLateFire = 32'h8;

  // Result word bits written by WAIT
  localparam logic [31:0] WordTimeout = 32'h1 << 10;
  localparam logic [31:0] WordLinkGap = 32'h1 << 11;

  logic clk;
  logic rst_n;

  // Values a test reads but does not check
  logic [63:0] unused_sink;
  longint cyc;
  int errors;

  // Ports
  time_info_t time_info;
  logic start;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  reg_req_t imem_req;
  reg_rsp_t imem_rsp;
  logic soft_reset;
  logic late_fire;
  logic tq_push_valid;
  logic tq_push_ready;
  event_t tq_push;
  cancel_t tq_cancel;
  logic tq_flush;
  queue_status_t tq_status;
  queue_control_t tq_control;
  logic aq_push_valid;
  logic aq_push_ready;
  event_t aq_push;
  cancel_t aq_cancel;
  logic aq_flush;
  queue_status_t aq_status;
  queue_control_t aq_control;
  arm_req_t arm;
  parity_arm_t parity_arm;
  logic release_valid;
  logic [SLOT_W-1:0] release_slot;
  slot_status_t slot_status[N_REQ_SLOTS];
  logic [N_PARITY-1:0][SEQ_W:0] parity_owner;
  barrier_req_t barrier_req;
  barrier_rsp_t barrier_rsp;
  error_event_t error;
  logic done;
  logic halt;

  krk_sequencer #(
      .FULL_BUILD(FULL_BUILD)
  ) dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .index_i               (SEQ_W'(Seq)),
      .time_i                (time_info),
      .start_i               (start),
      .reg_req_i             (reg_req),
      .reg_rsp_o             (reg_rsp),
      .imem_req_i            (imem_req),
      .imem_rsp_o            (imem_rsp),
      .soft_reset_o          (soft_reset),
      .late_fire_o           (late_fire),
      .tq_push_valid_o       (tq_push_valid),
      .tq_push_ready_i       (tq_push_ready),
      .tq_push_o             (tq_push),
      .tq_cancel_o           (tq_cancel),
      .tq_flush_o            (tq_flush),
      .tq_status_i           (tq_status),
      .tq_control_o          (tq_control),
      .aq_push_valid_o       (aq_push_valid),
      .aq_push_ready_i       (aq_push_ready),
      .aq_push_o             (aq_push),
      .aq_cancel_o           (aq_cancel),
      .aq_flush_o            (aq_flush),
      .aq_status_i           (aq_status),
      .aq_control_o          (aq_control),
      .arm_o                 (arm),
      .parity_arm_o          (parity_arm),
      .release_valid_o       (release_valid),
      .release_slot_o        (release_slot),
      .slot_status_i         (slot_status),
      .parity_owner_i        (parity_owner),
      .barrier_req_o         (barrier_req),
      .barrier_rsp_i         (barrier_rsp),
      .error_o               (error),
      .done_o                (done),
      .halt_o                (halt)
  );

  // Clock, cycle count and timestamp
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint ts_offset;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WatchdogCycles) begin
      $display("FAIL watchdog expired at cycle %0d", cyc);
      $fatal(1);
    end
  end

  function automatic logic [63:0] ts_of(longint cycle);
    return TsBase + 64'(cycle) + 64'(ts_offset);
  endfunction

  initial forever begin
    @(posedge clk);
    #1;
    time_info.now = ts_of(cyc);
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

  // Queue stand-ins: log every accepted push, with random back-pressure
  typedef struct packed {
    logic [63:0] cycle;
    event_t ev;
  } push_rec_t;

  typedef struct packed {
    logic [63:0] cycle;
    logic acquire;
    event_id_t id;
  } cancel_rec_t;

  typedef struct packed {
    logic [63:0] cycle;
    arm_req_t arm;
  } arm_rec_t;

  typedef struct packed {
    logic [63:0] cycle;
    error_event_t err;
  } error_rec_t;

  push_rec_t trig_log[$];
  push_rec_t acq_log[$];
  cancel_rec_t cancel_log[$];
  arm_rec_t arm_log[$];
  parity_arm_t parity_log[$];
  logic [63:0] release_cycles[$];
  logic [SLOT_W-1:0] release_slots[$];
  error_rec_t error_log[$];
  int done_count;
  longint done_cycle;
  int halt_count;
  int ready_percent;
  int flush_cycles;
  int clear_pulses;

  initial forever begin
    @(negedge clk);
    if (rst_n) begin
      tq_push_ready = $urandom_range(99) < ready_percent;
      aq_push_ready = $urandom_range(99) < ready_percent;
      if (tq_push_valid && tq_push_ready) trig_log.push_back('{cycle: cyc, ev: tq_push});
      if (aq_push_valid && aq_push_ready) acq_log.push_back('{cycle: cyc, ev: aq_push});
      if (tq_cancel.valid) cancel_log.push_back('{cycle: cyc, acquire: 1'b0, id: tq_cancel.id});
      if (aq_cancel.valid) cancel_log.push_back('{cycle: cyc, acquire: 1'b1, id: aq_cancel.id});
      if (arm.valid) arm_log.push_back('{cycle: cyc, arm: arm});
      if (parity_arm.valid) parity_log.push_back(parity_arm);
      if (release_valid) begin
        release_cycles.push_back(cyc);
        release_slots.push_back(release_slot);
      end
      if (error.valid) error_log.push_back('{cycle: cyc, err: error});
      if (done) begin
        done_count++;
        done_cycle = cyc;
      end
      if (halt) halt_count++;
      if (tq_flush) flush_cycles++;
      if (tq_control != '0 || aq_control != '0) begin
        clear_pulses++;
      end
      if (!FULL_BUILD) begin
        check(!aq_push_valid, "acquire push in the drive-only build");
      end
    end
  end

  // Router stand-in: a slot shows an arm or release from the next cycle, and
  // a fill that the test requests for the current cycle when armed.
  typedef struct packed {
    logic armed;
    logic filled;
    logic [STATE_W-1:0] state;
    result_flags_t flags;
  } slot_model_t;

  slot_model_t slot_model[N_REQ_SLOTS];
  logic [N_REQ_SLOTS-1:0] fill_request;
  logic [STATE_W-1:0] fill_state[N_REQ_SLOTS];
  result_flags_t fill_flags[N_REQ_SLOTS];
  logic [N_REQ_SLOTS-1:0] gap_request;

  initial forever begin
    @(negedge clk);
    for (int k = 0; k < N_REQ_SLOTS; k++) begin
      if (fill_request[k] && slot_model[k].armed && !slot_model[k].filled) begin
        slot_model[k].filled = 1'b1;
        slot_model[k].state = fill_state[k];
        slot_model[k].flags = fill_flags[k];
      end
      if (gap_request[k] && slot_model[k].armed && !slot_model[k].filled) begin
        slot_model[k].flags.link_gap = 1'b1;
      end
      slot_status[k] = '{
          filled: slot_model[k].filled,
          state: slot_model[k].state,
          flags: slot_model[k].flags
      };
    end
    if (!rst_n || soft_reset) begin
      for (int k = 0; k < N_REQ_SLOTS; k++) slot_model[k] = '0;
    end else begin
      if (arm.valid) slot_model[arm.slot] = '{armed: 1'b1, default: '0};
      if (release_valid) slot_model[release_slot] = '0;
    end
  end

  // Barrier stand-in: answer a waiting request after a set delay
  int barrier_delay;
  logic barrier_break;
  logic [63:0] barrier_cursor;
  phase_t barrier_phase;
  int barrier_waited;
  barrier_req_t barrier_seen;
  int barrier_answers;

  initial forever begin
    @(negedge clk);
    barrier_rsp = '0;
    if (rst_n && barrier_req.waiting) begin
      if (barrier_waited == 0) barrier_seen = barrier_req;
      barrier_waited++;
      if (barrier_waited == barrier_delay) begin
        barrier_rsp.release_now = !barrier_break;
        barrier_rsp.broken = barrier_break;
        barrier_rsp.cursor = barrier_cursor;
        barrier_rsp.cursor_phase = barrier_phase;
        barrier_answers++;
      end
    end else begin
      barrier_waited = 0;
    end
  end

  // Check that every request gets exactly one answer
  int reg_requests;
  int reg_acks;
  longint reg_ack_cycle;
  int imem_requests;
  int imem_acks;

  initial forever begin
    @(negedge clk);
    if (rst_n) begin
      if (reg_req.valid) reg_requests++;
      if (reg_rsp.ack) begin
        reg_acks++;
        reg_ack_cycle = cyc;
      end
      if (imem_req.valid) imem_requests++;
      if (imem_rsp.ack) imem_acks++;
      check(reg_acks <= reg_requests, "register answer without a request");
      check(imem_acks <= imem_requests, "memory answer without a request");
    end
  end

  // Register bus access, one at a time
  task automatic bus(input bit memory, input bit write, input logic [23:0] addr,
                     input logic [31:0] wdata, output logic [31:0] rdata, output bus_resp_e resp);
    int waited;
    reg_req_t request;
    request = '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    if (memory) imem_req = request;
    else reg_req = request;
    step();
    reg_req.valid = 1'b0;
    imem_req.valid = 1'b0;
    waited = 0;
    while (!(memory ? imem_rsp.ack : reg_rsp.ack)) begin
      step();
      waited++;
      if (waited > 100) begin
        check(0, $sformatf("no answer to access at %06h", addr));
        rdata = '0;
        resp = RESP_DECERR;
        return;
      end
    end
    rdata = memory ? imem_rsp.rdata : reg_rsp.rdata;
    resp = memory ? imem_rsp.resp : reg_rsp.resp;
    step();
  endtask

  task automatic reg_write(logic [11:0] offset, logic [31:0] value,
                           bus_resp_e expect_resp = RESP_OKAY);
    logic [31:0] rdata;
    bus_resp_e resp;
    bus(1'b0, 1'b1, SeqBase + 24'(offset), value, rdata, resp);
    unused_sink = 64'(rdata);
    check(resp == expect_resp, $sformatf("write %03h answered %s", offset, resp.name()));
  endtask

  task automatic reg_read(logic [11:0] offset, output logic [31:0] value,
                          input bus_resp_e expect_resp = RESP_OKAY);
    bus_resp_e resp;
    bus(1'b0, 1'b0, SeqBase + 24'(offset), '0, value, resp);
    check(resp == expect_resp, $sformatf("read %03h answered %s", offset, resp.name()));
  endtask

  task automatic reg_expect(logic [11:0] offset, logic [31:0] expected, string what);
    logic [31:0] value;
    reg_read(offset, value);
    check(value == expected, $sformatf("%s: read %08h, expected %08h", what, value, expected));
  endtask

  task automatic imem_write(int index, logic [63:0] word, bus_resp_e expect_resp = RESP_OKAY);
    logic [31:0] rdata;
    bus_resp_e resp;
    bus(1'b1, 1'b1, ImemBase + 24'(8 * index), word[31:0], rdata, resp);
    unused_sink = 64'(rdata);
    check(resp == expect_resp, $sformatf("instruction %0d low half answered %s", index,
                                         resp.name()));
    bus(1'b1, 1'b1, ImemBase + 24'(8 * index + 4), word[63:32], rdata, resp);
    check(resp == expect_resp, $sformatf("instruction %0d high half answered %s", index,
                                         resp.name()));
  endtask

  task automatic imem_read(int index, output logic [63:0] word,
                           input bus_resp_e expect_resp = RESP_OKAY);
    bus_resp_e resp;
    bus(1'b1, 1'b0, ImemBase + 24'(8 * index), '0, word[31:0], resp);
    check(resp == expect_resp, $sformatf("read of instruction %0d answered %s", index,
                                         resp.name()));
    bus(1'b1, 1'b0, ImemBase + 24'(8 * index + 4), '0, word[63:32], resp);
    check(resp == expect_resp, $sformatf("read of instruction %0d answered %s", index,
                                         resp.name()));
  endtask

  task automatic load(int base, logic [63:0] words[$]);
    foreach (words[i]) imem_write(base + i, words[i]);
  endtask

  // Start through the start port and return the start cycle
  task automatic start_at(int pc, output longint start_cycle);
    reg_write(RegStartPc, 32'(pc));
    start = 1'b1;
    start_cycle = cyc;
    step();
    start = 1'b0;
  endtask

  task automatic wait_end(int limit = 20000);
    int done_before;
    int halt_before;
    int waited;
    done_before = done_count;
    halt_before = halt_count;
    waited = 0;
    while (done_count == done_before && halt_count == halt_before) begin
      step();
      waited++;
      if (waited > limit) begin
        check(0, "program did not end");
        return;
      end
    end

    // Events still in the push buffers reach their queues after the end
    while (tq_push_valid || aq_push_valid) begin
      step();
      waited++;
      if (waited > limit) begin
        check(0, "push buffers did not drain");
        return;
      end
    end
    step(4);
  endtask

  task automatic clear_logs();
    trig_log.delete();
    acq_log.delete();
    cancel_log.delete();
    arm_log.delete();
    parity_log.delete();
    release_cycles.delete();
    release_slots.delete();
    error_log.delete();
  endtask

  // Run a program from a fresh start and return the start cycle
  task automatic run(logic [63:0] words[$], output longint start_cycle, input int base = 0);
    clear_logs();
    load(base, words);
    start_at(base, start_cycle);
    wait_end();
  endtask

  task automatic expect_done(string what);
    reg_expect(RegStatus, 32'(SEQ_DONE), {what, ": status"});
  endtask

  task automatic expect_halt(error_cause_e cause, int pc, string what);
    logic [31:0] expected_status;
    opcode_e op;
    logic [63:0] word;
    expected_status = {16'b0, cause, 5'b0, SEQ_HALTED};
    reg_expect(RegStatus, expected_status, {what, ": status"});
    reg_expect(RegPc, 32'(pc), {what, ": program counter"});
    check(error_log.size() == 1, $sformatf("%s: %0d error records", what, error_log.size()));
    if (error_log.size() >= 1) begin
      if (cause == ERR_PC_RANGE) begin
        op = OP_NOP;
      end else begin
        imem_read(pc, word);
        op = opcode_e'(word[63:58]);
        unused_sink = word;
      end
      check(error_log[0].err.source == '{unit: SRC_SEQUENCER, index: SEQ_W'(Seq)},
            {what, ": error source"});
      check(error_log[0].err.cause == cause, {what, ": error cause"});
      check(error_log[0].err.detail == ERROR_DETAIL_W'({op, 12'(pc)}), $sformatf(
            "%s: error detail %011h", what, error_log[0].err.detail));
    end
  endtask

  function automatic deadline_t low32(logic [63:0] value);
    logic [31:0] unused_high;
    unused_high = value[63:32];
    return value[31:0];
  endfunction

  function automatic logic [31:0] reg_word(logic [STATE_W-1:0] state, result_flags_t flags);
    return 32'({flags, state});
  endfunction

  // Test: register window
  task automatic test_registers();
    logic [31:0] value;
    $display("[%0d] register window", cyc);
    reg_expect(RegStatus, 32'(SEQ_IDLE), "status after reset");
    reg_expect(RegCtrl, 32'h0, "control after reset");
    reg_write(RegStartPc, 32'h0000_0abc);
    reg_expect(RegStartPc, 32'h0000_0abc, "start pc");
    reg_write(RegParityInject, 32'h1);
    reg_expect(RegParityInject, 32'h1, "parity inject");
    reg_write(RegParityInject, 32'h0);
    reg_write(RegCtrl, CtrlLateFire);
    check(late_fire, "late fire level");
    reg_expect(RegCtrl, CtrlLateFire, "control readback");
    reg_write(RegCtrl, 32'h0);
    check(!late_fire, "late fire cleared");
    for (int r = 0; r < N_REGS; r++) reg_write(RegReg + 12'(4 * r), 32'h1000_0000 + 32'(r));
    reg_expect(RegReg, 32'h0, "r0 reads zero");
    for (int r = 1; r < N_REGS; r++) begin
      reg_expect(RegReg + 12'(4 * r), 32'h1000_0000 + 32'(r), "register write while idle");
    end

    // Queue status comes from the queue ports
    tq_status = '{
        count: 5'd7,
        head_valid: 1'b1,
        head_deadline: 32'hdead_beef,
        head_phase: 3'd5,
        late_count: 32'd123,
        cancel_miss: 32'd45
    };
    aq_status = '0;
    aq_status.count = 5'd16;
    aq_status.late_count = 32'd9;
    reg_expect(RegTqStatus, 32'h0005_0107, "trigger queue status");
    reg_expect(RegTqNextDeadline, 32'hdead_beef, "trigger queue next deadline");
    reg_expect(RegTqLateCount, 32'd123, "trigger queue late count");
    reg_expect(RegTqCancelMiss, 32'd45, "trigger queue cancel misses");
    reg_expect(RegAqStatus, 32'h0000_0010, "acquire queue status");
    reg_expect(RegAqLateCount, 32'd9, "acquire queue late count");
    clear_pulses = 0;
    reg_write(RegTqLateCount, 32'h0);
    reg_write(RegAqLateCount, 32'h0);
    check(clear_pulses == 2, $sformatf("%0d counter clears", clear_pulses));

    // Read-only registers ignore writes, unmapped offsets answer DECERR
    reg_write(RegStatus, 32'hffff_ffff);
    reg_expect(RegStatus, 32'(SEQ_IDLE), "status ignores writes");
    reg_read(12'h030, value, RESP_DECERR);
    check(value == 32'h0, "unmapped read data");
    reg_write(12'h0a8, 32'h0, RESP_DECERR);
    reg_read(12'hffc, value, RESP_DECERR);
    check(value == 32'h0, "unmapped read data");

    // Host cancel and flush
    clear_logs();
    reg_write(RegQueueCancel, 32'h0000_0355);
    step(2);
    check(cancel_log.size() == 2, $sformatf("host cancel gave %0d cancels", cancel_log.size()));
    foreach (cancel_log[i]) check(cancel_log[i].id == 8'h55, "host cancel identifier");
    flush_cycles = 0;
    reg_write(RegQueueFlush, 32'h1);
    check(flush_cycles == 1, "host flush pulse");
  endtask

  // Test: instruction memory access
  task automatic test_imem();
    logic [63:0] word;
    $display("[%0d] instruction memory access", cyc);
    imem_write(100, 64'h0123_4567_89ab_cdef);
    imem_write(101, 64'hfedc_ba98_7654_3210);
    imem_read(100, word);
    check(word == 64'h0123_4567_89ab_cdef, "instruction read back");
    imem_read(101, word);
    check(word == 64'hfedc_ba98_7654_3210, "second instruction read back");
  endtask

  // Test: registers, ALU and flow
  task automatic test_alu();
    logic [63:0] prog[$];
    longint t0;
    logic [31:0] r1;
    logic [31:0] r2;
    logic [31:0] not_taken;
    $display("[%0d] registers, ALU and flow", cyc);
    r1 = 32'h1234_5678;
    r2 = 32'hf0f0_f0f0;
    reg_write(RegReg + 12'(4 * 14), 32'd100);
    reg_write(RegReg + 12'(4 * 15), 32'd0);
    prog = '{
        asm_li(1, r1),
        asm_li(2, r2),
        asm_alu(ALU_ADD, 3, 1, 2),
        asm_alu(ALU_SUB, 4, 1, 2),
        asm_alu(ALU_AND, 5, 1, 2),
        asm_alu(ALU_OR, 6, 1, 2),
        asm_alu(ALU_XOR, 7, 1, 2),
        asm_alui(ALU_SHL, 8, 1, 32'd4),
        asm_alui(ALU_SHR, 9, 2, 32'd8),
        asm_alui(ALU_SRA, 10, 2, 32'd40),
        asm_li(12, 32'd36),
        asm_alu(ALU_SHL, 11, 1, 12),
        asm_li(0, 32'd5),
        // Loop five times, adding 3 to r14
        asm_li(13, 32'd5),
        asm_alui(ALU_ADD, 14, 14, 32'd3),
        asm_dbnz(13, 14),
        // Each branch skips setting its bit when taken
        asm_branch(COND_EQ, 1, 1, 0, 0, 18),
        asm_alui(ALU_OR, 15, 15, 32'h1),
        asm_branch(COND_NE, 1, 1, 0, 0, 20),
        asm_alui(ALU_OR, 15, 15, 32'h2),
        asm_branch(COND_LT, 2, 1, 0, 0, 22),
        asm_alui(ALU_OR, 15, 15, 32'h4),
        asm_branch(COND_GE, 2, 1, 0, 0, 24),
        asm_alui(ALU_OR, 15, 15, 32'h8),
        asm_branch(COND_LTU, 2, 1, 0, 0, 26),
        asm_alui(ALU_OR, 15, 15, 32'h10),
        asm_branch(COND_GEU, 2, 1, 0, 0, 28),
        asm_alui(ALU_OR, 15, 15, 32'h20),
        asm_branch(COND_MASK_EQ, 1, 0, 'h00ff, 'h0078, 30),
        asm_alui(ALU_OR, 15, 15, 32'h40),
        asm_branch(COND_MASK_NE, 1, 0, 'h00ff, 'h0078, 32),
        asm_alui(ALU_OR, 15, 15, 32'h80),
        asm_jump(34),
        asm_alui(ALU_OR, 15, 15, 32'h100),
        asm_halt()
    };
    run(prog, t0);
    expect_done("ALU program");
    check(done_count > 0 && halt_count == 0, "ALU program ends by HALT");
    // r2 < r1 signed (negative), r2 > r1 unsigned
    not_taken = 32'h2 | 32'h8 | 32'h10 | 32'h80;
    reg_expect(RegReg + 12'(4 * 1), r1, "load immediate");
    reg_expect(RegReg + 12'(4 * 3), r1 + r2, "ADD");
    reg_expect(RegReg + 12'(4 * 4), r1 - r2, "SUB");
    reg_expect(RegReg + 12'(4 * 5), r1 & r2, "AND");
    reg_expect(RegReg + 12'(4 * 6), r1 | r2, "OR");
    reg_expect(RegReg + 12'(4 * 7), r1 ^ r2, "XOR");
    reg_expect(RegReg + 12'(4 * 8), r1 << 4, "SHL immediate");
    reg_expect(RegReg + 12'(4 * 9), r2 >> 8, "SHR");
    reg_expect(RegReg + 12'(4 * 10), 32'hfff0_f0f0, "SRA by the low five bits");
    reg_expect(RegReg + 12'(4 * 11), r1 << 4, "SHL by register");
    reg_expect(RegReg, 32'h0, "r0 ignores writes");
    reg_expect(RegReg + 12'(4 * 13), 32'h0, "DBNZ counter");
    reg_expect(RegReg + 12'(4 * 14), 32'd115, "loop result with the host value kept");
    reg_expect(RegReg + 12'(4 * 15), not_taken, "branch conditions");
    reg_expect(RegPc, 32'd34, "program counter at HALT");
    unused_sink = 64'(t0);
  endtask

  // Test: timeline, events and frames
  task automatic test_events();
    logic [63:0] prog[$];
    longint t0;
    logic [63:0] cursor;
    logic [63:0] expected_cursor;
    $display("[%0d] timeline, events and frames", cyc);
    ready_percent = 100;
    prog = '{
        asm_li(5, 32'd100),
        asm_li(6, 32'h20),
        asm_li(7, (32'd10 << 3) | 32'd5),
        asm_advance(32'd5, 4),
        asm_advance(32'd0, 3),
        asm_play('h155, 'h8001, 0, 1, 0, 10),
        asm_frame_add(2, 'hfff0),
        asm_frame_add_r(2, 6),
        asm_frame_add(1, 'h1234),
        asm_play('h3ff, 'hffff, 2, 2, 5, 1023),
        FULL_BUILD ? asm_acquire(9, 300, 17, 4, 0, 20, 1'b1, 2) : asm_nop(),
        asm_advance_r(7),
        asm_play('h001, 'h0002, 1, 3, 0, 0),
        asm_advance(32'd1, 0),
        asm_halt()
    };
    run(prog, t0);
    expect_done("event program");

    // Cursor after ADVANCE {5, 4}, {0, 3} and ADVANCE_R {10, 5}
    check(trig_log.size() == 3, $sformatf("%0d trigger events", trig_log.size()));
    if (trig_log.size() == 3) begin
      check(trig_log[0].ev.deadline == low32(ts_of(t0) + 6 + 10), "first play deadline");
      check(trig_log[0].ev.phase == 3'd1, "first play phase carries");
      check(trig_log[0].ev.id == 8'd1 && trig_log[0].ev.period == '0, "first play id");
      check(trig_log[0].ev.payload == {10'h155, 16'h8001, 16'h0000}, "first play payload");
      check(trig_log[1].ev.deadline == low32(ts_of(t0) + 6 + 1023), "second play deadline");
      check(trig_log[1].ev.period == 24'd100, "second play period");
      check(trig_log[1].ev.payload == {10'h3ff, 16'hffff, 16'h0010}, "frame phase wraps");
      check(trig_log[2].ev.deadline == low32(ts_of(t0) + 6 + 10 + 1), "ADVANCE_R deadline");
      check(trig_log[2].ev.phase == 3'd0, "ADVANCE_R phase");
      check(trig_log[2].ev.payload[15:0] == 'h1234, "frame 1 phase");
    end
    if (FULL_BUILD) begin
      check(acq_log.size() == 1, $sformatf("%0d acquire events", acq_log.size()));
      check(arm_log.size() == 1, "acquire arms its slot");
      if (acq_log.size() == 1 && arm_log.size() == 1) begin
        // The cursor phase is 1, so the window starts one cycle later
        check(acq_log[0].ev.deadline == low32(ts_of(t0) + 6 + 20 + 1), "acquire deadline");
        check(acq_log[0].ev.phase == '0, "acquire phase");
        check(acq_log[0].ev.payload == 42'({4'd9, 11'd300, 8'd17}), "acquire payload");
        check(arm_log[0].arm.slot == 2'd2 && arm_log[0].arm.kind == SRC_KIND_LOCAL
              && arm_log[0].arm.index == CHANNEL_W'(Seq) && arm_log[0].arm.serial == 4'd9,
              "acquire arm fields");
        check(arm_log[0].arm.not_before == acq_log[0].ev.deadline, "acquire arm not-before");
        check(arm_log[0].cycle <= acq_log[0].cycle, "arm before push");
      end
    end
    expected_cursor = ts_of(t0) + 17 + 1;
    reg_expect(RegCursorLo, expected_cursor[31:0], "cursor low");
    reg_expect(RegCursorHi, expected_cursor[63:32], "cursor high");
    reg_expect(RegCursorPhase, 32'd0, "cursor phase");
    reg_expect(RegFrame + 12'h4, 32'h1234, "frame 1");
    reg_expect(RegFrame + 12'h8, 32'h0010, "frame 2");

    // CURSOR_SYNC moves a cursor that fell behind and keeps one ahead
    prog = '{
        asm_li(1, 32'd300),
        asm_alui(ALU_SUB, 1, 1, 32'd1),
        asm_branch(COND_NE, 1, 0, 0, 0, 1),
        asm_cursor_sync(32'd50),
        asm_play(1, 1, 0, 5, 0, 0),
        asm_advance(32'd1000, 2),
        asm_cursor_sync(32'd50),
        asm_play(1, 1, 0, 6, 0, 0),
        asm_halt()
    };
    run(prog, t0);
    check(trig_log.size() == 2, "cursor sync events");
    if (trig_log.size() == 2) begin
      cursor = ts_of(trig_log[0].cycle);
      check(trig_log[0].ev.deadline - low32(cursor) inside {[32'd45 : 32'd50]}, $sformatf(
            "cursor sync lead %0d", trig_log[0].ev.deadline - low32(cursor)));
      check(trig_log[0].ev.phase == '0, "cursor sync phase");
      check(trig_log[1].ev.deadline == trig_log[0].ev.deadline + 1000, "cursor kept ahead");
      check(trig_log[1].ev.phase == 3'd2, "cursor phase kept");
    end
    frames_cleared_on_start();
  endtask

  task automatic frames_cleared_on_start();
    reg_expect(RegFrame + 12'h4, 32'h0, "frames cleared by start");
    reg_expect(RegFrame + 12'h8, 32'h0, "frames cleared by start");
  endtask

  // Test: event pushes under queue back-pressure
  task automatic test_backpressure();
    logic [63:0] prog[$];
    longint t0;
    $display("[%0d] pushes under back-pressure", cyc);
    prog = '{};
    for (int i = 0; i < 12; i++) begin
      prog.push_back(asm_play(i, i, 0, i, 0, 3 * i));
      prog.push_back(asm_advance(32'(i), 1));
    end
    prog.push_back(asm_halt());
    ready_percent = 30;
    run(prog, t0);
    ready_percent = 100;
    check(trig_log.size() == 12, $sformatf("%0d events under back-pressure", trig_log.size()));
    begin
      logic [63:0] cursor;
      int phase;
      cursor = ts_of(t0);
      phase = 0;
      foreach (trig_log[i]) begin
        check(trig_log[i].ev.id == 8'(i), "events in program order");
        check(trig_log[i].ev.deadline == low32(cursor + 64'(3 * i)) && trig_log[i].ev.phase
              == 3'(phase), $sformatf("deadline of event %0d", i));
        cursor = cursor + 64'(i);
        phase = phase + 1;
        if (phase == PHASES_PER_CYCLE) begin
          phase = 0;
          cursor++;
        end
      end
    end
  endtask

  // Test: WAIT, predicated PLAY and the latency after a result
  task automatic test_wait();
    logic [63:0] prog[$];
    longint t0;
    longint fill_cycle;
    result_flags_t flags;
    $display("[%0d] waits, results and latency", cyc);
    ready_percent = 100;

    // Result arrives while waiting, predicated play right after the wait
    prog = '{
        asm_arm(0, 0, 2, 1, 32'hffff_fffd),
        asm_wait(0, 3, 2, 32'd1000),
        asm_play(7, 7, 0, 7, 0, 100, 1'b1, 1'b0, 3, 1),
        asm_play(8, 8, 0, 8, 0, 100, 1'b1, 1'b1, 3, 1),
        asm_halt()
    };
    clear_logs();
    load(0, prog);
    start_at(0, t0);
    step(30);
    check(arm_log.size() == 1, "arm issued");
    if (arm_log.size() == 1) begin
      check(arm_log[0].arm.kind == SRC_KIND_LOCAL && arm_log[0].arm.index == CHANNEL_W'(2)
            && arm_log[0].arm.serial == 4'd1 && arm_log[0].arm.slot == 2'd0, "arm fields");
      check(arm_log[0].arm.not_before == low32(ts_of(t0) - 3), "arm with a negative offset");
    end
    reg_expect(RegStatus, 32'(SEQ_WAITING), "status while waiting");
    flags = '0;
    flags.taint = 1'b1;
    flags.erasure = 1'b1;
    fill_state[0] = 2'd1;
    fill_flags[0] = flags;
    fill_request[0] = 1'b1;
    fill_cycle = cyc;
    step();
    fill_request[0] = 1'b0;
    wait_end();
    check(release_cycles.size() == 1 && release_slots[0] == 2'd0, "slot released once");
    check(trig_log.size() == 1, "only the matching predicate plays");
    if (trig_log.size() == 1) begin
      check(trig_log[0].ev.id == 8'd7, "predicated play identifier");
      check(trig_log[0].cycle <= fill_cycle + 5, $sformatf(
            "play pushed %0d cycles after the result", trig_log[0].cycle - fill_cycle));
      $display("[%0d] predicated play pushed %0d cycles after the result", cyc,
               trig_log[0].cycle - fill_cycle);
    end
    reg_expect(RegReg + 12'(4 * 3), reg_word(2'd1, flags), "wait result word");

    // Result then branch to a play at the target
    prog = '{
        asm_arm(1, 1, 4, 3, 32'd0),
        asm_wait(1, 3, 0, 32'd1000),
        asm_branch(COND_MASK_EQ, 3, 0, 'h0003, 'h0002, 5),
        asm_play(1, 1, 0, 1, 0, 100),
        asm_halt(),
        asm_play(2, 2, 0, 2, 0, 100),
        asm_halt()
    };
    clear_logs();
    load(0, prog);
    start_at(0, t0);
    step(30);
    fill_state[1] = 2'd2;
    fill_flags[1] = '0;
    fill_request[1] = 1'b1;
    fill_cycle = cyc;
    step();
    fill_request[1] = 1'b0;
    wait_end();
    check(trig_log.size() == 1, "one play after the branch");
    if (trig_log.size() == 1) begin
      check(trig_log[0].ev.id == 8'd2, "branch taken on the result");
      check(trig_log[0].cycle <= fill_cycle + 8, $sformatf(
            "branch target play pushed %0d cycles after the result",
            trig_log[0].cycle - fill_cycle));
      $display("[%0d] branch target play pushed %0d cycles after the result", cyc,
               trig_log[0].cycle - fill_cycle);
    end

    // Timeout with and without a link gap, on an armed and an unarmed slot
    prog = '{
        asm_arm(2, 1, 3, 0, 32'd0),
        asm_wait(2, 4, 3, 32'd60),
        asm_wait(3, 5, 1, 32'd80),
        asm_halt()
    };
    clear_logs();
    load(0, prog);
    start_at(0, t0);
    step(10);
    gap_request[2] = 1'b1;
    step();
    gap_request[2] = 1'b0;
    wait_end();
    reg_expect(RegReg + 12'(4 * 4), WordTimeout | WordLinkGap | 32'd3, "timeout with link gap");
    reg_expect(RegReg + 12'(4 * 5), WordTimeout | 32'd1, "timeout of an unarmed slot");
    check(release_cycles.size() == 2, "both waits release");
    if (release_cycles.size() == 2) begin
      // The wait ends in the deadline cycle and releases one cycle later
      check(ts_of(release_cycles[0]) == ts_of(t0) + 60 + 1, $sformatf(
            "first timeout at %0d", release_cycles[0] - t0));
      check(ts_of(release_cycles[1]) == ts_of(t0) + 80 + 1, "second timeout");
    end

    // A result in the deadline cycle wins over the timeout
    prog = '{asm_arm(0, 0, 2, 1, 32'd0), asm_wait(0, 6, 0, 32'd40), asm_halt()};
    clear_logs();
    load(0, prog);
    start_at(0, t0);
    while (ts_of(cyc) != ts_of(t0) + 40) step();
    fill_state[0] = 2'd2;
    fill_flags[0] = '0;
    fill_request[0] = 1'b1;
    step();
    fill_request[0] = 1'b0;
    wait_end();
    reg_expect(RegReg + 12'(4 * 6), 32'd2, "result in the deadline cycle wins");
  endtask

  // Test: arms of parity units
  task automatic test_parity();
    logic [63:0] prog[$];
    longint t0;
    $display("[%0d] parity arms and ownership", cyc);
    parity_owner = '0;
    parity_owner[1] = {1'b1, SEQ_W'(Seq)};
    parity_owner[2] = {1'b1, SEQ_W'(OtherSeq)};
    parity_owner[3] = {1'b0, SEQ_W'(Seq)};

    // Masks written by the instructions just before, so no cycle between
    prog = '{
        asm_advance(32'd100, 0),
        asm_li(6, 32'h0000_00f0),
        asm_li(7, 32'h0000_0102),
        asm_arm_parity(1, 3, 6, 7, -5),
        asm_halt()
    };
    run(prog, t0);
    expect_done("owned parity arm");
    check(parity_log.size() == 1 && arm_log.size() == 1, "parity arm issued");
    if (parity_log.size() == 1 && arm_log.size() == 1) begin
      check(parity_log[0].unit == 2'd1 && parity_log[0].local_mask == 'h00f0
            && parity_log[0].remote_mask == 'h0102, "parity arm masks");
      check(parity_log[0].not_before == low32(ts_of(t0) + 95), "parity not-before");
      check(arm_log[0].arm.slot == 2'd3 && arm_log[0].arm.kind == SRC_KIND_PARITY
            && arm_log[0].arm.index == CHANNEL_W'(1), "parity request slot");
      check(arm_log[0].arm.not_before == parity_log[0].not_before, "slot not-before");
    end

    // Masks from a wait result and a host write, and r0 as an empty mask
    parity_owner[0] = {1'b1, SEQ_W'(Seq)};
    reg_write(RegReg + 12'(4 * 8), 32'h0000_8001);
    prog = '{
        asm_arm(2, 0, 3, 0, 32'd0),
        asm_wait(2, 9, 0, 32'd1000),
        asm_arm_parity(0, 1, 9, 8, 0),
        asm_arm_parity(0, 1, 0, 0, 0),
        asm_halt()
    };
    clear_logs();
    load(0, prog);
    start_at(0, t0);
    step(20);
    fill_state[2] = 2'd1;
    fill_flags[2] = '0;
    fill_request[2] = 1'b1;
    step();
    fill_request[2] = 1'b0;
    wait_end();
    expect_done("parity masks from registers");
    check(parity_log.size() == 2, "two parity arms");
    if (parity_log.size() == 2) begin
      check(parity_log[0].local_mask == 'h0001 && parity_log[0].remote_mask == 'h8001,
            "masks from a wait result and a host write");
      check(parity_log[1].local_mask == '0 && parity_log[1].remote_mask == '0,
            "r0 gives empty masks");
    end

    // A set bit of a channel that the chip lacks, in either mask
    if (N_CHANNELS < FORMAT_MASK_W) begin
      prog = '{
          asm_li(6, 32'h1 << N_CHANNELS),
          asm_nop(),
          asm_arm_parity(1, 0, 6, 0, 0),
          asm_halt()
      };
      run(prog, t0);
      expect_halt(ERR_ILLEGAL_OPCODE, 2, "local mask names an absent channel");
      check(parity_log.size() == 0 && arm_log.size() == 0, "no arm with an absent local channel");
      soft_reset_pulse();
      prog = '{asm_li(7, 32'h8000_0001), asm_arm_parity(1, 0, 0, 7, 0), asm_halt()};
      run(prog, t0);
      expect_halt(ERR_ILLEGAL_OPCODE, 1, "remote mask names an absent channel");
      check(parity_log.size() == 0 && arm_log.size() == 0,
            "no arm with an absent remote channel");
      soft_reset_pulse();
    end

    prog = '{asm_nop(), asm_arm_parity(2, 0, 0, 0, 0), asm_halt()};
    run(prog, t0);
    expect_halt(ERR_NOT_OWNER, 1, "parity unit of another sequencer");
    check(parity_log.size() == 0 && arm_log.size() == 0, "no arm from a non-owner");
    soft_reset_pulse();
    prog = '{asm_arm_parity(3, 0, 0, 0, 0), asm_halt()};
    run(prog, t0);
    expect_halt(ERR_NOT_OWNER, 0, "unbound parity unit");
    soft_reset_pulse();

    // An owner of an absent sequencer whose low bits match this one
    if (N_SEQUENCERS < FORMAT_UNITS) begin
      parity_owner[3] = {1'b1, SEQ_W'(Seq + N_SEQUENCERS)};
      prog = '{asm_arm_parity(3, 0, 0, 0, 0), asm_halt()};
      run(prog, t0);
      expect_halt(ERR_NOT_OWNER, 0, "owner names an absent sequencer");
      soft_reset_pulse();
    end
  endtask

  // Test: barrier requests and answers
  task automatic test_barrier();
    logic [63:0] prog[$];
    longint t0;
    logic [63:0] expected;
    $display("[%0d] barrier", cyc);
    barrier_break = 1'b0;
    barrier_delay = 6;
    barrier_cursor = 64'h0000_1234_5678_9abc;
    barrier_phase = 3'd3;
    barrier_answers = 0;
    reg_write(RegReg + 12'(4 * 4), 32'hffff);
    prog = '{asm_li(5, 32'h1 << 7), asm_barrier(5, 4, 32'd100), asm_halt()};
    run(prog, t0);
    check(barrier_answers == 1, "barrier answered once");
    check(barrier_seen.mask == N_SEQUENCERS'((1 << 7) | (1 << Seq)),
          "barrier mask includes itself");
    check(barrier_seen.active, "barrier member active");
    reg_expect(RegReg + 12'(4 * 4), 32'd0, "barrier release result");
    reg_expect(RegCursorLo, barrier_cursor[31:0], "cursor from the barrier");
    reg_expect(RegCursorHi, barrier_cursor[63:32], "cursor high from the barrier");
    reg_expect(RegCursorPhase, 32'd3, "cursor phase from the barrier");
    check(!barrier_req.active && !barrier_req.waiting, "done member is not active");

    barrier_break = 1'b1;
    prog = '{asm_advance(32'd7, 2), asm_barrier(0, 4, 32'd100), asm_halt()};
    run(prog, t0);
    reg_expect(RegReg + 12'(4 * 4), 32'd1, "broken barrier result");
    check(barrier_seen.mask == N_SEQUENCERS'(1 << Seq), "empty mask is the sequencer alone");
    check(barrier_seen.timeout_at - low32(ts_of(t0)) inside {[32'd100 : 32'd110]},
          "barrier timeout from arrival");
    expected = ts_of(t0) + 7;
    check(barrier_seen.waiting && barrier_seen.cursor == expected
          && barrier_seen.cursor_phase == 3'd2, "cursor presented to the barrier");
    reg_expect(RegCursorLo, low32(expected), "broken barrier keeps the cursor");
    reg_expect(RegCursorHi, 32'(expected >> 32), "broken barrier keeps the cursor high");
    reg_expect(RegCursorPhase, 32'd2, "broken barrier keeps the phase");

    // A mask bit of a sequencer that the chip lacks
    if (N_SEQUENCERS < FORMAT_MASK_W) begin
      barrier_break = 1'b0;
      barrier_answers = 0;
      prog = '{
          asm_li(5, (32'h1 << N_SEQUENCERS) | (32'h1 << OtherSeq)),
          asm_barrier(5, 4, 32'd100),
          asm_halt()
      };
      run(prog, t0);
      expect_halt(ERR_ILLEGAL_OPCODE, 1, "barrier mask names an absent sequencer");
      check(barrier_answers == 0, "no barrier wait with an absent member");
      soft_reset_pulse();
    end
  endtask

  // Test: cancels keep program order and merge with host cancels
  task automatic test_cancel();
    logic [63:0] prog[$];
    longint t0;
    int host_cancels;
    $display("[%0d] cancels", cyc);
    prog = '{asm_play(1, 1, 0, 7, 0, 500), asm_cancel(7, 1'b0, 1'b1), asm_halt()};
    ready_percent = 0;
    clear_logs();
    load(0, prog);
    start_at(0, t0);
    step(20);
    check(cancel_log.size() == 0, "cancel waits for the push");
    ready_percent = 100;
    wait_end();
    check(trig_log.size() == 1 && cancel_log.size() == 1, "push and cancel");
    if (trig_log.size() == 1 && cancel_log.size() == 1) begin
      check(cancel_log[0].cycle > trig_log[0].cycle, "cancel after the push");
      check(cancel_log[0].id == 8'd7 && !cancel_log[0].acquire, "cancel identifier and queue");
    end

    // A host cancel during a run of program cancels goes out once, after them
    prog = '{};
    for (int i = 0; i < 40; i++) prog.push_back(asm_cancel(i, 1'b0, 1'b1));
    prog.push_back(asm_halt());
    clear_logs();
    load(0, prog);
    start_at(0, t0);
    step(4);
    reg_ack_cycle = -1;
    fork
      reg_write(RegQueueCancel, 32'h0000_01aa);
    join_none
    wait_end();
    wait fork;
    host_cancels = 0;
    foreach (cancel_log[i]) if (cancel_log[i].id == 8'haa) host_cancels++;
    check(host_cancels == 1, $sformatf("host cancel sent %0d times", host_cancels));
    check(cancel_log.size() == 41, $sformatf("%0d cancels in all", cancel_log.size()));
    check_cancel_answer(8'haa, 1);

    // A host cancel of both queues is answered once both have gone out, here
    // the acquire queue at once and the trigger queue after the program's run
    clear_logs();
    load(0, prog);
    start_at(0, t0);
    step(4);
    reg_ack_cycle = -1;
    fork
      reg_write(RegQueueCancel, 32'h0000_03bb);
    join_none
    wait_end();
    wait fork;
    check(cancel_log.size() == 42, $sformatf("%0d cancels in all", cancel_log.size()));
    check_cancel_answer(8'hbb, 2);
    unused_sink = 64'(t0);
  endtask

  // Check that a host cancel went out on its queues before its write was answered
  task automatic check_cancel_answer(event_id_t id, int queues);
    int sent = 0;
    foreach (cancel_log[i]) begin
      if (cancel_log[i].id == id) begin
        sent++;
        check(reg_ack_cycle > cancel_log[i].cycle,
              $sformatf("cancel %02h answered in cycle %0d, sent to the %s queue in cycle %0d",
                        id, reg_ack_cycle, cancel_log[i].acquire ? "acquire" : "trigger",
                        cancel_log[i].cycle));
      end
    end
    check(sent == queues, $sformatf("host cancel %02h sent %0d times", id, sent));
  endtask

  // Test: faults that halt the sequencer
  task automatic test_halts();
    logic [63:0] prog[$];
    longint t0;
    logic [63:0] word;
    $display("[%0d] halts", cyc);
    ready_percent = 100;

    prog = '{asm_play(1, 1, 0, 1, 0, 100), asm_nop(), 64'h3f00_0000_0000_0000, asm_halt()};
    run(prog, t0);
    expect_halt(ERR_ILLEGAL_OPCODE, 2, "undefined opcode");
    check(trig_log.size() == 1, "event pushed before the fault stays");
    check(halt_count > 0, "halt pulse");
    reg_write(RegCtrl, CtrlStart);
    step(5);
    reg_expect(RegStatus, {16'b0, ERR_ILLEGAL_OPCODE, 5'b0, SEQ_HALTED}, "start ignored halted");
    soft_reset_pulse();

    prog = '{asm_nop(), {OP_ALU, 4'h8, 54'h0}, asm_halt()};
    run(prog, t0);
    expect_halt(ERR_ILLEGAL_OPCODE, 1, "undefined ALU function");
    soft_reset_pulse();
    prog = '{{OP_BRANCH, 4'h9, 54'h0}, asm_halt()};
    run(prog, t0);
    expect_halt(ERR_ILLEGAL_OPCODE, 0, "undefined branch condition");
    soft_reset_pulse();
    prog = '{asm_nop(), asm_nop(), asm_arm(0, 3, 0, 0, 0), asm_halt()};
    run(prog, t0);
    expect_halt(ERR_ILLEGAL_OPCODE, 2, "source kind 3");
    soft_reset_pulse();
    if (N_CHANNELS < FORMAT_UNITS) begin
      prog = '{asm_nop(), asm_arm(0, 0, N_CHANNELS, 0, 0), asm_halt()};
      run(prog, t0);
      expect_halt(ERR_ILLEGAL_OPCODE, 1, "ARM of an absent local channel");
      soft_reset_pulse();
      prog = '{asm_arm(1, 1, FORMAT_UNITS - 1, 0, 0), asm_halt()};
      run(prog, t0);
      expect_halt(ERR_ILLEGAL_OPCODE, 0, "ARM of an absent remote channel");
      soft_reset_pulse();
    end
    prog = '{asm_advance(32'd1, 6), asm_halt()};
    run(prog, t0);
    expect_halt(ERR_ILLEGAL_OPCODE, 0, "ADVANCE phase 6");
    soft_reset_pulse();

    // Parity injected on one word
    clear_logs();
    load(0, '{asm_nop(), asm_nop(), asm_nop(), asm_halt()});
    reg_write(RegParityInject, 32'h1);
    imem_write(2, asm_li(1, 32'd1));
    reg_write(RegParityInject, 32'h0);
    imem_read(2, word);
    check(word == asm_li(1, 32'd1), "injected word reads back unchanged");
    start_at(0, t0);
    wait_end();
    expect_halt(ERR_IMEM_PARITY, 2, "parity error on fetch");
    soft_reset_pulse();

    // Past the end of memory
    prog = '{asm_nop(), asm_nop(), asm_nop()};
    run(prog, t0, IMEM_DEPTH - 3);
    expect_halt(ERR_PC_RANGE, IMEM_DEPTH - 1, "past the end of memory");
    soft_reset_pulse();

    // Timeline faults
    prog = '{asm_advance(32'h4000_0000 + 32'd40, 0), asm_play(1, 1, 0, 1, 0, 0), asm_halt()};
    run(prog, t0);
    expect_halt(ERR_TIMELINE, 1, "deadline 2^30 ahead");
    check(trig_log.size() == 0, "no push past the look-ahead");
    soft_reset_pulse();
    prog = '{asm_advance(32'h4000_0000 - 32'd40, 0), asm_play(1, 1, 0, 1, 0, 0), asm_halt()};
    run(prog, t0);
    expect_done("deadline just inside the look-ahead");
    check(trig_log.size() == 1, "push inside the look-ahead");
    prog = '{
        asm_li(2, 32'd2),
        asm_li(3, 32'hff_ffff),
        asm_li(4, 32'd1),
        asm_play(1, 1, 0, 1, 2, 0),
        asm_play(1, 1, 0, 2, 3, 0),
        asm_play(1, 1, 0, 3, 4, 0, 1'b1, 1'b1, 0, 0),
        asm_play(1, 1, 0, 4, 4, 0),
        asm_halt()
    };
    run(prog, t0);
    expect_halt(ERR_TIMELINE, 6, "play period 1");
    check(trig_log.size() == 2, "periods 2 and 2^24-1 push, a suppressed play does nothing");
    soft_reset_pulse();
    prog = '{asm_li(4, 32'h100_0000), asm_play(1, 1, 0, 1, 4, 0), asm_halt()};
    run(prog, t0);
    expect_halt(ERR_TIMELINE, 1, "play period 2^24");
    soft_reset_pulse();
    if (FULL_BUILD) begin
      prog = '{
          asm_li(4, 32'd48),
          asm_li(5, 32'd47),
          asm_acquire(0, 48, 0, 1, 4, 10),
          asm_acquire(0, 48, 0, 2, 5, 10),
          asm_halt()
      };
      run(prog, t0);
      expect_halt(ERR_TIMELINE, 3, "acquire period 47");
      check(acq_log.size() == 1, "acquire period 48 pushes");
    end else begin
      prog = '{asm_nop(), asm_acquire(0, 48, 0, 1, 0, 10), asm_halt()};
      run(prog, t0);
      expect_halt(ERR_ACQUIRE_ILLEGAL, 1, "acquire in the drive-only build");
    end
    soft_reset_pulse();
    prog = '{asm_li(7, 32'd6), asm_advance_r(7), asm_halt()};
    run(prog, t0);
    expect_halt(ERR_TIMELINE, 1, "ADVANCE_R phase 6");
    soft_reset_pulse();
    unused_sink = 64'(t0);
  endtask

  // Run a program to its end and return the cycles from start to done
  task automatic run_length(logic [63:0] words[$], output longint cycles);
    longint t0;
    run(words, t0);
    expect_done("timed program");
    cycles = done_cycle - t0;
  endtask

  // Build a loop of the given length around a DBNZ on r1
  function automatic program_t loop_program(int length, int iterations);
    program_t prog;
    prog = '{asm_li(1, 32'(iterations))};
    for (int i = 1; i < length; i++) prog.push_back(asm_nop());
    prog.push_back(asm_dbnz(1, 1));
    prog.push_back(asm_halt());
    return prog;
  endfunction

  // Build a chain of taken flow instructions, each to the next address
  function automatic program_t flow_program(opcode_e op, int count);
    program_t prog;
    prog = '{asm_li(1, 32'(count + 1))};
    for (int i = 1; i <= count; i++) begin
      unique case (op)
        OP_JUMP: prog.push_back(asm_jump(i + 1));
        OP_BRANCH: prog.push_back(asm_branch(COND_NE, 1, 0, 0, 0, i + 1));
        default: prog.push_back(asm_dbnz(1, i + 1));
      endcase
    end
    prog.push_back(asm_halt());
    return prog;
  endfunction

  // Test: issue rate, taken-flow penalty and loop rates
  task automatic test_issue_rate();
    program_t prog;
    longint t0;
    longint short_run;
    longint long_run;
    longint straight;
    int penalty;
    int rate;
    int gaps;
    opcode_e flow_ops[3];
    int loop_lengths[3];
    $display("[%0d] issue rate", cyc);
    ready_percent = 100;

    // Sixteen back-to-back plays into a queue with room
    prog = '{};
    for (int i = 0; i < 16; i++) prog.push_back(asm_play(i, i, 0, i, 0, 200));
    prog.push_back(asm_halt());
    run(prog, t0);
    unused_sink = 64'(t0);
    check(trig_log.size() == 16, $sformatf("%0d back-to-back plays", trig_log.size()));
    gaps = 0;
    for (int i = 1; i < trig_log.size(); i++) begin
      if (trig_log[i].cycle != trig_log[i-1].cycle + 1) gaps++;
    end
    check(gaps == 0, $sformatf("%0d gaps between back-to-back pushes", gaps));
    $display("[%0d] straight-line issue: 16 plays pushed in %0d cycles", cyc,
             trig_log.size() == 16 ? int'(trig_log[15].cycle - trig_log[0].cycle) + 1 : -1);

    // Extra cycles of a taken flow instruction against a NOP
    prog = '{asm_li(1, 32'd1)};
    for (int i = 0; i < 32; i++) prog.push_back(asm_nop());
    prog.push_back(asm_halt());
    run_length(prog, straight);
    $display("[%0d] %0d instructions from start to done in %0d cycles", cyc, prog.size(), straight);
    flow_ops = '{OP_JUMP, OP_BRANCH, OP_DBNZ};
    foreach (flow_ops[k]) begin
      run_length(flow_program(flow_ops[k], 32), long_run);
      penalty = int'(long_run - straight) / 32;
      check(long_run - straight == 64'(32 * penalty), $sformatf(
            "%s penalty varies (%0d cycles over 32)", flow_ops[k].name(), long_run - straight));
      check(penalty <= TakenPenaltyMax, $sformatf(
            "taken %s costs %0d extra cycles", flow_ops[k].name(), penalty));
      $display("[%0d] taken %s: %0d extra cycles", cyc, flow_ops[k].name(), penalty);
    end

    // Cycles per iteration of loops of one, two and four instructions
    loop_lengths = '{1, 2, 4};
    foreach (loop_lengths[k]) begin
      run_length(loop_program(loop_lengths[k], 10), short_run);
      run_length(loop_program(loop_lengths[k], 50), long_run);
      rate = int'(long_run - short_run) / 40;
      check(long_run - short_run == 64'(40 * rate), $sformatf(
            "loop of %0d varies (%0d cycles over 40 iterations)", loop_lengths[k],
            long_run - short_run));
      check(rate == loop_lengths[k] + TakenPenaltyMax, $sformatf(
            "loop of %0d takes %0d cycles per iteration", loop_lengths[k], rate));
      $display("[%0d] loop of %0d instructions: %0d cycles per iteration", cyc, loop_lengths[k],
               rate);
    end
  endtask

  task automatic soft_reset_pulse();
    reg_write(RegCtrl, CtrlSoftReset);
    reg_write(RegCtrl, 32'h0);
    step(2);
  endtask

  // Test: STOP, soft reset and a host write to a running program
  task automatic test_control();
    logic [63:0] prog[$];
    longint t0;
    logic [63:0] word;
    int done_before;
    $display("[%0d] stop, soft reset and host writes while running", cyc);

    // Stop a program that loops forever
    prog = '{asm_li(1, 32'd1), asm_jump(1)};
    clear_logs();
    load(0, prog);
    start_at(0, t0);
    step(20);
    reg_expect(RegStatus, 32'(SEQ_RUNNING), "running");
    reg_write(RegReg + 12'(4 * 1), 32'd77);
    done_before = done_count;
    reg_write(RegCtrl, CtrlStop);
    step(3);
    check(done_count == done_before + 1, "stop raises done");
    expect_done("stopped");
    reg_expect(RegReg + 12'(4 * 1), 32'd1, "register write ignored while running");

    // START in the control register restarts from DONE
    load(10, '{asm_li(2, 32'd22), asm_halt()});
    reg_write(RegStartPc, 32'd10);
    done_before = done_count;
    reg_write(RegCtrl, CtrlStart);
    for (int i = 0; i < 100 && done_count == done_before; i++) step();
    check(done_count == done_before + 1, "start from the control register ends");
    reg_expect(RegReg + 12'(4 * 2), 32'd22, "start from the control register");

    // Soft reset in the middle of periodic pushes
    prog = '{
        asm_li(3, 32'd5000),
        asm_play(1, 1, 0, 1, 0, 100),
        asm_advance(32'd1, 0),
        asm_alui(ALU_SUB, 3, 3, 32'd1),
        asm_branch(COND_NE, 3, 0, 0, 0, 1),
        asm_halt()
    };
    clear_logs();
    load(0, prog);
    ready_percent = 50;
    start_at(0, t0);
    step(200);
    reg_write(RegCtrl, CtrlSoftReset | CtrlLateFire);
    check(soft_reset && tq_flush && aq_flush, "soft reset level and flushes");
    reg_expect(RegStatus, 32'(SEQ_RESET), "status in reset");
    reg_expect(RegReg + 12'(4 * 3), 32'd0, "registers cleared");
    reg_expect(RegCursorLo, 32'd0, "cursor cleared");
    check(!tq_push_valid && !barrier_req.active, "no push and no barrier membership in reset");
    imem_write(0, asm_nop(), RESP_SLVERR);
    imem_read(0, word, RESP_SLVERR);
    reg_write(RegCtrl, CtrlStart | CtrlSoftReset);
    reg_expect(RegStatus, 32'(SEQ_RESET), "start ignored in reset");
    reg_write(RegCtrl, CtrlLateFire);
    step(2);
    reg_expect(RegStatus, 32'(SEQ_IDLE), "idle after soft reset");
    reg_expect(RegCtrl, CtrlLateFire, "late fire kept");
    ready_percent = 100;

    // A host write reaches a running program
    prog = '{
        asm_alui(ALU_ADD, 1, 1, 32'd1),
        asm_branch(COND_EQ, 1, 2, 0, 0, 3),
        asm_jump(0),
        asm_li(5, 32'h11),
        asm_halt()
    };
    reg_write(RegReg + 12'(4 * 1), 32'd0);
    reg_write(RegReg + 12'(4 * 2), 32'd1500);
    clear_logs();
    load(0, prog);
    start_at(0, t0);
    step(40);
    imem_write(3, asm_li(5, 32'h22));
    imem_read(0, word);
    wait_end();
    reg_expect(RegReg + 12'(4 * 1), 32'd1500, "loop count with host accesses");
    reg_expect(RegReg + 12'(4 * 5), 32'h22, "new word fetched after a host write");

    // A host write replaces a word already fetched behind a stalled WAIT
    prog = '{asm_wait(3, 6, 0, 32'd200), asm_li(5, 32'h11), asm_halt()};
    clear_logs();
    load(0, prog);
    start_at(0, t0);
    step(20);
    reg_expect(RegStatus, 32'(SEQ_WAITING), "stalled behind a wait");
    imem_write(1, asm_li(5, 32'h33));
    wait_end();
    reg_expect(RegReg + 12'(4 * 5), 32'h33, "prefetched word replaced by a host write");
    unused_sink = word ^ 64'(t0);
  endtask

  // Test: reset in the middle of a run, then an access in the first cycle
  task automatic test_reset();
    logic [63:0] prog[$];
    longint t0;
    logic [31:0] value;
    bus_resp_e resp;
    $display("[%0d] reset in mid-traffic", cyc);
    prog = '{asm_play(1, 1, 0, 1, 0, 100), asm_advance(32'd1, 0), asm_jump(0)};
    clear_logs();
    load(0, prog);
    ready_percent = 60;
    start_at(0, t0);
    step(57);
    rst_n = 1'b0;
    step(3);
    check(!tq_push_valid && !arm.valid && !barrier_req.waiting && !reg_rsp.ack, "quiet in reset");
    rst_n = 1'b1;
    bus(1'b0, 1'b0, SeqBase + 24'(RegStatus), '0, value, resp);
    check(resp == RESP_OKAY && value == 32'(SEQ_IDLE), "first access after reset");
    clear_logs();
    step(20);
    check(trig_log.size() == 0, "no pushes after reset");
    reg_expect(RegParityInject, 32'h0, "parity inject reset");
    ready_percent = 100;

    // Memory keeps its contents through reset
    start_at(0, t0);
    step(40);
    check(trig_log.size() > 3, "program runs again after reset");
    reg_write(RegCtrl, CtrlStop);
    step(4);
    unused_sink = 64'(t0);
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    ts_offset = 0;
    rst_n = 1'b0;
    start = 1'b0;
    reg_req = '0;
    imem_req = '0;
    ready_percent = 100;
    tq_status = '0;
    aq_status = '0;
    parity_owner = '0;
    fill_request = '0;
    gap_request = '0;
    barrier_delay = 4;
    barrier_break = 1'b0;
    barrier_cursor = '0;
    barrier_phase = '0;
    barrier_waited = 0;
    for (int k = 0; k < N_REQ_SLOTS; k++) begin
      fill_state[k] = '0;
      fill_flags[k] = '0;
    end
    time_info = '0;
    $display("[0] sequencer testbench, full build %0d", FULL_BUILD);
    step(5);
    rst_n = 1'b1;
    step(2);

    test_registers();
    test_imem();
    test_alu();
    test_events();
    test_backpressure();
    test_issue_rate();
    test_wait();
    test_parity();
    test_barrier();
    test_cancel();
    test_halts();
    test_control();
    test_reset();

    check(reg_acks == reg_requests, "every register access answered");
    check(imem_acks == imem_requests, "every memory access answered");
    if (errors == 0) begin
      $display("PASS tb_krk_sequencer after %0d cycles", cyc);
      $finish;
    end else begin
      $display("FAIL tb_krk_sequencer with %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
