// AXI4-Lite host interface

`include "krk_assert.svh"

module krk_host
  import krk_pkg::*;
  import krk_host_pkg::*;
#(
    parameter bit FULL_BUILD = 1'b1,
    parameter target_mask_t TARGET_PRESENT = '1,
    parameter int DROP_COUNT_W = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    input  logic [REG_DATA_W-1:0] s_axil_wdata_i,
    input  logic [           3:0] s_axil_wstrb_i,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    output logic [           1:0] s_axil_bresp_o,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr_i,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,
    output logic [REG_DATA_W-1:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,

    // Register bus to the units
    output reg_req_t [N_TARGETS-1:0] reg_req_o,
    input  reg_rsp_t [N_TARGETS-1:0] reg_rsp_i,

    // Global register sources
    input  timestamp_t                       now_i,
    input  logic          [N_IRQ_CAUSES-1:0] irq_set_i,
    input  logic          [N_SEQUENCERS-1:0] seq_done_i,
    input  logic          [N_SEQUENCERS-1:0] seq_halt_i,
    input  logic                             record_valid_i,
    input  error_record_t                    record_i,
    input  logic          [DROP_COUNT_W-1:0] record_drop_i,
    output logic          [N_SEQUENCERS-1:0] start_o,
    output logic                             irq_o
);

  localparam logic [3:0] FullStrobe = 4'hF;

  // Address hit of one window
  function automatic logic in_window(logic [REG_ADDR_W-1:0] addr, int base, int size);
    return int'(addr) >= base && int'(addr) < base + size;
  endfunction

  function automatic bit power_of_two(int value);
    return value > 0 && (value & (value - 1)) == 0;
  endfunction

  // Unit index within a per-unit window, whose stride is a power of two
  function automatic int unit_index(logic [REG_ADDR_W-1:0] addr, int base, int stride);
    return (int'(addr) - base) >> $clog2(stride);
  endfunction

  // Address in the window of a unit that the format names and the build lacks
  function automatic logic in_absent_unit(logic [REG_ADDR_W-1:0] addr, int base, int stride,
                                          int count);
    return in_window(addr, base, FORMAT_UNITS * stride) && unit_index(addr, base, stride) >= count;
  endfunction

  // Window decode of one address
  function automatic target_mask_t decode_targets(logic [REG_ADDR_W-1:0] addr);
    target_mask_t hit;
    hit = '0;
    hit[TGT_TIMEBASE] = in_window(addr, int'(WIN_TIMEBASE), PAGE_SIZE);
    for (int f = 0; f < N_FEEDLINES; f++) begin
      hit[TGT_INGRESS+f] = in_window(addr, int'(WIN_INGRESS) + f * INGRESS_STRIDE, INGRESS_STRIDE);
    end
    hit[TGT_NCO] = in_window(addr, int'(WIN_NCO), N_CHANNELS * NCO_STRIDE);
    hit[TGT_READOUT] = in_window(addr, int'(WIN_READOUT), N_CHANNELS * READOUT_STRIDE);
    hit[TGT_ROUTER] = in_window(addr, int'(WIN_ROUTER), PAGE_SIZE);
    hit[TGT_LINK] = in_window(addr, int'(WIN_LINK), PAGE_SIZE);
    hit[TGT_DMA] = in_window(addr, int'(WIN_DMA), PAGE_SIZE);
    hit[TGT_CAPTURE] = in_window(addr, int'(WIN_CAPTURE), PAGE_SIZE);
    for (int s = 0; s < N_SEQUENCERS; s++) begin
      hit[TGT_SEQUENCER+s] =
          in_window(addr, int'(WIN_SEQUENCER) + s * SEQUENCER_STRIDE, SEQUENCER_STRIDE);
      hit[TGT_IMEM+s] = in_window(addr, int'(WIN_IMEM) + s * IMEM_STRIDE, IMEM_STRIDE);
    end
    hit[TGT_WEIGHTS] = in_window(addr, int'(WIN_WEIGHTS), N_CHANNELS * WEIGHTS_STRIDE);
    hit[TGT_CAPTURE_DATA] = in_window(addr, int'(WIN_CAPTURE_DATA), CAPTURE_DATA_SIZE);
    return hit;
  endfunction

  // Absent channels and sequencers of a present window, answered by the host
  function automatic logic decode_absent(logic [REG_ADDR_W-1:0] addr);
    logic absent;
    absent = 1'b0;
    if (TARGET_PRESENT[TGT_NCO]) begin
      absent |= in_absent_unit(addr, int'(WIN_NCO), NCO_STRIDE, N_CHANNELS);
    end
    if (TARGET_PRESENT[TGT_READOUT]) begin
      absent |= in_absent_unit(addr, int'(WIN_READOUT), READOUT_STRIDE, N_CHANNELS);
    end
    if (TARGET_PRESENT[TGT_WEIGHTS]) begin
      absent |= in_absent_unit(addr, int'(WIN_WEIGHTS), WEIGHTS_STRIDE, N_CHANNELS);
    end
    if (TARGET_PRESENT[TGT_SEQUENCER]) begin
      absent |= in_absent_unit(addr, int'(WIN_SEQUENCER), SEQUENCER_STRIDE, N_SEQUENCERS);
    end
    if (TARGET_PRESENT[TGT_IMEM]) begin
      absent |= in_absent_unit(addr, int'(WIN_IMEM), IMEM_STRIDE, N_SEQUENCERS);
    end
    return absent;
  endfunction

  // Check the unit counts and strides that the decode relies on
  localparam int DecodeStrides[5] = '{
      NCO_STRIDE,
      READOUT_STRIDE,
      WEIGHTS_STRIDE,
      SEQUENCER_STRIDE,
      IMEM_STRIDE
  };

  `KRK_ASSERT_INIT(units_fit_format, N_CHANNELS <= FORMAT_UNITS && N_SEQUENCERS <= FORMAT_UNITS)

  for (genvar w = 0; w < $size(DecodeStrides); w++) begin : g_stride_check
    `KRK_ASSERT_INIT(stride_power_of_two, power_of_two(DecodeStrides[w]))
  end

  // Write channel holding registers
  logic aw_full_q;
  logic aw_full_d;
  logic aw_ready_q;
  logic [REG_ADDR_W-1:0] aw_addr_q;
  logic w_full_q;
  logic w_full_d;
  logic w_ready_q;
  logic [REG_DATA_W-1:0] w_data_q;
  logic w_strobe_full_q;
  logic write_issued_q;
  logic write_issued_d;

  // Read channel holding registers
  logic ar_full_q;
  logic ar_full_d;
  logic ar_ready_q;
  logic [REG_ADDR_W-1:0] ar_addr_q;
  logic read_issued_q;
  logic read_issued_d;

  // Register bus command
  logic busy_q;
  logic busy_d;
  logic cmd_write_q;
  logic [REG_ADDR_W-1:0] cmd_addr_q;
  logic [REG_DATA_W-1:0] cmd_wdata_q;
  target_mask_t select_q;
  target_mask_t select_d;
  target_mask_t req_valid_q;
  target_mask_t req_valid_d;
  logic global_select_q;
  logic global_select_d;
  logic global_req_valid_q;
  logic global_req_valid_d;
  logic local_q;
  logic local_d;
  bus_resp_e local_resp_q;
  bus_resp_e local_resp_d;

  // Responses
  logic b_valid_q;
  logic b_valid_d;
  bus_resp_e b_resp_q;
  logic r_valid_q;
  logic r_valid_d;
  bus_resp_e r_resp_q;
  logic [REG_DATA_W-1:0] r_data_q;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_done;
  logic r_done;
  logic write_pending;
  logic read_pending;
  logic issue_write;
  logic issue_read;
  logic issue;
  logic [REG_ADDR_W-1:0] issue_addr;
  target_mask_t issue_hit;
  logic issue_global;
  logic issue_misaligned;
  logic issue_strobe_bad;
  logic issue_slverr;
  logic issue_absent;
  logic issue_decerr;
  logic complete;

  reg_req_t global_req;
  reg_rsp_t global_rsp;
  reg_rsp_t unit_rsp;

  // Channel handshakes
  assign aw_take = s_axil_awvalid_i && aw_ready_q;
  assign w_take = s_axil_wvalid_i && w_ready_q;
  assign ar_take = s_axil_arvalid_i && ar_ready_q;
  assign b_done = b_valid_q && s_axil_bready_i;
  assign r_done = r_valid_q && s_axil_rready_i;

  // Hold each write and read until its response is taken
  assign aw_full_d = aw_take || (aw_full_q && !b_done);
  assign w_full_d = w_take || (w_full_q && !b_done);
  assign ar_full_d = ar_take || (ar_full_q && !r_done);

  // Pick the next access, a write ahead of a read
  assign write_pending = aw_full_q && w_full_q && !write_issued_q;
  assign read_pending = ar_full_q && !read_issued_q;
  assign issue_write = !busy_q && write_pending;
  assign issue_read = !busy_q && !write_pending && read_pending;
  assign issue = issue_write || issue_read;
  assign issue_addr = issue_write ? aw_addr_q : ar_addr_q;

  // Decode the window and the local errors
  assign issue_hit = decode_targets(issue_addr) & TARGET_PRESENT;
  assign issue_global = in_window(issue_addr, int'(WIN_GLOBAL), PAGE_SIZE);
  assign issue_misaligned = issue_addr[1:0] != 2'b00;
  assign issue_strobe_bad = issue_write && !w_strobe_full_q;
  assign issue_slverr = issue_misaligned || issue_strobe_bad;
  assign issue_absent = !issue_slverr && decode_absent(issue_addr);
  assign issue_decerr = !issue_slverr && !issue_absent && !issue_global && issue_hit == '0;

  // Answer an error or an absent unit locally, and send the rest to the unit
  always_comb begin
    select_d = select_q;
    global_select_d = global_select_q;
    local_d = local_q;
    local_resp_d = local_resp_q;
    req_valid_d = '0;
    global_req_valid_d = 1'b0;
    if (issue) begin
      local_d = issue_slverr || issue_absent || issue_decerr;
      local_resp_d = issue_slverr ? RESP_SLVERR : issue_absent ? RESP_OKAY : RESP_DECERR;
      select_d = local_d ? '0 : issue_hit;
      global_select_d = !local_d && issue_global;
      req_valid_d = select_d;
      global_req_valid_d = global_select_d;
    end
  end

  // Select the answer of the addressed unit
  always_comb begin
    logic [1:0] resp_bits;
    resp_bits = '0;
    unit_rsp  = '0;
    for (int t = 0; t < N_TARGETS; t++) begin
      if (select_q[t]) begin
        unit_rsp.ack = unit_rsp.ack | reg_rsp_i[t].ack;
        resp_bits = resp_bits | reg_rsp_i[t].resp;
        unit_rsp.rdata = unit_rsp.rdata | reg_rsp_i[t].rdata;
      end
    end
    if (global_select_q) begin
      unit_rsp.ack = unit_rsp.ack | global_rsp.ack;
      resp_bits = resp_bits | global_rsp.resp;
      unit_rsp.rdata = unit_rsp.rdata | global_rsp.rdata;
    end
    unit_rsp.resp = bus_resp_e'(resp_bits);
  end

  // Finish the access one cycle after a local answer or on the unit's ack
  assign complete = busy_q && (local_q || unit_rsp.ack);
  assign busy_d = issue || (busy_q && !complete);
  assign write_issued_d = issue_write || (write_issued_q && !b_done);
  assign read_issued_d = issue_read || (read_issued_q && !r_done);
  assign b_valid_d = (complete && cmd_write_q) || (b_valid_q && !s_axil_bready_i);
  assign r_valid_d = (complete && !cmd_write_q) || (r_valid_q && !s_axil_rready_i);

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      w_full_q <= 1'b0;
      ar_full_q <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      ar_ready_q <= 1'b0;
      write_issued_q <= 1'b0;
      read_issued_q <= 1'b0;
      busy_q <= 1'b0;
      select_q <= '0;
      global_select_q <= 1'b0;
      req_valid_q <= '0;
      global_req_valid_q <= 1'b0;
      local_q <= 1'b0;
      local_resp_q <= RESP_OKAY;
      b_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      aw_full_q <= aw_full_d;
      w_full_q <= w_full_d;
      ar_full_q <= ar_full_d;
      aw_ready_q <= !aw_full_d;
      w_ready_q <= !w_full_d;
      ar_ready_q <= !ar_full_d;
      write_issued_q <= write_issued_d;
      read_issued_q <= read_issued_d;
      busy_q <= busy_d;
      select_q <= select_d;
      global_select_q <= global_select_d;
      req_valid_q <= req_valid_d;
      global_req_valid_q <= global_req_valid_d;
      local_q <= local_d;
      local_resp_q <= local_resp_d;
      b_valid_q <= b_valid_d;
      r_valid_q <= r_valid_d;
    end
  end

  // Captured addresses, data and responses
  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr_i;
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata_i;
      w_strobe_full_q <= s_axil_wstrb_i == FullStrobe;
    end
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr_i;
    end
    if (issue) begin
      cmd_write_q <= issue_write;
      cmd_addr_q  <= issue_addr;
      cmd_wdata_q <= w_data_q;
    end
    if (complete && cmd_write_q) begin
      b_resp_q <= local_q ? local_resp_q : unit_rsp.resp;
    end
    if (complete && !cmd_write_q) begin
      r_resp_q <= local_q ? local_resp_q : unit_rsp.resp;
      r_data_q <= local_q ? '0 : unit_rsp.rdata;
    end
  end

  // Drive the register bus
  always_comb begin
    for (int t = 0; t < N_TARGETS; t++) begin
      reg_req_o[t].valid = req_valid_q[t];
      reg_req_o[t].write = cmd_write_q;
      reg_req_o[t].addr  = cmd_addr_q;
      reg_req_o[t].wdata = cmd_wdata_q;
    end
    global_req.valid = global_req_valid_q;
    global_req.write = cmd_write_q;
    global_req.addr  = cmd_addr_q;
    global_req.wdata = cmd_wdata_q;
  end

  // Global registers
  krk_global_regs #(
      .FULL_BUILD  (FULL_BUILD),
      .DROP_COUNT_W(DROP_COUNT_W)
  ) u_global_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_req_i     (global_req),
      .reg_rsp_o     (global_rsp),
      .now_i         (now_i),
      .irq_set_i     (irq_set_i),
      .seq_done_i    (seq_done_i),
      .seq_halt_i    (seq_halt_i),
      .record_valid_i(record_valid_i),
      .record_i      (record_i),
      .record_drop_i (record_drop_i),
      .start_o       (start_o),
      .irq_o         (irq_o)
  );

  assign s_axil_awready_o = aw_ready_q;
  assign s_axil_wready_o  = w_ready_q;
  assign s_axil_bvalid_o  = b_valid_q;
  assign s_axil_bresp_o   = b_resp_q;
  assign s_axil_arready_o = ar_ready_q;
  assign s_axil_rvalid_o  = r_valid_q;
  assign s_axil_rresp_o   = r_resp_q;
  assign s_axil_rdata_o   = r_data_q;

  // Handshake and bus checks
  logic [N_TARGETS:0] all_req_valid;
  logic [N_TARGETS-1:0] rsp_ack;
  logic b_stalled;
  logic r_stalled;

  always_comb begin
    for (int t = 0; t < N_TARGETS; t++) begin
      rsp_ack[t] = reg_rsp_i[t].ack;
    end
  end

  assign all_req_valid = {global_req_valid_q, req_valid_q};
  assign b_stalled = b_valid_q && !s_axil_bready_i;
  assign r_stalled = r_valid_q && !s_axil_rready_i;

  `KRK_ASSERT(one_request_at_a_time, $onehot0(all_req_valid), clk_i, rst_ni)
  `KRK_ASSERT(request_only_when_busy, all_req_valid != '0 |-> busy_q, clk_i, rst_ni)
  `KRK_ASSERT(ack_only_from_selected, (rsp_ack & ~select_q) == '0, clk_i, rst_ni)
  `KRK_ASSERT(ack_not_with_request, all_req_valid != '0 |-> !unit_rsp.ack, clk_i, rst_ni)
  `KRK_ASSERT(ack_only_when_busy, unit_rsp.ack |-> busy_q && !local_q, clk_i, rst_ni)
  `KRK_ASSERT(absent_unit_not_requested,
              issue && issue_absent |=> local_q && local_resp_q == RESP_OKAY && all_req_valid == '0,
              clk_i, rst_ni)
  `KRK_ASSERT(absent_not_decoded, issue_absent |-> issue_hit == '0 && !issue_global, clk_i, rst_ni)
  `KRK_ASSERT(local_read_zero, complete && local_q && !cmd_write_q |=> r_data_q == '0, clk_i,
              rst_ni)
  `KRK_ASSERT(aw_ready_when_empty, aw_ready_q |-> !aw_full_q, clk_i, rst_ni)
  `KRK_ASSERT(w_ready_when_empty, w_ready_q |-> !w_full_q, clk_i, rst_ni)
  `KRK_ASSERT(ar_ready_when_empty, ar_ready_q |-> !ar_full_q, clk_i, rst_ni)
  `KRK_ASSERT(b_held, b_stalled |=> b_valid_q && $stable(b_resp_q), clk_i, rst_ni)
  `KRK_ASSERT(r_held, r_stalled |=> r_valid_q && $stable(r_resp_q) && $stable(r_data_q), clk_i,
              rst_ni)
  `KRK_ASSERT(b_after_write, b_valid_q |-> aw_full_q && w_full_q && write_issued_q, clk_i, rst_ni)
  `KRK_ASSERT(r_after_read, r_valid_q |-> ar_full_q && read_issued_q, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(outputs_known, {s_axil_awready_o, s_axil_wready_o, s_axil_bvalid_o,
                                    s_axil_arready_o, s_axil_rvalid_o}, clk_i, rst_ni)
  `KRK_ASSERT(b_resp_known, s_axil_bvalid_o |-> !$isunknown(s_axil_bresp_o), clk_i, rst_ni)
  `KRK_ASSERT(r_data_known, s_axil_rvalid_o |-> !$isunknown({s_axil_rresp_o, s_axil_rdata_o}),
              clk_i, rst_ni)
  `KRK_COVER(write_meets_read, write_pending && read_pending && !busy_q, clk_i, rst_ni)
  `KRK_COVER(absent_unit_write, issue_write && issue_absent, clk_i, rst_ni)
  `KRK_COVER(absent_unit_read, issue_read && issue_absent, clk_i, rst_ni)

endmodule
