// Discriminator and readout register testbench

module tb_krk_discriminator;
  import krk_pkg::*;
  import krk_integrator_model_pkg::discriminate;

  localparam int Channels = N_CHANNELS;
  localparam int Channel = 2;
  localparam longint Watchdog = 400_000;
  localparam logic [REG_ADDR_W-1:0] Base = WIN_READOUT + REG_ADDR_W'(Channel * READOUT_STRIDE);

  // Register offsets as software sees them
  localparam int RoShift = 'h00;
  localparam int RoM00 = 'h04;
  localparam int RoM01 = 'h08;
  localparam int RoM10 = 'h0c;
  localparam int RoM11 = 'h10;
  localparam int RoThreshold0 = 'h14;
  localparam int RoThreshold1 = 'h18;
  localparam int RoMargin = 'h1c;
  localparam int RoCommit = 'h20;
  localparam int RoStatus = 'h24;
  localparam int RoRefusedCount = 'h28;
  localparam int RoResultCount = 'h2c;

  typedef struct {
    longint cycle;
    result_t result;
  } expect_t;

  logic clk;
  logic rst_ni;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  reg_req_t weight_req;
  reg_rsp_t weight_rsp;
  reg_req_t [Channels-1:0] channel_weight_req;
  reg_rsp_t [Channels-1:0] channel_weight_rsp;
  disc_params_t [Channels-1:0] params;
  logic [Channels-1:0][1:0] context_busy;
  logic [Channels-1:0][3:0] order_count;
  logic [Channels-1:0] refused;
  logic [Channels-1:0] result_pulse;
  window_result_t window_in;
  logic load_in;
  result_t result_out;

  krk_readout_regs #(
    .CHANNELS(Channels)
  ) u_regs (
    .clk_i               (clk),
    .rst_ni              (rst_ni),
    .reg_req_i           (reg_req),
    .reg_rsp_o           (reg_rsp),
    .weight_req_i        (weight_req),
    .weight_rsp_o        (weight_rsp),
    .channel_weight_req_o(channel_weight_req),
    .channel_weight_rsp_i(channel_weight_rsp),
    .params_o            (params),
    .context_busy_i      (context_busy),
    .order_count_i       (order_count),
    .refused_i           (refused),
    .result_i            (result_pulse)
  );

  krk_discriminator dut (
    .clk_i   (clk),
    .rst_ni  (rst_ni),
    .load_i  (load_in),
    .params_i(params[Channel]),
    .window_i(window_in),
    .result_o(result_out)
  );

  longint cycle;
  int failures;
  int checks;
  disc_params_t model_shadow;
  disc_params_t model_active;
  disc_params_t reset_params;
  expect_t expected[$];
  int results_checked;
  int states_seen[3];
  int erasures;
  int clips;

  // Windows that the scenario feeds, one per cycle at most
  window_result_t window_queue[$];
  int window_rate;

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL cycle %0d: %s", cycle, text);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial forever begin
    @(posedge clk);
    if (cycle > Watchdog) begin
      $display("FAIL watchdog: no end after %0d cycles", cycle);
      $finish;
    end
  end

  // Channels answer weight accesses a few cycles later with their index
  reg_req_t pending_weight[Channels];
  int weight_delay[Channels];
  int weight_requests[Channels];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_weight_rsp <= '0;
      weight_delay <= '{default: 0};
      weight_requests <= '{default: 0};
    end else for (int c = 0; c < Channels; c++) begin
      channel_weight_rsp[c] <= '0;
      if (channel_weight_req[c].valid) begin
        pending_weight[c] <= channel_weight_req[c];
        weight_delay[c] <= 1 + c % 4;
        weight_requests[c] <= weight_requests[c] + 1;
      end else if (weight_delay[c] > 0) begin
        weight_delay[c] <= weight_delay[c] - 1;
        if (weight_delay[c] == 1) begin
          channel_weight_rsp[c].ack <= 1'b1;
          channel_weight_rsp[c].resp <= RESP_OKAY;
          channel_weight_rsp[c].rdata <= {16'(c), 4'h0, pending_weight[c].addr[11:0]};
        end
      end
    end
  end

  // Check discriminator results against the model and feed windows
  initial forever begin
    window_result_t next_window;
    @(posedge clk);
    if (!rst_ni) begin
      expected.delete();
    end
    // Results in the pipeline count the load of this cycle
    foreach (expected[e]) begin
      if (load_in && expected[e].result.loads != load_count_t'(LOAD_COUNT_MAX)) begin
        expected[e].result.loads++;
      end
    end
    if (window_in.valid && rst_ni) begin
      expected.push_back('{cycle + longint'(DISCRIMINATOR_LATENCY), discriminate(window_in, model_active)});
    end
    if (expected.size() != 0 && expected[0].cycle == cycle) begin
      check(result_out.valid === 1'b1, "result missing");
      check(result_out == expected[0].result, $sformatf("result %h, expected %h", result_out,
                                                        expected[0].result));
      states_seen[result_out.state]++;
      erasures += int'(result_out.flags.erasure && !result_out.flags.refused);
      clips += int'(result_out.flags.clip);
      results_checked++;
      void'(expected.pop_front());
    end else begin
      check(result_out.valid !== 1'b1, "unexpected result");
    end
    next_window = '0;
    if (window_queue.size() != 0 && $urandom_range(0, 99) < window_rate) begin
      next_window = window_queue.pop_front();
      next_window.valid = 1'b1;
    end
    window_in <= next_window;
    load_in <= $urandom_range(0, 15) == 0;
    cycle++;
  end

  // One register access, answered in the next cycle. The model takes a write
  // after the edge that samples it, as the registers do.
  task automatic access(bit write, logic [REG_ADDR_W-1:0] addr, bit [31:0] wdata,
                        output bus_resp_e resp, output bit [31:0] rdata);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr = addr;
    reg_req.wdata = wdata;
    @(negedge clk);
    reg_req = '0;
    if (write && rst_ni && addr >= Base && addr < Base + REG_ADDR_W'(READOUT_STRIDE)) begin
      model_write(int'(32'(addr) - 32'(Base)), wdata);
    end
    check(reg_rsp.ack === 1'b1, $sformatf("answer to %h in the next cycle", addr));
    resp  = reg_rsp.resp;
    rdata = reg_rsp.rdata;
    @(negedge clk);
    check(reg_rsp.ack === 1'b0, "one answer per access");
  endtask

  // Model of the channel's shadow and active sets
  function automatic void model_write(int offset, bit [31:0] data);
    unique case (offset)
      RoShift: model_shadow.shift = data[5:0];
      RoM00: model_shadow.m00 = data[15:0];
      RoM01: model_shadow.m01 = data[15:0];
      RoM10: model_shadow.m10 = data[15:0];
      RoM11: model_shadow.m11 = data[15:0];
      RoThreshold0: model_shadow.threshold0 = data;
      RoThreshold1: model_shadow.threshold1 = data;
      RoMargin: model_shadow.margin = data[30:0];
      RoCommit: if (data[0]) model_active = model_shadow;
      default: ;
    endcase
  endfunction

  task automatic write_reg(int offset, bit [31:0] data);
    bus_resp_e resp;
    bit [31:0] rdata;
    access(1'b1, Base + REG_ADDR_W'(offset), data, resp, rdata);
    check(resp == RESP_OKAY, $sformatf("write %h response", offset));
  endtask

  task automatic read_reg(int offset, output bit [31:0] data);
    bus_resp_e resp;
    access(1'b0, Base + REG_ADDR_W'(offset), 32'h0, resp, data);
    check(resp == RESP_OKAY, $sformatf("read %h response", offset));
  endtask

  task automatic expect_reg(int offset, bit [31:0] value);
    bit [31:0] data;
    read_reg(offset, data);
    check(data == value, $sformatf("register %h reads %h, expected %h", offset, data, value));
  endtask

  task automatic write_set(disc_params_t set);
    write_reg(RoShift, 32'(set.shift));
    write_reg(RoM00, 32'(unsigned'(set.m00)));
    write_reg(RoM01, 32'(unsigned'(set.m01)));
    write_reg(RoM10, 32'(unsigned'(set.m10)));
    write_reg(RoM11, 32'(unsigned'(set.m11)));
    write_reg(RoThreshold0, set.threshold0);
    write_reg(RoThreshold1, set.threshold1);
    write_reg(RoMargin, 32'(set.margin));
  endtask

  task automatic drain();
    while (window_queue.size() != 0 || expected.size() != 0) @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  function automatic window_result_t window_with(longint acc_i, longint acc_q);
    window_result_t w = '0;
    w.tag = TAG_W'($urandom);
    w.epoch = 2'($urandom);
    w.loads = load_count_t'($urandom_range(0, LOAD_COUNT_MAX));
    w.open_time = {8'($urandom), 32'($urandom)};
    w.acc_i = ACC_W'(acc_i);
    w.acc_q = ACC_W'(acc_q);
    return w;
  endfunction

  function automatic window_result_t random_window();
    window_result_t w;
    int bits = $urandom_range(1, ACC_W);
    longint acc_i = longint'({$urandom, $urandom}) >>> (64 - bits);
    longint acc_q = longint'({$urandom, $urandom}) >>> (64 - bits);
    w = window_with(acc_i, acc_q);
    w.flags = FLAGS_W'($urandom) & FLAGS_W'(10'b00_0011_1110);
    if ($urandom_range(0, 9) == 0) begin
      w.flags.refused = 1'b1;
      w.flags.erasure = 1'b1;
      w.acc_i = '0;
      w.acc_q = '0;
    end
    return w;
  endfunction

  function automatic disc_params_t random_set();
    disc_params_t set;
    set.shift = 6'($urandom_range(0, 47));
    set.m00 = COEF_W'($urandom);
    set.m01 = COEF_W'($urandom);
    set.m10 = COEF_W'($urandom);
    set.m11 = COEF_W'($urandom);
    set.threshold0 = PROJ_W'($urandom_range(0, 40000)) - 20000;
    set.threshold1 = PROJ_W'($urandom_range(0, 40000)) - 20000;
    set.margin = (PROJ_W - 1)'($urandom_range(0, 4000));
    return set;
  endfunction

  task automatic scenario_register_map();
    bus_resp_e resp;
    bit [31:0] data;
    $display("scenario: register map");
    expect_reg(RoShift, 32'h0);
    expect_reg(RoM00, 32'h4000);
    expect_reg(RoM01, 32'h0);
    expect_reg(RoM10, 32'h0);
    expect_reg(RoM11, 32'h4000);
    expect_reg(RoMargin, 32'h0);
    write_reg(RoShift, 32'hffff_ffea);
    expect_reg(RoShift, 32'h2a);
    write_reg(RoM01, 32'hffff_8123);
    expect_reg(RoM01, 32'h8123);
    write_reg(RoThreshold0, 32'h8000_0001);
    expect_reg(RoThreshold0, 32'h8000_0001);
    write_reg(RoMargin, 32'hffff_ffff);
    expect_reg(RoMargin, 32'h7fff_ffff);
    expect_reg(RoCommit, 32'h0);

    // Status follows the integrator
    context_busy[Channel] = 2'b10;
    order_count[Channel] = 4'd7;
    expect_reg(RoStatus, 32'h72);
    write_reg(RoStatus, 32'hffff_ffff);
    expect_reg(RoStatus, 32'h72);
    context_busy[Channel] = 2'b01;
    order_count[Channel] = 4'd8;
    expect_reg(RoStatus, 32'h81);

    // Unmapped offsets and channels
    access(1'b0, Base + 'h30, 32'h0, resp, data);
    check(resp == RESP_DECERR, "unmapped offset");
    access(1'b1, Base + 'h7c, 32'h1, resp, data);
    check(resp == RESP_DECERR, "unmapped offset write");
    access(1'b0, WIN_READOUT + REG_ADDR_W'(Channels * READOUT_STRIDE), 32'h0, resp, data);
    check(resp == RESP_DECERR, "channel past the last");
    access(1'b0, WIN_READOUT + REG_ADDR_W'(7 * READOUT_STRIDE + RoM11), 32'h0, resp, data);
    check(resp == RESP_OKAY && data == 32'h4000, "other channel keeps its reset set");
  endtask

  // Counters count, clear on any write, and the clear wins over an increment
  task automatic scenario_counters();
    bit [31:0] data;
    $display("scenario: counters");
    write_reg(RoRefusedCount, 32'h0);
    write_reg(RoResultCount, 32'h0);
    repeat (5) begin
      @(negedge clk);
      refused[Channel] = 1'b1;
      result_pulse[Channel] = 1'b1;
      @(negedge clk);
      refused[Channel] = 1'b0;
      result_pulse[Channel] = 1'b0;
    end
    result_pulse[Channel+1] = 1'b1;
    @(negedge clk);
    result_pulse[Channel+1] = 1'b0;
    expect_reg(RoRefusedCount, 32'd5);
    expect_reg(RoResultCount, 32'd5);

    // Clear together with an increment
    fork
      write_reg(RoResultCount, 32'h1234);
      begin
        @(negedge clk);
        result_pulse[Channel] = 1'b1;
        @(negedge clk);
        result_pulse[Channel] = 1'b0;
      end
    join
    expect_reg(RoResultCount, 32'd0);
    expect_reg(RoRefusedCount, 32'd5);

    // Saturation at the top
    @(negedge clk);
    u_regs.refused_count_q[Channel] = 32'hffff_fffe;
    repeat (3) begin
      @(negedge clk);
      refused[Channel] = 1'b1;
      @(negedge clk);
      refused[Channel] = 1'b0;
    end
    expect_reg(RoRefusedCount, 32'hffff_ffff);
    write_reg(RoRefusedCount, 32'h0);
    expect_reg(RoRefusedCount, 32'h0);
  endtask

  // Boundaries, margins, clipping and shifts on chosen points
  task automatic scenario_directed();
    disc_params_t set;
    $display("scenario: boundaries, margins and clipping");
    set = '0;
    set.shift = 6'd4;
    set.m00 = 16'sh4000;
    set.m11 = 16'sh4000;
    set.threshold0 = 100;
    set.threshold1 = -50;
    set.margin = 31'd3;
    write_set(set);
    write_reg(RoCommit, 32'h1);
    window_rate = 100;
    // I = acc >>> 4, so u = I and v = Q
    for (longint offset = -5; offset <= 5; offset++) begin
      window_queue.push_back(window_with((offset + 100) * 16, -1000 * 16));
      window_queue.push_back(window_with((offset + 100) * 16 + 8, -1000 * 16));
      window_queue.push_back(window_with(500 * 16, (offset - 50) * 16));
      window_queue.push_back(window_with(-500 * 16, (offset - 50) * 16));
    end
    // Rounding at the half
    window_queue.push_back(window_with(7, 8));
    window_queue.push_back(window_with(-8, -9));
    // Clip in both directions
    window_queue.push_back(window_with(64'sh7fff_ffff_ffff, -(64'sh7fff_ffff_ffff)));
    window_queue.push_back(window_with(longint'(8388607) * 16 + 7, longint'(-8388608) * 16 - 8));
    window_queue.push_back(window_with(longint'(8388607) * 16 + 8, longint'(-8388608) * 16 - 9));
    drain();

    // Shifts 0, 47 and past 47
    for (int shift = 0; shift < 64; shift += (shift < 2 || shift > 44) ? 1 : 9) begin
      set.shift = 6'(shift);
      write_set(set);
      write_reg(RoCommit, 32'h1);
      window_queue.push_back(window_with(64'sh7fff_ffff_ffff, -(64'sh8000_0000_0000)));
      window_queue.push_back(window_with(-1, 1));
      window_queue.push_back(random_window());
      drain();
    end
  endtask

  // Commit while results stream through: each uses one whole set
  task automatic scenario_commit();
    $display("scenario: commit between results");
    window_rate = 60;
    for (int round = 0; round < 60; round++) begin
      for (int w = 0; w < 12; w++) window_queue.push_back(random_window());
      write_set(random_set());
      repeat ($urandom_range(0, 6)) @(negedge clk);
      write_reg(RoCommit, 32'h1);
      // A commit write without bit 0 leaves the active set alone
      if (round % 7 == 0) begin
        write_set(random_set());
        write_reg(RoCommit, 32'h0);
      end
    end
    window_rate = 100;
    for (int round = 0; round < 20; round++) begin
      for (int w = 0; w < 12; w++) window_queue.push_back(random_window());
      write_reg(RoThreshold0, $urandom);
      write_reg(RoCommit, 32'h1);
      write_reg(RoMargin, $urandom);
      write_reg(RoCommit, 32'h1);
    end
    drain();
  endtask

  task automatic scenario_random();
    $display("scenario: random points");
    window_rate = 70;
    for (int round = 0; round < 40; round++) begin
      write_set(random_set());
      write_reg(RoCommit, 32'h1);
      for (int w = 0; w < 200; w++) window_queue.push_back(random_window());
      drain();
    end
  endtask

  // Weight accesses reach the addressed channel and come back
  task automatic scenario_weight_routing();
    $display("scenario: weight access routing");
    for (int n = 0; n < 40; n++) begin
      int channel = n < Channels ? n : $urandom_range(0, Channels);
      int index = $urandom_range(0, WEIGHT_DEPTH - 1);
      logic [REG_ADDR_W-1:0] addr = WIN_WEIGHTS + REG_ADDR_W'(channel * WEIGHTS_STRIDE + 4 * index);
      int requests_before = channel < Channels ? weight_requests[channel] : 0;
      longint start;
      @(negedge clk);
      weight_req = '0;
      weight_req.valid = 1'b1;
      weight_req.write = n % 2 == 0;
      weight_req.addr = addr;
      weight_req.wdata = $urandom;
      start = cycle;
      @(negedge clk);
      weight_req = '0;
      while (!weight_rsp.ack && cycle - start < 20) @(negedge clk);
      check(weight_rsp.ack === 1'b1, "weight answer");
      if (channel < Channels) begin
        check(weight_rsp.resp == RESP_OKAY, "weight response");
        check(weight_rsp.rdata == {16'(channel), 4'h0, addr[11:0]}, "weight read routed back");
        check(weight_requests[channel] == requests_before + 1, "request reached its channel");
      end else begin
        check(weight_rsp.resp == RESP_DECERR, "weight address past the last channel");
      end
      @(negedge clk);
      check(!weight_rsp.ack, "one weight answer");
    end
  endtask

  // Reset in mid-stream returns the sets to their reset values
  task automatic scenario_reset();
    $display("scenario: reset in mid-stream");
    window_rate = 100;
    for (int w = 0; w < 30; w++) window_queue.push_back(random_window());
    repeat (10) @(negedge clk);
    rst_ni = 1'b0;
    model_shadow = reset_params;
    model_active = reset_params;
    @(negedge clk);
    rst_ni = 1'b1;
    drain();
    expect_reg(RoM00, 32'h4000);
    expect_reg(RoResultCount, 32'h0);
  endtask

  initial begin
    reset_params = '0;
    reset_params.m00 = 16'sh4000;
    reset_params.m11 = 16'sh4000;
    model_shadow = reset_params;
    model_active = reset_params;
    cycle = 0;
    reg_req = '0;
    weight_req = '0;
    context_busy = '0;
    order_count = '0;
    refused = '0;
    result_pulse = '0;
    load_in = 1'b0;
    window_in = '0;
    window_rate = 100;
    // Drop the reset after time zero, so that it is an edge in every simulator
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (5) @(negedge clk);
    rst_ni = 1'b1;

    scenario_register_map();
    scenario_counters();
    scenario_weight_routing();
    scenario_directed();
    scenario_commit();
    scenario_random();
    scenario_reset();

    check(states_seen[0] > 0 && states_seen[1] > 0 && states_seen[2] > 0, "every state seen");
    check(erasures > 0 && clips > 0, "margin erasures and clips seen");
    $display("%0d checks, %0d results, states %0d %0d %0d, %0d margin erasures, %0d clips",
             checks, results_checked, states_seen[0], states_seen[1], states_seen[2], erasures,
             clips);
    if (failures == 0) $display("PASS tb_krk_discriminator");
    else $display("FAIL tb_krk_discriminator: %0d failed checks", failures);
    $finish;
  end

endmodule
