// RAM wrapper testbench

module tb_krk_ram #(
    parameter int SP_DEPTH = 256,
    parameter int SP_WIDTH = 32,
    parameter int TP_DEPTH = 128,
    parameter int TP_WIDTH = 32,
    parameter int CYCLES = 20000
);

  localparam int SpAddrWidth = $clog2(SP_DEPTH);
  localparam int TpAddrWidth = $clog2(TP_DEPTH);

  logic clk;

  logic sp_en;
  logic sp_we;
  logic [SpAddrWidth-1:0] sp_addr;
  logic [SP_WIDTH-1:0] sp_wdata;
  logic [SP_WIDTH-1:0] sp_rdata;

  logic tp_we;
  logic [TpAddrWidth-1:0] tp_waddr;
  logic [TP_WIDTH-1:0] tp_wdata;
  logic tp_re;
  logic [TpAddrWidth-1:0] tp_raddr;
  logic [TP_WIDTH-1:0] tp_rdata;

  krk_ram_sp #(
      .DEPTH(SP_DEPTH),
      .WIDTH(SP_WIDTH)
  ) u_sp (
      .clk_i  (clk),
      .en_i   (sp_en),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  krk_ram_1r1w #(
      .DEPTH(TP_DEPTH),
      .WIDTH(TP_WIDTH)
  ) u_tp (
      .clk_i  (clk),
      .we_i   (tp_we),
      .waddr_i(tp_waddr),
      .wdata_i(tp_wdata),
      .re_i   (tp_re),
      .raddr_i(tp_raddr),
      .rdata_o(tp_rdata)
  );

  logic [SP_WIDTH-1:0] sp_model[SP_DEPTH];
  logic [TP_WIDTH-1:0] tp_model[TP_DEPTH];
  bit sp_written[SP_DEPTH];
  bit tp_written[TP_DEPTH];
  int errors;
  int sp_reads;
  int tp_reads;

  function automatic logic [SP_WIDTH-1:0] random_sp_word();
    logic [SP_WIDTH-1:0] word = '0;
    for (int i = 0; i < SP_WIDTH; i += 32) word = SP_WIDTH'({word, $urandom});
    return word;
  endfunction

  function automatic logic [TP_WIDTH-1:0] random_tp_word();
    logic [TP_WIDTH-1:0] word = '0;
    for (int i = 0; i < TP_WIDTH; i += 32) word = TP_WIDTH'({word, $urandom});
    return word;
  endfunction

  // Pick an address near the last few, to read back recent writes often
  function automatic int pick_address(int depth, int recent);
    if ($urandom_range(3) == 0) return $urandom_range(depth - 1);
    return (recent + $urandom_range(3)) % depth;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    logic sp_check;
    logic tp_check;
    logic [SP_WIDTH-1:0] sp_expected;
    logic [TP_WIDTH-1:0] tp_expected;
    int sp_recent;
    int tp_recent;

    errors = 0;
    sp_reads = 0;
    tp_reads = 0;
    sp_check = 1'b0;
    tp_check = 1'b0;
    sp_recent = 0;
    tp_recent = 0;
    sp_en = 1'b0;
    sp_we = 1'b0;
    tp_we = 1'b0;
    tp_re = 1'b0;
    $display("ram: single port %0dx%0d, two port %0dx%0d, %0d cycles", SP_DEPTH, SP_WIDTH,
             TP_DEPTH, TP_WIDTH, CYCLES);

    for (int cycle = 0; cycle <= CYCLES; cycle++) begin
      @(negedge clk);

      // Compare the data read in the previous cycle
      if (sp_check) begin
        sp_reads++;
        if (sp_rdata !== sp_expected) begin
          $display("FAIL single port read %h, expected %h", sp_rdata, sp_expected);
          errors++;
        end
      end
      if (tp_check) begin
        tp_reads++;
        if (tp_rdata !== tp_expected) begin
          $display("FAIL two port read %h, expected %h", tp_rdata, tp_expected);
          errors++;
        end
      end
      if (errors > 10 || cycle == CYCLES) break;

      // Drive one random access on each RAM
      sp_en = $urandom_range(3) != 0;
      sp_we = $urandom_range(1) == 0;
      sp_recent = pick_address(SP_DEPTH, sp_recent);
      sp_addr = SpAddrWidth'(sp_recent);
      sp_wdata = random_sp_word();
      tp_we = $urandom_range(1) == 0;
      tp_re = $urandom_range(3) != 0;
      tp_recent = pick_address(TP_DEPTH, tp_recent);
      tp_waddr = TpAddrWidth'(tp_recent);
      tp_raddr = TpAddrWidth'(pick_address(TP_DEPTH, tp_recent));
      tp_wdata = random_tp_word();

      // Capture the expected read data before the writes land
      sp_check = sp_en && !sp_we && sp_written[sp_addr];
      sp_expected = sp_model[sp_addr];
      tp_check = tp_re && tp_written[tp_raddr] && !(tp_we && tp_waddr == tp_raddr);
      tp_expected = tp_model[tp_raddr];
      if (sp_en && sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_written[sp_addr] = 1'b1;
      end
      if (tp_we) begin
        tp_model[tp_waddr] = tp_wdata;
        tp_written[tp_waddr] = 1'b1;
      end
    end

    if (errors == 0 && sp_reads > CYCLES / 8 && tp_reads > CYCLES / 8) begin
      $display("PASS ram: %0d single port and %0d two port reads checked", sp_reads, tp_reads);
    end else if (errors == 0) begin
      $display("FAIL ram: too few reads checked (%0d, %0d)", sp_reads, tp_reads);
    end
    $finish;
  end

endmodule
