// Host interface testbench

module tb_krk_host
  import krk_pkg::*;
  import krk_host_pkg::*;
#(
    parameter bit FullBuild = 1'b1
);

  localparam int DropWidth = 8;
  localparam longint WatchdogCycles = 400_000;

  // The full build leaves out a few units here, so their windows answer
  // DECERR beside the readout windows of the drive-only build
  localparam target_mask_t Present = FullBuild ?
      ~(target_mask_t'(1) << TGT_LINK | target_mask_t'(1) << TGT_DMA |
        target_mask_t'(1) << TGT_CAPTURE | target_mask_t'(1) << TGT_CAPTURE_DATA) :
      control_targets();

  // VERSION from the register table
  localparam logic [31:0] VersionExpected = {
    8'd2, 8'(N_SEQUENCERS), 8'(N_CHANNELS), FullBuild ? 8'(N_FEEDLINES) : 8'd0
  };

  // Units a window of the format can name
  localparam int FormatUnits = 32;

  // Global register offsets
  localparam logic [23:0] RegId = 24'h000;
  localparam logic [23:0] RegVersion = 24'h004;
  localparam logic [23:0] RegBuild = 24'h008;
  localparam logic [23:0] RegScratch = 24'h00C;
  localparam logic [23:0] RegIrqStatus = 24'h010;
  localparam logic [23:0] RegIrqEnable = 24'h014;
  localparam logic [23:0] RegStartTimeLo = 24'h020;
  localparam logic [23:0] RegStartTimeHi = 24'h024;
  localparam logic [23:0] RegStartMask = 24'h028;
  localparam logic [23:0] RegSeqDone = 24'h030;
  localparam logic [23:0] RegSeqHalt = 24'h034;
  localparam logic [23:0] RegErrorCount = 24'h040;
  localparam logic [23:0] RegErrorDrop = 24'h044;
  localparam logic [23:0] RegLastError0 = 24'h050;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam logic [1:0] DecErr = 2'b11;

  // Unit stand-ins refuse and reject these offsets
  localparam logic [7:0] UnitRefuseOffset = 8'hF4;
  localparam logic [7:0] UnitUnmappedOffset = 8'hF8;

  logic clk;
  logic rst_n;
  logic host_rst_n;

  logic awvalid;
  logic awready;
  logic [23:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [23:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;

  reg_req_t [N_TARGETS-1:0] reg_req;
  reg_rsp_t [N_TARGETS-1:0] reg_rsp;

  timestamp_t now;
  logic [N_IRQ_CAUSES-1:0] irq_set_tb;
  logic [N_IRQ_CAUSES-1:0] irq_set;
  logic [N_IRQ_CAUSES-1:0] irq_on_clear;
  logic [N_SEQUENCERS-1:0] seq_done;
  logic [N_SEQUENCERS-1:0] seq_halt;
  logic record_valid;
  error_record_t record;
  logic [DropWidth-1:0] record_drop;
  logic [N_SEQUENCERS-1:0] start;
  logic irq;

  int errors;
  int checks;
  longint cycle;


  always #5 clk = ~clk;

  // Reset synchronizer in front of the host, as in the tops
  krk_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(host_rst_n)
  );

  krk_host #(
      .FULL_BUILD    (FullBuild),
      .TARGET_PRESENT(Present),
      .DROP_COUNT_W  (DropWidth)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (host_rst_n),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_awaddr_i (awaddr),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_bresp_o  (bresp),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_araddr_i (araddr),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .reg_req_o       (reg_req),
      .reg_rsp_i       (reg_rsp),
      .now_i           (now),
      .irq_set_i       (irq_set),
      .seq_done_i      (seq_done),
      .seq_halt_i      (seq_halt),
      .record_valid_i  (record_valid),
      .record_i        (record),
      .record_drop_i   (record_drop),
      .start_o         (start),
      .irq_o           (irq)
  );

  // Raise a cause in exactly the cycle in which the global block executes a
  // write of IRQ_STATUS, to check that the cause wins over the clear
  logic clear_in_this_cycle;
  assign clear_in_this_cycle = dut.global_req.valid && dut.global_req.write &&
      dut.global_req.addr == RegIrqStatus;
  assign irq_set = irq_set_tb | (clear_in_this_cycle ? irq_on_clear : '0);

  // -------------------------------------------------------------------------
  // Reference decode of the window table
  // -------------------------------------------------------------------------

  localparam int TargetGlobal = -1;
  localparam int TargetNone = -2;
  localparam int TargetAbsent = -3;

  // An address in the window of a channel or sequencer below 32 that the
  // build lacks, in a window that the build has
  function automatic bit absent_unit(logic [23:0] addr);
    int a;
    a = int'(addr);
    if (Present[TGT_NCO] && a >= 'h3000 + 'h20 * N_CHANNELS && a < 'h3000 + 'h20 * FormatUnits)
      return 1'b1;
    if (Present[TGT_READOUT] && a >= 'h4000 + 'h80 * N_CHANNELS && a < 'h4000 + 'h80 * FormatUnits)
      return 1'b1;
    if (a >= 'h10000 + 'h1000 * N_SEQUENCERS && a < 'h10000 + 'h1000 * FormatUnits) return 1'b1;
    if (a >= 'h100000 + 'h8000 * N_SEQUENCERS && a < 'h100000 + 'h8000 * FormatUnits) return 1'b1;
    if (Present[TGT_WEIGHTS] && a >= 'h200000 + 'h1000 * N_CHANNELS &&
        a < 'h200000 + 'h1000 * FormatUnits)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic int expected_target(logic [23:0] addr);
    int a;
    a = int'(addr);
    if (absent_unit(addr)) return TargetAbsent;
    if (a < 'h1000) return TargetGlobal;
    if (a < 'h2000) return TGT_TIMEBASE;
    if (a >= 'h2000 && a < 'h2000 + 'h100 * N_FEEDLINES) return TGT_INGRESS + (a - 'h2000) / 'h100;
    if (a >= 'h3000 && a < 'h3000 + 'h20 * N_CHANNELS) return TGT_NCO;
    if (a >= 'h4000 && a < 'h4000 + 'h80 * N_CHANNELS) return TGT_READOUT;
    if (a >= 'h5000 && a < 'h6000) return TGT_ROUTER;
    if (a >= 'h6000 && a < 'h7000) return TGT_LINK;
    if (a >= 'h7000 && a < 'h8000) return TGT_DMA;
    if (a >= 'h8000 && a < 'h9000) return TGT_CAPTURE;
    if (a >= 'h10000 && a < 'h10000 + 'h1000 * N_SEQUENCERS) begin
      return TGT_SEQUENCER + (a - 'h10000) / 'h1000;
    end
    if (a >= 'h100000 && a < 'h100000 + 'h8000 * N_SEQUENCERS) begin
      return TGT_IMEM + (a - 'h100000) / 'h8000;
    end
    if (a >= 'h200000 && a < 'h200000 + 'h1000 * N_CHANNELS) begin
      return TGT_WEIGHTS;
    end
    if (a >= 'h300000 && a < 'h308000) return TGT_CAPTURE_DATA;
    return TargetNone;
  endfunction

  // -------------------------------------------------------------------------
  // Unit stand-ins: one request at a time, one ack after 1 to 5 cycles
  // -------------------------------------------------------------------------

  logic [31:0] unit_mem[logic [23:0]];
  int unit_requests;
  int unit_errors;
  int pending_target;
  int pending_delay;
  logic [23:0] pending_addr;
  logic pending_write;
  logic [31:0] pending_wdata;
  logic unit_slow;

  function automatic void unit_store(logic [23:0] addr, logic [31:0] data);
    unit_mem[addr] = data;
  endfunction

  function automatic logic [31:0] unit_default(logic [23:0] addr);
    return {8'hA5, addr} ^ 32'h1357_9BDF;
  endfunction

  always @(posedge clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      reg_rsp <= '0;
      pending_target <= -1;
    end else begin
      reg_rsp <= '0;
      for (int t = 0; t < N_TARGETS; t++) begin
        if (reg_req[t].valid) begin
          unit_requests <= unit_requests + 1;
          if (pending_target != -1) begin
            $display("FAIL: request to target %0d while target %0d is pending", t, pending_target);
            unit_errors <= unit_errors + 1;
          end
          if (expected_target(reg_req[t].addr) != t || !Present[t]) begin
            $display("FAIL: address %h sent to target %0d", reg_req[t].addr, t);
            unit_errors <= unit_errors + 1;
          end
          pending_target <= t;
          pending_addr   <= reg_req[t].addr;
          pending_write  <= reg_req[t].write;
          pending_wdata  <= reg_req[t].wdata;
          pending_delay  <= unit_slow ? 8 : $urandom_range(0, 4);
        end
      end
      if (pending_target != -1) begin
        if (pending_delay == 0) begin
          reg_rsp[pending_target].ack <= 1'b1;
          if (pending_addr[7:0] == UnitRefuseOffset) begin
            reg_rsp[pending_target].resp <= RESP_SLVERR;
          end else if (pending_addr[7:0] == UnitUnmappedOffset) begin
            reg_rsp[pending_target].resp <= RESP_DECERR;
          end else if (pending_write) begin
            unit_store(pending_addr, pending_wdata);
          end else begin
            reg_rsp[pending_target].rdata <= unit_mem.exists(pending_addr) ?
                unit_mem[pending_addr] : unit_default(pending_addr);
          end
          pending_target <= -1;
        end else begin
          pending_delay <= pending_delay - 1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Port monitors
  // -------------------------------------------------------------------------

  int monitor_errors;
  int b_handshakes;
  logic bvalid_prev;
  logic bready_prev;
  logic [1:0] bresp_prev;
  logic rvalid_prev;
  logic rready_prev;
  logic [31:0] rdata_prev;
  logic [1:0] rresp_prev;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      $finish;
    end
    // Nothing accepted or answered while the host is in reset
    if ($time > 0 && (!rst_n || !host_rst_n)) begin
      if (awready || wready || arready || bvalid || rvalid) begin
        $display("FAIL: handshake signal high in reset at %0t (aw %b w %b ar %b b %b r %b)", $time,
                 awready, wready, arready, bvalid, rvalid);
        monitor_errors <= monitor_errors + 1;
      end
    end
    // Responses stay until taken
    if (host_rst_n && bvalid_prev && !bready_prev && (!bvalid || bresp != bresp_prev)) begin
      $display("FAIL: B response changed before it was taken");
      monitor_errors <= monitor_errors + 1;
    end
    if (host_rst_n && rvalid_prev && !rready_prev &&
        (!rvalid || rdata != rdata_prev || rresp != rresp_prev)) begin
      $display("FAIL: R response changed before it was taken");
      monitor_errors <= monitor_errors + 1;
    end
    if (bvalid && bready) b_handshakes <= b_handshakes + 1;
    bvalid_prev <= bvalid && host_rst_n;
    bready_prev <= bready;
    bresp_prev  <= bresp;
    rvalid_prev <= rvalid && host_rst_n;
    rready_prev <= rready;
    rdata_prev  <= rdata;
    rresp_prev  <= rresp;
  end

  // Timestamp stand-in
  always @(posedge clk) begin
    now <= now + 1;
  end

  // -------------------------------------------------------------------------
  // AXI4-Lite master, all signals driven at the falling edge
  // -------------------------------------------------------------------------

  int   backpressure;
  logic abort;

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic send_aw(logic [23:0] addr);
    awvalid = 1'b1;
    awaddr  = addr;
    while (!awready && !abort) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
  endtask

  task automatic send_w(logic [31:0] data, logic [3:0] strb);
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strb;
    while (!wready && !abort) @(negedge clk);
    @(negedge clk);
    wvalid = 1'b0;
  endtask

  task automatic take_b(output logic [1:0] resp);
    resp = 'x;
    while (!abort) begin
      bready = backpressure == 0 || $urandom_range(0, 99) >= backpressure;
      if (bvalid && bready) begin
        resp = bresp;
        @(negedge clk);
        bready = 1'b0;
        return;
      end
      @(negedge clk);
    end
    bready = 1'b0;
  endtask

  task automatic send_ar(logic [23:0] addr);
    arvalid = 1'b1;
    araddr  = addr;
    while (!arready && !abort) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  task automatic take_r(output logic [1:0] resp, output logic [31:0] data);
    resp = 'x;
    data = 'x;
    while (!abort) begin
      rready = backpressure == 0 || $urandom_range(0, 99) >= backpressure;
      if (rvalid && rready) begin
        resp = rresp;
        data = rdata;
        @(negedge clk);
        rready = 1'b0;
        return;
      end
      @(negedge clk);
    end
    rready = 1'b0;
  endtask

  // A write with its address and data in random order
  task automatic axi_write(logic [23:0] addr, logic [31:0] data, logic [3:0] strb,
                           output logic [1:0] resp);
    int skew;
    skew = backpressure == 0 ? 0 : $urandom_range(0, 6) - 3;
    fork
      begin
        if (skew > 0) wait_cycles(skew);
        send_aw(addr);
      end
      begin
        if (skew < 0) wait_cycles(-skew);
        send_w(data, strb);
      end
    join
    take_b(resp);
  endtask

  task automatic axi_read(logic [23:0] addr, output logic [1:0] resp, output logic [31:0] data);
    send_ar(addr);
    take_r(resp, data);
  endtask

  // -------------------------------------------------------------------------
  // Checks
  // -------------------------------------------------------------------------

  task automatic check(string what, logic [31:0] got, logic [31:0] want);
    checks++;
    if (got !== want) begin
      $display("FAIL: %s: got %h, want %h", what, got, want);
      errors++;
    end
  endtask

  task automatic write_expect(logic [23:0] addr, logic [31:0] data, logic [1:0] want,
                              logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axi_write(addr, data, strb, resp);
    check($sformatf("write %h response", addr), 32'(resp), 32'(want));
  endtask

  task automatic read_expect(logic [23:0] addr, logic [31:0] want, logic [1:0] want_resp = Okay);
    logic [ 1:0] resp;
    logic [31:0] data;
    axi_read(addr, resp, data);
    check($sformatf("read %h response", addr), 32'(resp), 32'(want_resp));
    if (want_resp == Okay) begin
      check($sformatf("read %h data", addr), data, want);
    end
  endtask

  task automatic read_value(logic [23:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, resp, data);
    check($sformatf("read %h response", addr), 32'(resp), 32'(Okay));
  endtask

  // Move the reset between clock edges, as an asynchronous source would
  task automatic reset_block(int cycles);
    @(negedge clk);
    #2 rst_n = 1'b0;
    wait_cycles(cycles);
    #2 rst_n = 1'b1;
  endtask

  // -------------------------------------------------------------------------
  // Model of the responses
  // -------------------------------------------------------------------------

  logic [31:0] model_mem[logic [23:0]];
  logic [31:0] model_scratch;

  function automatic logic [1:0] model_response(logic [23:0] addr, logic write, logic [3:0] strb);
    int target;
    if (addr[1:0] != 2'b00) return SlvErr;
    if (write && strb != 4'hF) return SlvErr;
    target = expected_target(addr);
    if (target == TargetAbsent) return Okay;
    if (target == TargetNone) return DecErr;
    if (target == TargetGlobal) begin
      return addr == RegScratch || addr == RegId || addr == RegVersion || addr == RegBuild ?
          Okay : DecErr;
    end
    if (!Present[target]) return DecErr;
    if (addr[7:0] == UnitRefuseOffset) return SlvErr;
    if (addr[7:0] == UnitUnmappedOffset) return DecErr;
    return Okay;
  endfunction

  function automatic logic [31:0] model_read(logic [23:0] addr);
    if (expected_target(addr) == TargetAbsent) return '0;
    if (expected_target(addr) == TargetGlobal) begin
      case (addr)
        RegId: return 32'h4B52_4B31;
        RegVersion: return VersionExpected;
        RegBuild: return 32'(FullBuild);
        default: return model_scratch;
      endcase
    end
    return model_mem.exists(addr) ? model_mem[addr] : unit_default(addr);
  endfunction

  function automatic void model_write(logic [23:0] addr, logic [31:0] data);
    if (expected_target(addr) == TargetAbsent) begin
      return;
    end else if (expected_target(addr) == TargetGlobal) begin
      if (addr == RegScratch) model_scratch = data;
    end else begin
      model_mem[addr] = data;
    end
  endfunction

  function automatic logic [23:0] random_address();
    int unsigned pick;
    logic [23:0] addr;
    pick = $urandom_range(0, 99);
    if (pick < 10) addr = RegScratch;
    else if (pick < 14) addr = RegId + 24'($urandom_range(0, 2) * 4);
    else if (pick < 18) addr = 24'h060 + 24'($urandom_range(0, 'h3E7) * 4);
    else if (pick < 24) addr = 24'h1000 + 24'($urandom_range(0, 'h3FF) * 4);
    else if (pick < 30) addr = 24'h2000 + 24'($urandom_range(0, 'h3FF) * 4);
    else if (pick < 36) addr = 24'h3000 + 24'($urandom_range(0, 'h3FF) * 4);
    else if (pick < 42) addr = 24'h4000 + 24'($urandom_range(0, 'h3FF) * 4);
    else if (pick < 46) addr = 24'h5000 + 24'($urandom_range(0, 'h3FF) * 4);
    else if (pick < 50) addr = 24'h6000 + 24'($urandom_range(0, 'hBFF) * 4);
    else if (pick < 62) addr = 24'h10000 + 24'($urandom_range(0, 'h7FFF) * 4);
    else if (pick < 72) addr = 24'h100000 + 24'($urandom_range(0, 'h3FFFF) * 4);
    else if (pick < 80) addr = 24'h200000 + 24'($urandom_range(0, 'h5FFF) * 4);
    else if (pick < 84) addr = 24'h300000 + 24'($urandom_range(0, 'h3FFF) * 4);
    else if (pick < 92) addr = 24'($urandom) & 24'hFFFFFC;
    else addr = 24'($urandom);
    // Hit the stand-in refusal offsets now and then
    if ($urandom_range(0, 19) == 0) begin
      addr[7:0] = $urandom_range(0, 1) == 0 ? UnitRefuseOffset : UnitUnmappedOffset;
    end
    return addr;
  endfunction

  // Drive one random write and the model
  task automatic random_write(logic [23:0] addr);
    logic [31:0] data;
    logic [ 3:0] strb;
    logic [ 1:0] want;
    data = $urandom;
    strb = $urandom_range(0, 9) == 0 ? 4'($urandom) : 4'hF;
    want = model_response(addr, 1'b1, strb);
    if (want == Okay) model_write(addr, data);
    write_expect(addr, data, want, strb);
  endtask

  task automatic random_read(logic [23:0] addr);
    logic [1:0] want;
    want = model_response(addr, 1'b0, 4'hF);
    read_expect(addr, model_read(addr), want);
  endtask

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  task automatic test_identity();
    $display("[%0d] identity and scratch", cycle);
    read_expect(RegId, 32'h4B52_4B31);
    read_expect(RegVersion, VersionExpected);
    read_expect(RegBuild, 32'(FullBuild));
    read_expect(RegScratch, 32'h0);
    write_expect(RegScratch, 32'hDEAD_BEEF, Okay);
    read_expect(RegScratch, 32'hDEAD_BEEF);
    write_expect(RegId, 32'h0, Okay);
    read_expect(RegId, 32'h4B52_4B31);
    model_scratch = 32'hDEAD_BEEF;
  endtask

  task automatic test_errors();
    $display("[%0d] decode and slave errors", cycle);
    read_expect(24'h009000, 0, DecErr);
    read_expect(24'h030000, 0, DecErr);
    read_expect(24'h220000, 0, DecErr);
    read_expect(24'h308000, 0, DecErr);
    read_expect(24'h000018, 0, DecErr);
    write_expect(24'h0000FC, 1, DecErr);
    read_expect(24'h002000 + 24'(N_FEEDLINES * 'h100), 0, DecErr);
    read_expect(24'h003000 + 24'(FormatUnits * 'h20), 0, DecErr);
    if (FullBuild) begin
      read_expect(24'h006000, 0, DecErr);
      write_expect(24'h007010, 1, DecErr);
    end else begin
      read_expect(24'h003000, 0, DecErr);
      write_expect(24'h004000, 1, DecErr);
      read_expect(24'h200000, 0, DecErr);
      read_expect(24'h008000, 0, DecErr);
      read_expect(24'h300000, 0, DecErr);
      read_expect(24'h003000 + 24'((FormatUnits - 1) * 'h20), 0, DecErr);
      write_expect(24'h200000 + 24'((FormatUnits - 1) * 'h1000), 1, DecErr);
    end
    write_expect(RegScratch, 32'h1111_2222, SlvErr, 4'h7);
    write_expect(RegScratch, 32'h1111_2222, SlvErr, 4'h0);
    write_expect(RegScratch + 24'h1, 32'h1111_2222, SlvErr);
    read_expect(RegScratch + 24'h2, 0, SlvErr);
    read_expect(24'h001003, 0, SlvErr);
    read_expect(RegScratch, 32'hDEAD_BEEF);
    write_expect(24'h0010F4, 5, SlvErr);
    read_expect(24'h0100F8, 0, DecErr);
    write_expect(24'h001010, 32'h1234_5678, Okay);
    read_expect(24'h001010, 32'h1234_5678);
    model_mem[24'h001010] = 32'h1234_5678;
  endtask

  // Windows of the channels and sequencers from the build's count up to 32
  task automatic test_absent_units();
    logic [23:0] addr[$];
    int requests_before;
    $display("[%0d] absent channels and sequencers", cycle);
    if (N_SEQUENCERS < FormatUnits) begin
      addr.push_back(24'h010000 + 24'(N_SEQUENCERS * 'h1000));
      addr.push_back(24'h010000 + 24'(FormatUnits * 'h1000 - 4));
      addr.push_back(24'h100000 + 24'(N_SEQUENCERS * 'h8000 + 'h10));
      addr.push_back(24'h100000 + 24'(FormatUnits * 'h8000 - 4));
    end
    if (FullBuild && N_CHANNELS < FormatUnits) begin
      addr.push_back(24'h003000 + 24'(N_CHANNELS * 'h20));
      addr.push_back(24'h003000 + 24'(FormatUnits * 'h20 - 4));
      addr.push_back(24'h004000 + 24'(N_CHANNELS * 'h80 + 'h40));
      addr.push_back(24'h004000 + 24'(FormatUnits * 'h80 - 4));
      addr.push_back(24'h200000 + 24'(N_CHANNELS * 'h1000));
      addr.push_back(24'h200000 + 24'(FormatUnits * 'h1000 - 4));
    end
    requests_before = unit_requests;
    foreach (addr[n]) begin
      write_expect(addr[n], 32'hFFFF_FFFF, Okay);
      read_expect(addr[n], 32'h0);
      write_expect(addr[n], 32'h1, SlvErr, 4'h3);
      read_expect(addr[n] + 24'h1, 0, SlvErr);
      write_expect(addr[n] + 24'h2, 32'h1, SlvErr);
    end
    wait_cycles(2);
    check("no unit request for an absent unit", 32'(unit_requests), 32'(requests_before));
    // The last unit of the build still reaches its own window
    read_expect(24'h010000 + 24'((N_SEQUENCERS - 1) * 'h1000 + 'h40), unit_default(
                24'h010000 + 24'((N_SEQUENCERS - 1) * 'h1000 + 'h40)));
    if (FullBuild) begin
      read_expect(24'h004000 + 24'((N_CHANNELS - 1) * 'h80), unit_default(
                  24'h004000 + 24'((N_CHANNELS - 1) * 'h80)));
    end
  endtask

  // Present a read and a write of one address in the same cycle
  task automatic test_write_before_read();
    logic [ 1:0] bresp_seen;
    logic [ 1:0] rresp_seen;
    logic [31:0] rdata_seen;
    logic [23:0] addr;
    $display("[%0d] read and write pending together", cycle);
    for (int n = 0; n < 8; n++) begin
      addr = n % 2 == 0 ? RegScratch : 24'h010040 + 24'((n % N_SEQUENCERS) * 'h1000);
      model_write(addr, 32'hC0DE_0000 + n);
      fork
        begin
          fork
            send_aw(addr);
            send_w(32'hC0DE_0000 + n, 4'hF);
          join
          take_b(bresp_seen);
        end
        begin
          send_ar(addr);
          take_r(rresp_seen, rdata_seen);
        end
      join
      check("same-cycle write response", 32'(bresp_seen), 32'(Okay));
      check("same-cycle read response", 32'(rresp_seen), 32'(Okay));
      check("same-cycle read returns the written value", rdata_seen, 32'hC0DE_0000 + n);
    end
  endtask

  // A write and a read of two different addresses, together or in turn
  task automatic random_pair(logic together);
    logic [23:0] write_addr;
    logic [23:0] read_addr;
    write_addr = random_address();
    do read_addr = random_address(); while (read_addr == write_addr);
    if (together) begin
      fork
        random_write(write_addr);
        random_read(read_addr);
      join
    end else begin
      random_write(write_addr);
      random_read(read_addr);
    end
  endtask

  task automatic test_backpressure();
    $display("[%0d] back-pressure on B and R", cycle);
    backpressure = 85;
    for (int n = 0; n < 40; n++) begin
      random_pair(1'b1);
    end
    backpressure = 0;
  endtask

  task automatic test_random(int count);
    $display("[%0d] random traffic, %0d pairs", cycle, count);
    backpressure = 30;
    for (int n = 0; n < count; n++) begin
      random_pair($urandom_range(0, 1) == 0);
      if (n % 500 == 499) $display("[%0d] %0d pairs, %0d checks", cycle, n + 1, checks);
    end
    backpressure = 0;
  endtask

  task automatic test_irq();
    logic [31:0] status;
    $display("[%0d] interrupt status, enable and clear", cycle);
    read_expect(RegIrqStatus, 0);
    check("irq low after reset", 32'(irq), 0);
    @(negedge clk);
    irq_set_tb = 10'h028;
    @(negedge clk);
    irq_set_tb = '0;
    read_expect(RegIrqStatus, 32'h028);
    wait_cycles(2);
    check("irq low while disabled", 32'(irq), 0);
    write_expect(RegIrqEnable, 32'hFFFF_FFFF, Okay);
    read_expect(RegIrqEnable, 32'h3FF);
    wait_cycles(2);
    check("irq high when enabled", 32'(irq), 1);
    write_expect(RegIrqStatus, 32'h008, Okay);
    read_expect(RegIrqStatus, 32'h020);
    // A cause in the cycle of the clear stays set
    irq_on_clear = 10'h020;
    write_expect(RegIrqStatus, 32'h020, Okay);
    irq_on_clear = '0;
    read_expect(RegIrqStatus, 32'h020);
    check("irq stays high", 32'(irq), 1);
    // A cause on another bit in the cycle of the clear
    irq_on_clear = 10'h200;
    write_expect(RegIrqStatus, 32'h020, Okay);
    irq_on_clear = '0;
    read_expect(RegIrqStatus, 32'h200);
    write_expect(RegIrqEnable, 32'h1FF, Okay);
    wait_cycles(2);
    check("irq low when its cause is masked", 32'(irq), 0);
    write_expect(RegIrqStatus, 32'h3FF, Okay);
    read_expect(RegIrqStatus, 32'h0);
    // Done and halt pulses set their status bits and causes
    @(negedge clk);
    seq_done = N_SEQUENCERS'(32'h0000_0081);
    seq_halt = '0;
    seq_halt[N_SEQUENCERS-1] = 1'b1;
    @(negedge clk);
    seq_done = '0;
    seq_halt = '0;
    read_expect(RegSeqDone, 32'h0081 & ~ABSENT_SEQUENCERS);
    read_expect(RegSeqHalt, 32'h1 << (N_SEQUENCERS - 1));
    read_status(status);
    check("done and halt causes", status, 32'h006);
    write_expect(RegSeqDone, 32'h0001, Okay);
    read_expect(RegSeqDone, 32'h0080 & ~ABSENT_SEQUENCERS);
    write_expect(RegSeqHalt, 32'hFFFF_FFFF, Okay);
    read_expect(RegSeqHalt, 32'h0);
    write_expect(RegIrqStatus, 32'h3FF, Okay);
    write_expect(RegSeqDone, 32'hFFFF_FFFF, Okay);
    read_expect(RegSeqDone, 32'h0);
    write_expect(RegIrqEnable, 32'h0, Okay);
  endtask

  task automatic read_status(output logic [31:0] status);
    read_value(RegIrqStatus, status);
  endtask

  // Watch the start pulses against the timestamp
  logic [N_SEQUENCERS-1:0] start_seen;
  timestamp_t start_seen_at;
  int start_pulses;

  always @(negedge clk) begin
    if (host_rst_n && start != '0) begin
      start_seen <= start;
      start_seen_at <= now;
      start_pulses <= start_pulses + 1;
    end
  end

  task automatic test_start();
    timestamp_t target;
    $display("[%0d] masked start at START_TIME", cycle);
    target = now + 200;
    write_expect(RegStartTimeLo, target[31:0], Okay);
    write_expect(RegStartTimeHi, target[63:32], Okay);
    read_expect(RegStartTimeLo, target[31:0]);
    start_pulses = 0;
    write_expect(RegStartMask, 32'hFFFF_8005, Okay);
    read_expect(RegStartMask, 32'h0);
    check("no start before the start time", 32'(start_pulses), 0);
    wait_cycles(250);
    check("one start pulse", 32'(start_pulses), 1);
    check("start mask", 32'(start_seen), 32'hFFFF_8005 & ~ABSENT_SEQUENCERS);
    check("start cycle low", start_seen_at[31:0], target[31:0]);
    check("start cycle high", start_seen_at[63:32], target[63:32]);
    // A start time already passed starts at once
    start_pulses = 0;
    write_expect(RegStartMask, 32'h0000_0102, Okay);
    wait_cycles(3);
    check("one immediate start", 32'(start_pulses), 1);
    check("immediate start mask", 32'(start_seen), 32'h0102 & ~ABSENT_SEQUENCERS);
    wait_cycles(20);
    check("no repeated start", 32'(start_pulses), 1);
  endtask

  task automatic push_record(error_record_t value);
    @(negedge clk);
    record_valid = 1'b1;
    record = value;
    @(negedge clk);
    record_valid = 1'b0;
  endtask

  task automatic test_errors_kept();
    error_record_t first;
    error_record_t second;
    $display("[%0d] error count, drops and last error", cycle);
    read_expect(RegLastError0, 0);
    read_expect(RegLastError0 + 24'h4, 0);
    first = '{
        ring_phase: 1'b0,
        rtype: REC_ERROR,
        source: '{unit: SRC_TRIGGER_QUEUE, index: 5'd19},
        cause: ERR_LATE_EVENT,
        detail: 43'h2BC_1234_5678,
        time_stamp: 64'h0123_4567_89AB_CDEF
    };
    second = first;
    second.source = '{unit: SRC_LINK_RX, index: 5'(LINK_RX_CHANNEL_INDEX)};
    second.cause = ERR_LINK_CHANNEL;
    second.detail = 43'h7FF_FFFF_FFFF;
    second.time_stamp = 64'hFEDC_BA98_7654_3210;
    push_record(first);
    read_expect(RegErrorCount, 1);
    read_expect(RegLastError0, first[31:0]);
    // Words 1 to 3 stay with the record read in word 0
    push_record(second);
    read_expect(RegLastError0 + 24'h4, first[63:32]);
    read_expect(RegLastError0 + 24'h8, first[95:64]);
    read_expect(RegLastError0 + 24'hC, first[127:96]);
    read_expect(RegLastError0, second[31:0]);
    read_expect(RegLastError0 + 24'hC, second[127:96]);
    read_expect(RegErrorCount, 2);
    @(negedge clk);
    record_drop = 8'd3;
    @(negedge clk);
    record_drop = 8'd2;
    @(negedge clk);
    record_drop = '0;
    read_expect(RegErrorDrop, 5);
    read_expect(RegIrqStatus, 32'h200);
    write_expect(RegErrorCount, 0, Okay);
    write_expect(RegErrorDrop, 0, Okay);
    read_expect(RegErrorCount, 0);
    read_expect(RegErrorDrop, 0);
    write_expect(RegIrqStatus, 32'h3FF, Okay);
  endtask

  // Reset in the middle of a write, then access in the first cycle after it
  task automatic test_reset();
    logic [1:0] resp;
    int b_before;
    $display("[%0d] reset in mid-transfer", cycle);
    b_before  = b_handshakes;
    unit_slow = 1'b1;
    fork
      begin
        fork
          send_aw(24'h010044);
          send_w(32'h5555_AAAA, 4'hF);
        join
        take_b(resp);
      end
      begin
        wait_cycles(4);
        abort = 1'b1;
        reset_block(3);
      end
    join
    check("no response to the write cut by reset", 32'(b_handshakes), 32'(b_before));
    if (b_handshakes != b_before) $display("write cut by reset answered %0d", resp);
    abort = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    unit_slow = 1'b0;
    // Present a write and a read in the first cycle after the reset ends
    while (!host_rst_n) @(negedge clk);
    fork
      write_expect(RegScratch, 32'h600D_F00D, Okay);
      begin
        read_expect(RegIrqEnable, 32'h0);
      end
    join
    read_expect(RegScratch, 32'h600D_F00D);
    model_scratch = 32'h600D_F00D;
    // Reset while a read waits for its response under back-pressure
    $display("[%0d] reset with a response held", cycle);
    fork
      begin
        send_ar(RegId);
        wait_cycles(5);
      end
    join
    check("read response held", 32'(rvalid), 1);
    reset_block(1);
    while (!host_rst_n) @(negedge clk);
    read_expect(RegScratch, 32'h0);
    model_scratch = 32'h0;
    read_expect(RegId, 32'h4B52_4B31);
  endtask

  // Start values
  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    awvalid = 1'b0;
    awaddr = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    rready = 1'b0;
    now = '0;
    irq_set_tb = '0;
    irq_on_clear = '0;
    seq_done = '0;
    seq_halt = '0;
    record_valid = 1'b0;
    record = '0;
    record_drop = '0;
    errors = 0;
    checks = 0;
    cycle = 0;
    unit_requests = 0;
    unit_errors = 0;
    pending_target = -1;
    pending_delay = 0;
    unit_slow = 1'b0;
    monitor_errors = 0;
    b_handshakes = 0;
    bvalid_prev = 1'b0;
    bready_prev = 1'b0;
    rvalid_prev = 1'b0;
    rready_prev = 1'b0;
    backpressure = 0;
    abort = 1'b0;
    model_scratch = '0;
    start_seen = '0;
    start_seen_at = '0;
    start_pulses = 0;
  end

  initial begin
    $display("host testbench: %s build, %0d targets", FullBuild ? "full" : "drive-only", N_TARGETS);
    // Give the asynchronous reset a falling edge before the first clock edge
    #1 rst_n = 1'b0;
    reset_block(4);
    while (!host_rst_n) @(negedge clk);
    wait_cycles(2);
    test_identity();
    test_errors();
    test_absent_units();
    test_write_before_read();
    test_backpressure();
    test_irq();
    test_start();
    test_errors_kept();
    test_reset();
    test_random(3000);
    wait_cycles(10);
    check("every unit request answered", 32'(pending_target), 32'hFFFF_FFFF);
    errors += unit_errors + monitor_errors;
    $display("%0d checks, %0d unit requests, %0d errors", checks, unit_requests, errors);
    if (errors == 0) begin
      $display("PASS host");
    end else begin
      $display("FAIL host: %0d errors", errors);
    end
    $finish;
  end

endmodule
