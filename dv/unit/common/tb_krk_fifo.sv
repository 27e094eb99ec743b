// FIFO testbench

module tb_krk_fifo;

  localparam int Depth = 4;
  localparam int Transfers = 20000;

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] value;
  } entry_t;

  logic clk;
  logic rst_n;
  logic flush;
  logic push_valid;
  logic push_ready;
  entry_t push_data;
  logic pop_valid;
  logic pop_ready;
  entry_t pop_data;
  logic [$clog2(Depth+1)-1:0] count;

  krk_fifo #(
      .T(entry_t),
      .DEPTH(Depth)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  entry_t expected[$];
  int pushed;
  int popped;
  int errors;
  int full_cycles;
  int push_chance;
  int pop_chance;
  logic out_of_reset;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string message);
    $display("FAIL %0t: %s", $time, message);
    errors++;
  endtask

  // Check the outputs against the reference queue just before each edge
  initial forever begin
    @(negedge clk);
    if (rst_n && !flush) begin
      if (count != $bits(count)'(expected.size())) begin
        fail($sformatf("count %0d, expected %0d", count, expected.size()));
      end
      if (pop_valid != (expected.size() != 0)) begin
        fail($sformatf("pop_valid %0b with %0d entries", pop_valid, expected.size()));
      end
      if (pop_valid && pop_data != expected[0]) begin
        fail($sformatf("pop_data %h, expected %h", pop_data, expected[0]));
      end
      if (push_ready != (out_of_reset && expected.size() < Depth)) begin
        fail($sformatf("push_ready %0b with %0d entries", push_ready, expected.size()));
      end
    end
    if (!rst_n && (push_ready || pop_valid)) begin
      fail("handshake accepted in reset");
    end
  end

  // Drive random traffic and track accepted transfers
  initial forever begin
    @(posedge clk);
    out_of_reset = rst_n;
    if (rst_n && !flush) begin
      if (push_valid && push_ready) begin
        expected.push_back(push_data);
        pushed++;
      end
      if (pop_valid && pop_ready) begin
        void'(expected.pop_front());
        popped++;
      end
      if (count == $bits(count)'(Depth)) begin
        full_cycles++;
      end
    end
    #1;
    if (!push_valid || push_ready) begin
      push_valid = $urandom_range(99) < push_chance;
      push_data = entry_t'($urandom);
    end
    pop_ready = $urandom_range(99) < pop_chance;
  end

  task automatic run_until(int total);
    while (popped < total) begin
      @(posedge clk);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    pushed = 0;
    popped = 0;
    errors = 0;
    full_cycles = 0;
    push_chance = 50;
    pop_chance = 50;

    $display("fifo: reset");
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    $display("fifo: balanced traffic");
    run_until(Transfers / 4);

    $display("fifo: slow consumer");
    pop_chance = 20;
    push_chance = 80;
    run_until(Transfers / 2);

    $display("fifo: flush while full");
    wait (count == $bits(count)'(Depth));
    @(negedge clk);
    flush = 1'b1;
    #1;
    if (push_ready || pop_valid) fail("handshake accepted during flush");
    @(negedge clk);
    if (count != 0) fail("flush left entries");
    flush = 1'b0;
    expected.delete();

    $display("fifo: reset in mid-traffic");
    pop_chance = 60;
    push_chance = 60;
    run_until(popped + 100);
    #3 rst_n = 1'b0;
    expected.delete();
    repeat (2) @(posedge clk);
    #3 rst_n = 1'b1;
    push_chance = 100;

    $display("fifo: fast consumer");
    pop_chance = 90;
    push_chance = 30;
    run_until(Transfers);

    if (full_cycles == 0) fail("FIFO never filled");
    if (errors == 0) begin
      $display("PASS fifo: %0d pushed, %0d popped, %0d full cycles", pushed, popped, full_cycles);
    end
    $finish;
  end

endmodule
