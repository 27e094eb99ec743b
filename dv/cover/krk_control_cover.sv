// Chip control cover points

`include "krk_assert.svh"

module krk_control_cover
  import krk_pkg::*;
#(
    parameter int N_SOURCES = 1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input error_event_t [   N_SOURCES-1:0] error_events,
    input logic                            s_axil_awvalid_i,
    input logic                            s_axil_arvalid_i,
    input logic                            link_tx_soft_reset,
    input logic                            link_tx_valid_o,
    input logic                            link_rx_soft_reset,
    input logic                            link_rx_enable,
    input logic                            link_rx_valid_i,
    input logic                            link_rx_sop_i,
    input logic                            m_axi_awvalid_o,
    input logic                            m_axi_wvalid_o,
    input result_t                         record_local      [N_CHANNELS],
    input result_t                         record_remote     [N_CHANNELS],
    input logic         [N_SEQUENCERS-1:0] trig_valid_o,
    input logic         [N_SEQUENCERS-1:0] trig_late_o,
    input logic         [N_SEQUENCERS-1:0] start
);

  localparam logic [31:0] Marker = 32'h5a5a_c3c3;

  // Note traffic in the cycle before the chip reset. The note is a 32-bit
  // marker rather than one flop, because every flop starts from random state
  // and a single bit would fake a hit on the first edge.
  logic [31:0] traffic_q;

  always_ff @(posedge clk_i) begin
    traffic_q <= rst_ni && (m_axi_awvalid_o || m_axi_wvalid_o || link_rx_valid_i || |trig_valid_o) ?
        Marker : '0;
  end

  // Flag the first cycle out of reset
  logic first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else begin
      first_q <= 1'b0;
    end
  end

  logic host_access;
  assign host_access = s_axil_awvalid_i || s_axil_arvalid_i;

  `KRK_COVER(chip_reset_in_traffic, !rst_ni && traffic_q == Marker, clk_i, 1'b1)
  `KRK_COVER(chip_reset_access_after, first_q && host_access, clk_i, rst_ni)

  // Collect the causes raised this cycle
  logic [255:0] cause_seen;

  always_comb begin
    cause_seen = '0;
    for (int s = 0; s < N_SOURCES; s++) begin
      if (error_events[s].valid) begin
        cause_seen[error_events[s].cause] = 1'b1;
      end
    end
  end

  `KRK_COVER(error_illegal_opcode, cause_seen[ERR_ILLEGAL_OPCODE], clk_i, rst_ni)
  `KRK_COVER(error_imem_parity, cause_seen[ERR_IMEM_PARITY], clk_i, rst_ni)
  `KRK_COVER(error_pc_range, cause_seen[ERR_PC_RANGE], clk_i, rst_ni)
  `KRK_COVER(error_timeline, cause_seen[ERR_TIMELINE], clk_i, rst_ni)
  `KRK_COVER(error_not_owner, cause_seen[ERR_NOT_OWNER], clk_i, rst_ni)
  `KRK_COVER(error_acquire_illegal, cause_seen[ERR_ACQUIRE_ILLEGAL], clk_i, rst_ni)
  `KRK_COVER(error_late_event, cause_seen[ERR_LATE_EVENT], clk_i, rst_ni)
  `KRK_COVER(error_chain_end, cause_seen[ERR_CHAIN_END], clk_i, rst_ni)
  `KRK_COVER(error_frozen_lane, cause_seen[ERR_FROZEN_LANE], clk_i, rst_ni)
  `KRK_COVER(error_sync_alarm, cause_seen[ERR_SYNC_ALARM], clk_i, rst_ni)
  `KRK_COVER(error_sync_missing, cause_seen[ERR_SYNC_MISSING], clk_i, rst_ni)
  `KRK_COVER(error_barrier_broken, cause_seen[ERR_BARRIER_BROKEN], clk_i, rst_ni)
  `KRK_COVER(error_barrier_timeout, cause_seen[ERR_BARRIER_TIMEOUT], clk_i, rst_ni)
  `KRK_COVER(error_link_crc, cause_seen[ERR_LINK_CRC], clk_i, rst_ni)
  `KRK_COVER(error_link_framing, cause_seen[ERR_LINK_FRAMING], clk_i, rst_ni)
  `KRK_COVER(error_link_gap, cause_seen[ERR_LINK_GAP], clk_i, rst_ni)
  `KRK_COVER(error_link_tx_drop, cause_seen[ERR_LINK_TX_DROP], clk_i, rst_ni)
  `KRK_COVER(error_acquire_refused, cause_seen[ERR_ACQUIRE_REFUSED], clk_i, rst_ni)
  `KRK_COVER(error_acquire_retired, cause_seen[ERR_ACQUIRE_RETIRED], clk_i, rst_ni)

  // Delay the software resets by one cycle
  logic tx_reset_q;
  logic rx_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_reset_q <= 1'b0;
      rx_reset_q <= 1'b0;
    end else begin
      tx_reset_q <= link_tx_soft_reset;
      rx_reset_q <= link_rx_soft_reset;
    end
  end

  `KRK_COVER(tx_reset_in_packet, link_tx_soft_reset && !tx_reset_q && link_tx_valid_o, clk_i,
             rst_ni)
  `KRK_COVER(rx_reset_in_packet,
             link_rx_soft_reset && !rx_reset_q && link_rx_valid_i && link_rx_enable, clk_i, rst_ni)
  `KRK_COVER(
      rx_reset_header_after,
      rx_reset_q && !link_rx_soft_reset && link_rx_enable && link_rx_valid_i && link_rx_sop_i,
      clk_i, rst_ni)

  // Gather the flags of local and remote results
  result_flags_t local_flags;
  logic [3:0] local_states;
  logic remote_seen;

  always_comb begin
    local_flags  = '0;
    local_states = '0;
    remote_seen  = 1'b0;
    for (int c = 0; c < N_CHANNELS; c++) begin
      if (record_local[c].valid) begin
        local_flags  = local_flags | record_local[c].flags;
        local_states = local_states | (4'(1) << record_local[c].state);
      end
      remote_seen = remote_seen || (record_remote[c].valid && record_remote[c].flags.remote);
    end
  end

  `KRK_COVER(result_state_1, local_states[1], clk_i, rst_ni)
  `KRK_COVER(result_state_2, local_states[2], clk_i, rst_ni)
  `KRK_COVER(result_erasure, local_flags.erasure, clk_i, rst_ni)
  `KRK_COVER(result_taint, local_flags.taint, clk_i, rst_ni)
  `KRK_COVER(result_invalid, local_flags.invalid, clk_i, rst_ni)
  `KRK_COVER(result_sync, local_flags.sync, clk_i, rst_ni)
  `KRK_COVER(result_late, local_flags.late, clk_i, rst_ni)
  `KRK_COVER(result_remote, remote_seen, clk_i, rst_ni)
  `KRK_COVER(trigger_fired_late, |(trig_valid_o & trig_late_o), clk_i, rst_ni)

  // Only a chip of more than sixteen qubits has the upper units and the
  // third feedline
  if (N_SEQUENCERS > 16) begin : g_upper
    localparam logic [N_SEQUENCERS-1:0] UpperSequencers = ~N_SEQUENCERS'(16'hffff);
    localparam logic [FORMAT_MASK_W-1:0] UpperMask = ~FORMAT_MASK_W'(16'hffff);

    // Sort the records of the upper instances and wide masks
    logic upper_sequencer;
    logic upper_queue;
    logic upper_channel;
    logic third_feedline;
    logic barrier_upper_mask;
    logic tx_drop_upper_mask;
    logic upper_local;
    logic upper_remote;

    always_comb begin
      upper_sequencer = 1'b0;
      upper_queue = 1'b0;
      upper_channel = 1'b0;
      third_feedline = 1'b0;
      barrier_upper_mask = 1'b0;
      tx_drop_upper_mask = 1'b0;
      for (int s = 0; s < N_SOURCES; s++) begin
        if (error_events[s].valid) begin
          unique case (error_events[s].source.unit)
            SRC_SEQUENCER: upper_sequencer |= error_events[s].source.index >= 5'd16;
            SRC_TRIGGER_QUEUE, SRC_ACQUIRE_QUEUE: upper_queue |= error_events[s].source.index >= 5'd16;
            SRC_INTEGRATOR: upper_channel |= error_events[s].source.index >= 5'd16;
            SRC_INGRESS: third_feedline |= error_events[s].source.index == 5'd2;
            SRC_BARRIER: barrier_upper_mask |= (error_events[s].detail[31:0] & UpperMask) != '0;
            SRC_LINK_TX: tx_drop_upper_mask |= (error_events[s].detail[31:0] & UpperMask) != '0;
            default: ;
          endcase
        end
      end

      upper_local  = 1'b0;
      upper_remote = 1'b0;
      for (int c = 16; c < N_CHANNELS; c++) begin
        upper_local  = upper_local || record_local[c].valid;
        upper_remote = upper_remote || (record_remote[c].valid && record_remote[c].flags.remote);
      end
    end

    `KRK_COVER(upper_sequencer_started, (start & UpperSequencers) != '0, clk_i, rst_ni)
    `KRK_COVER(upper_trigger_fired, (trig_valid_o & UpperSequencers) != '0, clk_i, rst_ni)
    `KRK_COVER(upper_result_local, upper_local, clk_i, rst_ni)
    `KRK_COVER(upper_result_remote, upper_remote, clk_i, rst_ni)
    `KRK_COVER(error_upper_sequencer, upper_sequencer, clk_i, rst_ni)
    `KRK_COVER(error_upper_queue, upper_queue, clk_i, rst_ni)
    `KRK_COVER(error_upper_channel, upper_channel, clk_i, rst_ni)
    `KRK_COVER(error_third_feedline, third_feedline, clk_i, rst_ni)
    `KRK_COVER(error_barrier_upper_mask, barrier_upper_mask, clk_i, rst_ni)
    `KRK_COVER(error_tx_drop_upper_mask, tx_drop_upper_mask, clk_i, rst_ni)
  end

endmodule

bind krk_control krk_control_cover #(.N_SOURCES(NumErrorSources)) u_cover (.*);
