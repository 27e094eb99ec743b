// Discriminator netlist against its RTL

`timescale 1ns / 1ps

module krk_gls_compare_tb;
  import krk_pkg::*;

  localparam int Warmup = 8;

  int cycles = 20000;
  int seed = 1;
  int mismatches = 0;
  int results = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic load;
  disc_params_t params;
  window_result_t window;
  result_t rtl_result;
  result_t netlist_result;

  always #1.5 clk = ~clk;

  krk_discriminator u_rtl (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .load_i  (load),
      .params_i(params),
      .window_i(window),
      .result_o(rtl_result)
  );

  krk_discriminator_netlist u_netlist (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .load_i  (load),
      .params_i(params),
      .window_i(window),
      .result_o(netlist_result)
  );

  // Draw a random value of any width
  function automatic logic [255:0] draw();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // Drive new inputs after each rising edge
  task automatic drive();
    load <= $urandom_range(0, 15) == 0;
    window <= window_result_t'(draw());
    window.valid <= $urandom_range(0, 1);
    params <= disc_params_t'(draw());
    params.shift <= 6'($urandom_range(0, 40));
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("compare the discriminator netlist with its RTL for %0d cycles, seed %0d", cycles, seed);

    // Reset with idle inputs
    load <= 1'b0;
    window <= '0;
    params <= '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Compare every output bit once the pipeline holds driven values only
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      #0.5;
      if (cycle >= Warmup && rtl_result !== netlist_result) begin
        mismatches++;
        if (mismatches <= 10) begin
          $display("FAIL cycle %0d: RTL valid %b tag %h state %h i %h q %h, netlist valid %b tag %h state %h i %h q %h",
                   cycle, rtl_result.valid, rtl_result.tag, rtl_result.state, rtl_result.i, rtl_result.q,
                   netlist_result.valid, netlist_result.tag, netlist_result.state, netlist_result.i,
                   netlist_result.q);
        end
      end
      if (rtl_result.valid) results++;
      drive();
      if (cycle % 5000 == 4999) $display("cycle %0d, %0d results, %0d mismatches", cycle + 1, results, mismatches);
    end

    if (mismatches == 0) $display("PASS %0d cycles and %0d results alike", cycles, results);
    else $display("FAIL %0d of %0d cycles differ", mismatches, cycles);
    $finish;
  end

endmodule
