// Synchronizer testbench

module tb_krk_sync;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  logic data;
  logic data_sync;
  logic [1:0] history;
  int errors;

  krk_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  krk_sync_cell u_sync_cell (
      .clk_i (clk),
      .rst_ni(rst_sync_n),
      .d_i   (data),
      .q_o   (data_sync)
  );

  task automatic fail(string message);
    $display("FAIL %0t: %s", $time, message);
    errors++;
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    errors = 0;
    rst_n = 1'b0;
    data = 1'b0;
    history = '0;

    // Release reset away from a clock edge and count the edges until release
    $display("sync: reset release");
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
    @(posedge clk);
    #1 if (rst_sync_n) fail("reset released after one edge");
    @(posedge clk);
    #1 if (!rst_sync_n) fail("reset not released after two edges");

    // Assert reset between edges, which must take effect at once
    $display("sync: asynchronous assertion");
    #2 rst_n = 1'b0;
    #1 if (rst_sync_n) fail("reset not asserted at once");
    if (data_sync) fail("synchronizer output not cleared by reset");
    repeat (2) @(posedge clk);
    #3 rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Toggle the data input at random times between edges
    $display("sync: data delay");
    for (int cycle = 0; cycle < 2000; cycle++) begin
      repeat (1 + $urandom_range(7)) #1;
      data = $urandom_range(1) == 1;
      @(posedge clk);
      history = {history[0], data};
      #1 if (data_sync != history[1]) fail("synchronizer output is not two cycles late");
    end

    if (errors == 0) $display("PASS sync: reset and data synchronizers");
    $finish;
  end

endmodule
