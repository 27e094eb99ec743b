// Integrator weight memory and its access rotation

`include "krk_assert.svh"

module krk_integrator_weights
  import krk_pkg::*;
  import krk_integrator_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    output logic     [N_CONTEXTS-1:0]                  stream_slot_o,
    output logic     [N_CONTEXTS-1:0]                  first_slot_o,
    input  logic     [N_CONTEXTS-1:0]                  stream_read_i,
    input  logic     [N_CONTEXTS-1:0][WORD_ADDR_W-1:0] stream_addr_i,
    input  logic     [N_CONTEXTS-1:0]                  first_read_i,
    input  logic     [N_CONTEXTS-1:0][WORD_ADDR_W-1:0] first_addr_i,
    output logic     [    WORD_W-1:0]                  rdata_o,
    output logic     [N_CONTEXTS-1:0]                  stream_return_o,
    output logic     [N_CONTEXTS-1:0]                  first_return_o,
    input  reg_req_t                                   host_req_i,
    output reg_rsp_t                                   host_rsp_o
);

  localparam int WeightBits = 2 * WEIGHT_W;
  localparam int SlotW = 2;

  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_READ,
    HOST_MERGE,
    HOST_WRITE
  } host_state_e;

  logic [SlotW-1:0] slot_q;
  host_state_e host_state_q;
  host_state_e host_state_d;
  logic host_write_q;
  logic [WEIGHT_ADDR_W-1:0] host_index_q;
  logic [WeightBits-1:0] host_wdata_q;
  logic [WORD_W-1:0] host_word_q;
  logic [WORD_W-1:0] host_word_d;
  reg_rsp_t host_rsp_q;
  reg_rsp_t host_rsp_d;
  logic [N_CONTEXTS-1:0] stream_return_q;
  logic [N_CONTEXTS-1:0] first_return_q;
  logic [N_CONTEXTS-1:0] stream_issue;
  logic [N_CONTEXTS-1:0] first_issue;
  logic host_slot;
  logic host_access;
  logic [LANE_W-1:0] host_lane;
  logic [WORD_ADDR_W-1:0] host_word_addr;
  logic ram_en;
  logic ram_we;
  logic [WORD_ADDR_W-1:0] ram_addr;

  // Rotate the four access slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  for (genvar c = 0; c < N_CONTEXTS; c++) begin : g_slots
    assign stream_slot_o[c] = slot_q == SlotW'(c);
    assign first_slot_o[c]  = slot_q == SlotW'(N_CONTEXTS + c);
    assign stream_issue[c]  = stream_read_i[c] && stream_slot_o[c];
    assign first_issue[c]   = first_read_i[c] && first_slot_o[c];
  end

  // Give the host the first-word slots that no context claims
  assign host_slot = (first_slot_o[0] && !first_read_i[0]) || (first_slot_o[1] && !first_read_i[1]);
  assign host_access = host_slot && (host_state_q == HOST_READ || host_state_q == HOST_WRITE);
  assign host_lane = host_index_q[LANE_W-1:0];
  assign host_word_addr = host_index_q[WEIGHT_ADDR_W-1:LANE_W];

  // Select the access of this cycle
  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = host_word_addr;
    for (int c = 0; c < N_CONTEXTS; c++) begin
      if (stream_issue[c]) begin
        ram_en   = 1'b1;
        ram_addr = stream_addr_i[c];
      end
      if (first_issue[c]) begin
        ram_en   = 1'b1;
        ram_addr = first_addr_i[c];
      end
    end
    if (host_access) begin
      ram_en = 1'b1;
      ram_we = host_state_q == HOST_WRITE;
    end
  end

  krk_ram_sp #(
      .DEPTH(WEIGHT_WORD_DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(host_word_q),
      .rdata_o(rdata_o)
  );

  // Mark read data for its requester
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_return_q <= '0;
      first_return_q  <= '0;
    end else begin
      stream_return_q <= stream_issue;
      first_return_q  <= first_issue;
    end
  end

  assign stream_return_o = stream_return_q;
  assign first_return_o  = first_return_q;

  // Step the host access: read, merge, then write back the whole word
  always_comb begin
    host_state_d = host_state_q;
    host_word_d = host_word_q;
    host_rsp_d = '0;
    host_rsp_d.resp = RESP_OKAY;
    unique case (host_state_q)
      HOST_IDLE: begin
        if (host_req_i.valid) begin
          host_state_d = HOST_READ;
        end
      end
      HOST_READ: begin
        if (host_access) begin
          host_state_d = HOST_MERGE;
        end
      end
      HOST_MERGE: begin
        if (host_write_q) begin
          host_word_d = rdata_o;
          host_word_d[host_lane*WeightBits+:WeightBits] = host_wdata_q;
          host_state_d = HOST_WRITE;
        end else begin
          host_rsp_d.ack = 1'b1;
          host_rsp_d.rdata = rdata_o[host_lane*WeightBits+:WeightBits];
          host_state_d = HOST_IDLE;
        end
      end
      HOST_WRITE: begin
        if (host_access) begin
          host_rsp_d.ack = 1'b1;
          host_state_d   = HOST_IDLE;
        end
      end
      default: host_state_d = HOST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_state_q <= HOST_IDLE;
      host_rsp_q   <= '0;
    end else begin
      host_state_q <= host_state_d;
      host_rsp_q   <= host_rsp_d;
    end
  end

  // Hold the request and the merged word
  always_ff @(posedge clk_i) begin
    if (host_state_q == HOST_IDLE && host_req_i.valid) begin
      host_write_q <= host_req_i.write;
      host_index_q <= host_req_i.addr[LANE_W+:WEIGHT_ADDR_W];
      host_wdata_q <= host_req_i.wdata;
    end
    host_word_q <= host_word_d;
  end

  assign host_rsp_o = host_rsp_q;

  // Access rules
  `KRK_ASSERT(host_one_at_a_time, host_req_i.valid |-> host_state_q == HOST_IDLE, clk_i, rst_ni)
  `KRK_ASSERT(host_ack_pulse, host_rsp_q.ack |=> !host_rsp_q.ack, clk_i, rst_ni)
  `KRK_ASSERT(stream_in_slot, (stream_read_i & ~stream_slot_o) == '0, clk_i, rst_ni)
  `KRK_ASSERT(first_in_slot, (first_read_i & ~first_slot_o) == '0, clk_i, rst_ni)
  `KRK_ASSERT(one_ram_user, $countones({stream_issue, first_issue, host_access}) <= 1, clk_i,
              rst_ni)
  `KRK_ASSERT_KNOWN(host_valid_known, host_req_i.valid, clk_i, rst_ni)
  `KRK_COVER(host_write_waits_for_slot, host_state_q == HOST_WRITE && !host_access, clk_i, rst_ni)

endmodule
