// Lookup-table decoder proof harness

module krk_decoder_formal
  import krk_pkg::*;
  import krk_decoder_pkg::*;
#(
    parameter  int NumChannels = 2,
    localparam int NumMembers  = 2 * NumChannels
) (
    input logic                                      clk_i,
    input logic [NumMembers*$bits(bus_result_t)-1:0] member_bits_i,
    input logic [       $bits(decoder_config_t)-1:0] config_bits_i,
    input logic                                      arm_valid_i,
    input logic [           $bits(decode_arm_t)-1:0] arm_bits_i,
    input logic [                       EPOCH_W-1:0] epoch_i,
    input logic                                      load_i,
    input logic                                      cancel_i,
    input logic                                      clear_reference_i,
    input logic [        $bits(table_request_t)-1:0] table_bits_i
);

  // Hold reset for the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  bus_result_t member[NumMembers];
  decoder_config_t config_set;
  decode_arm_t arm;
  table_request_t table_request;

  for (genvar m = 0; m < NumMembers; m++) begin : g_member
    assign member[m] = member_bits_i[m*$bits(bus_result_t)+:$bits(bus_result_t)];
  end

  assign config_set = config_bits_i;
  assign arm = arm_bits_i;
  assign table_request = table_bits_i;

  // Kept results as the router hands them to a parity unit. A load drops
  // every result kept before it, but the results on the bus in its cycle are
  // still tested, with the load counted.
  bus_result_t arrived_q[NumMembers];
  bus_result_t kept_q[NumMembers];
  bus_result_t last[NumMembers];

  always_comb begin
    for (int m = 0; m < NumMembers; m++) begin
      last[m] = arrived_q[m].valid ? arrived_q[m] : kept_q[m];
      if (load_i && last[m].loads != load_count_t'(LOAD_COUNT_MAX)) begin
        last[m].loads = last[m].loads + 1'b1;
      end
      if (load_i) begin
        last[m].valid = arrived_q[m].valid;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= '{default: '0};
      kept_q <= '{default: '0};
    end else begin
      for (int m = 0; m < NumMembers; m++) begin
        arrived_q[m] <= member[m];
        kept_q[m] <= arrived_q[m].valid ? arrived_q[m] : kept_q[m];
        if (load_i) begin
          kept_q[m] <= '0;
        end
      end
    end
  end

  logic table_ready;
  logic table_done;
  logic [REG_DATA_W-1:0] table_rdata;
  logic armed;
  logic busy;
  decoder_slot_t slot;
  decode_event_t decode;
  syndrome_t reference;

  krk_decoder #(
      .NumChannels(NumChannels)
  ) u_decoder (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .member_i         (member),
      .last_i           (last),
      .config_i         (config_set),
      .arm_valid_i      (arm_valid_i),
      .arm_i            (arm),
      .epoch_i          (epoch_i),
      .load_i           (load_i),
      .cancel_i         (cancel_i),
      .clear_reference_i(clear_reference_i),
      .table_i          (table_request),
      .table_ready_o    (table_ready),
      .table_done_o     (table_done),
      .table_rdata_o    (table_rdata),
      .armed_o          (armed),
      .busy_o           (busy),
      .slot_o           (slot),
      .decode_o         (decode),
      .reference_o      (reference)
  );

  krk_decoder_check #(
      .NumChannels(NumChannels)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .member_i         (member),
      .last_i           (last),
      .config_i         (config_set),
      .arm_valid_i      (arm_valid_i),
      .arm_i            (arm),
      .epoch_i          (epoch_i),
      .load_i           (load_i),
      .cancel_i         (cancel_i),
      .clear_reference_i(clear_reference_i),
      .table_i          (table_request),
      .table_ready_i    (table_ready),
      .table_done_i     (table_done),
      .table_rdata_i    (table_rdata),
      .armed_i          (armed),
      .slot_i           (slot),
      .decode_i         (decode),
      .reference_i      (reference)
  );

  logic unused_outputs;
  assign unused_outputs = busy;

  // ---------------------------------------------------------------------------
  // Inputs the specification guarantees
  // ---------------------------------------------------------------------------

  // A decoder at rest: nothing collected, decoded or due
  logic idle;
  assign idle = !u_check.collecting_q && !u_check.read_q && !u_check.select_q && !u_check.due_q;

  // Host table accesses, one at a time
  logic table_open_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      table_open_q <= 1'b0;
    end else if (table_request.valid && table_ready) begin
      table_open_q <= 1'b1;
    end else if (table_done) begin
      table_open_q <= 1'b0;
    end
  end

  // Set-up written only while unbound, so never beside an arm or a decode
  decoder_config_t config_q;

  always_ff @(posedge clk_i) begin
    config_q <= config_set;
  end

  logic sources_present;

  always_comb begin
    sources_present = 1'b1;
    for (int b = 0; b < SYNDROME_W; b++) begin
      if (config_set.sources[b].enable && 32'(config_set.sources[b].channel) >= NumChannels) begin
        sources_present = 1'b0;
      end
    end
  end

  logic states_known;

  always_comb begin
    states_known = 1'b1;
    for (int m = 0; m < NumMembers; m++) begin
      if (member[m].state == 2'd3) begin
        states_known = 1'b0;
      end
    end
  end

  // Enabled sources name channels that the chip has
  sources_in_range :
  assume property (@(posedge clk_i) sources_present);
  // A result is in state 0, 1 or 2
  member_states :
  assume property (@(posedge clk_i) states_known);
  config_static :
  assume property (@(posedge clk_i) !rst_n || config_set == config_q || (idle && !arm_valid_i));
  clear_while_unbound :
  assume property (@(posedge clk_i) !rst_n || !clear_reference_i || (idle && !arm_valid_i));
  table_while_unbound :
  assume property (@(posedge clk_i) !rst_n || !table_request.valid ||
      (idle && !arm_valid_i && !table_open_q));
  arm_while_bound :
  assume property (@(posedge clk_i) !rst_n || !arm_valid_i || !table_open_q);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  logic table_written_q;
  logic [1:0] slots_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      table_written_q <= 1'b0;
      slots_q <= '0;
    end else begin
      if (table_done && table_open_q) begin
        table_written_q <= 1'b1;
      end
      if (slot.valid && slots_q != 2'd3) begin
        slots_q <= slots_q + 1'b1;
      end
    end
  end

  cover_every_member :
  cover property (@(posedge clk_i) rst_n && slot.valid && u_check.wanted == '1);
  cover_syndrome_set :
  cover property (@(posedge clk_i) rst_n && slot.valid && decode.syndrome[SYNDROME_W-1] &&
      decode.syndrome[0]);
  cover_after_table_access :
  cover property (@(posedge clk_i) rst_n && slot.valid && table_written_q);
  cover_cancelled_late :
  cover property (@(posedge clk_i) rst_n && u_check.select_q && cancel_i);
  cover_second_slot :
  cover property (@(posedge clk_i) rst_n && slot.valid && slots_q == 2'd1);

endmodule
