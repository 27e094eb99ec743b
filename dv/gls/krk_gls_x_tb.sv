// Reset from X on a chip netlist

`timescale 1ns / 1ps

module krk_gls_x_tb;
  import krk_pkg::*;

  localparam int ClockHalf = 1500;
`ifdef KRK_GLS_FULL
  localparam ChipName = "full";
`else
  localparam ChipName = "drive-only";
`endif

  integer reset_cycles = 16;
  integer cycles = 200;
  integer cycle = 0;
  integer failures = 0;
  integer first_known = -1;

  reg clk = 1'b0;
  reg rst_n;

  // Port widths follow the package, so the size comes from KRK_QUBITS
  wire [N_SEQUENCERS-1:0] trig_valid;
  wire [N_SEQUENCERS-1:0] trig_late;
  wire link_tx_valid;
  wire link_tx_sop;
  wire [LINK_W-1:0] link_tx_data;
  wire axil_awready;
  wire axil_wready;
  wire axil_bvalid;
  wire axil_arready;
  wire axil_rvalid;
  wire [REG_DATA_W-1:0] axil_rdata;
  wire axi_awvalid;
  wire axi_wvalid;
  wire axi_bready;
  wire [DMA_DATA_W-1:0] axi_wdata;
  wire [DMA_ADDR_W-1:0] axi_awaddr;
  wire irq;

  always #(ClockHalf * 1ps) clk = ~clk;

  // Tie every input to a known idle value
`ifdef KRK_GLS_FULL
  krk_qrs_top u_chip (
      .adc_valid_i    ({N_FEEDLINES{1'b0}}),
      .adc_overrange_i({N_FEEDLINES * N_LANES{1'b0}}),
      .adc_sample_i   ({N_FEEDLINES * N_LANES * SAMPLE_W{1'b0}}),
      .link_tx_valid_o(link_tx_valid),
      .link_tx_sop_o  (link_tx_sop),
      .link_tx_data_o (link_tx_data),
`else
  assign link_tx_valid = 1'b0;
  assign link_tx_sop = 1'b0;
  assign link_tx_data = {LINK_W{1'b0}};

  krk_qrs_drive_top u_chip (
`endif
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .sync_i            (1'b0),
      .link_rx_valid_i   (1'b0),
      .link_rx_sop_i     (1'b0),
      .link_rx_data_i    ({LINK_W{1'b0}}),
      .s_axil_awvalid_i  (1'b0),
      .s_axil_awready_o  (axil_awready),
      .s_axil_awaddr_i   ({REG_ADDR_W{1'b0}}),
      .s_axil_wvalid_i   (1'b0),
      .s_axil_wready_o   (axil_wready),
      .s_axil_wdata_i    ({REG_DATA_W{1'b0}}),
      .s_axil_wstrb_i    (4'b0),
      .s_axil_bvalid_o   (axil_bvalid),
      .s_axil_bready_i   (1'b1),
      .s_axil_bresp_o    (),
      .s_axil_arvalid_i  (1'b0),
      .s_axil_arready_o  (axil_arready),
      .s_axil_araddr_i   ({REG_ADDR_W{1'b0}}),
      .s_axil_rvalid_o   (axil_rvalid),
      .s_axil_rready_i   (1'b1),
      .s_axil_rdata_o    (axil_rdata),
      .s_axil_rresp_o    (),
      .m_axi_awvalid_o   (axi_awvalid),
      .m_axi_awready_i   (1'b0),
      .m_axi_awaddr_o    (axi_awaddr),
      .m_axi_awlen_o     (),
      .m_axi_awsize_o    (),
      .m_axi_awburst_o   (),
      .m_axi_wvalid_o    (axi_wvalid),
      .m_axi_wready_i    (1'b0),
      .m_axi_wdata_o     (axi_wdata),
      .m_axi_wstrb_o     (),
      .m_axi_wlast_o     (),
      .m_axi_bvalid_i    (1'b0),
      .m_axi_bready_o    (axi_bready),
      .m_axi_bresp_i     (2'b0),
      .trig_valid_o      (trig_valid),
      .trig_wave_o       (),
      .trig_amplitude_o  (),
      .trig_frame_phase_o(),
      .trig_fine_delay_o (),
      .trig_late_o       (trig_late),
      .irq_o             (irq)
  );

  // Find an X or Z bit
  function automatic bit unknown(input [127:0] value, input integer width);
    integer i;
    unknown = 1'b0;
    for (i = 0; i < width; i = i + 1) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) unknown = 1'b1;
    end
  endfunction

  // Count and print an unknown control output
  task automatic check(input [127:0] value, input integer width, input [8*24-1:0] name);
    if (unknown(value, width)) begin
      failures = failures + 1;
      if (failures <= 40 && width == 1) $display("FAIL cycle %0d after reset: %0s is %b", cycle, name, value[0]);
      else if (failures <= 40) $display("FAIL cycle %0d after reset: %0s is %b", cycle, name, value[N_SEQUENCERS-1:0]);
    end
  endtask

  function automatic bit controls_known();
    controls_known = !unknown(trig_valid, N_SEQUENCERS) && !unknown({link_tx_valid, link_tx_sop}, 2) &&
        !unknown({axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid}, 5) &&
        !unknown({axi_awvalid, axi_wvalid, axi_bready}, 3) && !unknown(irq, 1);
  endfunction

  task automatic check_controls();
    check(trig_valid, N_SEQUENCERS, "trig_valid_o");
    check(link_tx_valid, 1, "link_tx_valid_o");
    check(link_tx_sop, 1, "link_tx_sop_o");
    check(axil_awready, 1, "s_axil_awready_o");
    check(axil_wready, 1, "s_axil_wready_o");
    check(axil_bvalid, 1, "s_axil_bvalid_o");
    check(axil_arready, 1, "s_axil_arready_o");
    check(axil_rvalid, 1, "s_axil_rvalid_o");
    check(axi_awvalid, 1, "m_axi_awvalid_o");
    check(axi_wvalid, 1, "m_axi_wvalid_o");
    check(axi_bready, 1, "m_axi_bready_o");
    check(irq, 1, "irq_o");
  endtask

  // Sample the outputs in the middle of each cycle
  initial begin
    $display("%0s chip netlist at %0d qubits", ChipName, N_QUBITS);
    if ($value$plusargs("cycles=%d", cycles)) $display("run %0d cycles after reset", cycles);

    // Hold reset from time zero
    if ($value$plusargs("reset_cycles=%d", reset_cycles) && reset_cycles == 0)
      $display("run without a reset, which must fail");
    else $display("hold reset for %0d cycles from time zero", reset_cycles);
    rst_n = reset_cycles == 0;
    for (cycle = 0; cycle < reset_cycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (first_known < 0 && controls_known()) begin
        first_known = cycle;
        $display("control outputs known in reset cycle %0d", cycle);
      end
    end
    if (first_known < 0 && reset_cycles > 0) $display("control outputs still unknown at the end of reset");

    // Release the reset, then check every cycle
    rst_n = 1'b1;
    $display("reset released");
    for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls();
      if (cycle % 50 == 49) $display("cycle %0d after reset, %0d unknown control values", cycle + 1, failures);
    end

    // Report data outputs that stay unknown, which the check does not require
    if (unknown(axil_rdata, REG_DATA_W)) $display("note: s_axil_rdata_o is still unknown");
    if (unknown(link_tx_data, LINK_W)) $display("note: link_tx_data_o is still unknown");
    if (unknown(axi_wdata, DMA_DATA_W)) $display("note: m_axi_wdata_o is still unknown");
    if (unknown(axi_awaddr, DMA_ADDR_W)) $display("note: m_axi_awaddr_o is still unknown");
    if (unknown(trig_late, N_SEQUENCERS)) $display("note: trig_late_o is still unknown");
    if (failures == 0) $display("PASS every control output known for %0d cycles after reset", cycles);
    else $display("FAIL %0d unknown control values after reset", failures);
    $finish;
  end

endmodule
