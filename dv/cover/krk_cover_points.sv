// Test plan cover points

`include "krk_assert.svh"

// Cycles after a software reset bit clears
module krk_cover_release #(
    parameter int Cycles = 16
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic reset_i,
    output logic first_o,
    output logic follow_o
);

  logic reset_q;
  logic [$clog2(Cycles+1)-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_q <= 1'b0;
      count_q <= '0;
    end else begin
      reset_q <= reset_i;
      if (reset_q && !reset_i) begin
        count_q <= $bits(count_q)'(Cycles - 1);
      end else if (count_q != '0 && !reset_i) begin
        count_q <= count_q - 1'b1;
      end else begin
        count_q <= '0;
      end
    end
  end

  assign first_o  = reset_q && !reset_i;
  assign follow_o = first_o || count_q != '0;

endmodule

// Sequencer and link software resets
module krk_sequencer_cover
  import krk_pkg::*;
  import krk_event_queue_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          soft_reset,
    input seq_status_e   status,
    input queue_status_t tq_status_i,
    input queue_status_t aq_status_i,
    input reg_req_t      reg_req_i,
    input reg_req_t      imem_req_i
);

  logic first;
  logic follow;

  krk_cover_release u_release (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .reset_i (soft_reset),
      .first_o (first),
      .follow_o(follow)
  );

  // Count queued events and a running program as traffic
  logic soft_reset_q;
  logic busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_reset_q <= 1'b0;
    end else begin
      soft_reset_q <= soft_reset;
    end
  end

  assign busy = status inside {SEQ_RUNNING, SEQ_WAITING, SEQ_BARRIER} || tq_status_i.count != '0 ||
      aq_status_i.count != '0;

  `KRK_COVER(seq_reset_in_traffic, soft_reset && !soft_reset_q && busy, clk_i, rst_ni)
  `KRK_COVER(seq_reset_access_after, follow && (reg_req_i.valid || imem_req_i.valid), clk_i, rst_ni)

endmodule

module krk_link_regs_cover
  import krk_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     tx_soft_reset_o,
    input logic     rx_soft_reset_o,
    input reg_req_t reg_req_i
);

  logic tx_first;
  logic tx_follow;
  logic rx_first;
  logic rx_follow;

  krk_cover_release u_tx_release (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .reset_i (tx_soft_reset_o),
      .first_o (tx_first),
      .follow_o(tx_follow)
  );

  krk_cover_release u_rx_release (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .reset_i (rx_soft_reset_o),
      .first_o (rx_first),
      .follow_o(rx_follow)
  );

  `KRK_COVER(tx_reset_access_after, tx_follow && reg_req_i.valid, clk_i, rst_ni)
  `KRK_COVER(rx_reset_access_after, rx_follow && reg_req_i.valid, clk_i, rst_ni)

endmodule

// Error records, resets and result flags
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
    input logic         [N_SEQUENCERS-1:0] trig_late_o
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

endmodule

// Waits and barriers
module krk_seq_control_cover
  import krk_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         soft_reset_i,
    input logic         start_i,
    input logic         wait_active_q,
    input logic         wait_filled,
    input logic         wait_timeout,
    input slot_status_t wait_status,
    input cancel_t      aq_cancel_o,
    input logic         barrier_done,
    input logic         barrier_broken
);

  // Remember an acquire cancel since the start
  logic cancelled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancelled_q <= 1'b0;
    end else begin
      if (start_i || soft_reset_i) begin
        cancelled_q <= 1'b0;
      end else if (aq_cancel_o.valid) begin
        cancelled_q <= 1'b1;
      end
    end
  end

  logic timed_out;
  assign timed_out = wait_timeout && !wait_filled;

  `KRK_COVER(wait_filled_by_result, wait_active_q && wait_filled, clk_i, rst_ni)
  `KRK_COVER(wait_timeout_default, timed_out, clk_i, rst_ni)
  `KRK_COVER(wait_result_meets_timeout, wait_filled && wait_timeout, clk_i, rst_ni)
  `KRK_COVER(wait_timeout_link_gap, timed_out && wait_status.flags.link_gap, clk_i, rst_ni)
  `KRK_COVER(wait_timeout_after_cancel, timed_out && cancelled_q, clk_i, rst_ni)
  `KRK_COVER(barrier_released, barrier_done && !barrier_broken, clk_i, rst_ni)

endmodule

// Timed event queues
module krk_event_queue_cover
  import krk_pkg::*;
  import krk_event_queue_pkg::*;
#(
    parameter queue_kind_e KIND = QUEUE_TRIGGER
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       late_fire_i,
    input logic       flush_i,
    input logic       push_valid_i,
    input cancel_t    cancel_i,
    input trigger_t   trigger_o,
    input acq_event_t acq_event_o,
    input logic       acq_ready_i,
    input logic       slots_full,
    input logic       late_record,
    input logic       rearm_go,
    input logic       cancel_valid,
    input logic       cancel_found,
    input logic       cancel_hit_rearm,
    input logic       rearm_valid
);

  logic acquire;
  assign acquire = KIND == QUEUE_ACQUIRE;

  `KRK_COVER(queue_full, slots_full, clk_i, rst_ni)
  `KRK_COVER(queue_late_dropped, late_record && !late_fire_i, clk_i, rst_ni)
  `KRK_COVER(queue_late_fired, !acquire && trigger_o.valid && trigger_o.late, clk_i, rst_ni)
  `KRK_COVER(queue_acquire_late, acquire && acq_event_o.valid && acq_event_o.late, clk_i, rst_ni)
  `KRK_COVER(queue_rearm, rearm_go, clk_i, rst_ni)
  `KRK_COVER(queue_push_meets_rearm, push_valid_i && rearm_valid, clk_i, rst_ni)
  `KRK_COVER(queue_cancel_miss, cancel_valid && !cancel_found, clk_i, rst_ni)
  `KRK_COVER(queue_cancel_meets_fire, cancel_hit_rearm, clk_i, rst_ni)
  `KRK_COVER(queue_acquire_cancelled, acquire && cancel_found, clk_i, rst_ni)
  `KRK_COVER(queue_flush_meets_cancel, flush_i && cancel_i.valid, clk_i, rst_ni)
  `KRK_COVER(queue_acquire_held, acquire && acq_event_o.valid && !acq_ready_i, clk_i, rst_ni)

endmodule

// Timebase and sync
module krk_timebase_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic glitch,
    input logic align,
    input logic alarm,
    input logic realign,
    input logic missing,
    input logic load_now
);

  `KRK_COVER(sync_glitch, glitch, clk_i, rst_ni)
  `KRK_COVER(sync_align, align, clk_i, rst_ni)
  `KRK_COVER(sync_alarm_kept, alarm && !realign, clk_i, rst_ni)
  `KRK_COVER(sync_realign, realign, clk_i, rst_ni)
  `KRK_COVER(sync_missing, missing, clk_i, rst_ni)
  `KRK_COVER(load_now_meets_sync, load_now && (align || realign), clk_i, rst_ni)

endmodule

// Result DMA engine
module krk_dma_engine_cover #(
    parameter int MaxBurst = 16,
    parameter int BurstW = 5,
    parameter int OutstandingW = 3
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    soft_reset_i,
    input logic                    start_records,
    input logic [      BurstW-1:0] start_length,
    input logic [OutstandingW-1:0] outstanding_q,
    input logic                    drop,
    input logic                    error_q,
    input logic                    phase_q,
    input logic                    m_axi_bvalid_i,
    input logic                    m_axi_bready_o,
    input logic [             1:0] m_axi_bresp_i
);

  logic soft_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_reset_q <= 1'b0;
    end else begin
      soft_reset_q <= soft_reset_i;
    end
  end

  `KRK_COVER(dma_longest_burst, start_records && 32'(start_length) == MaxBurst, clk_i, rst_ni)
  `KRK_COVER(dma_second_lap, !phase_q, clk_i, rst_ni)
  `KRK_COVER(dma_ring_full_drop, drop && !error_q, clk_i, rst_ni)
  `KRK_COVER(dma_error_response, m_axi_bvalid_i && m_axi_bready_o && m_axi_bresp_i != 2'b00, clk_i,
             rst_ni)
  `KRK_COVER(dma_reset_with_bursts, soft_reset_i && !soft_reset_q && outstanding_q != '0, clk_i,
             rst_ni)

endmodule

// Record path entry and notification
module krk_dma_cover
  import krk_pkg::*;
#(
    parameter int NumChannels = N_CHANNELS
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     soft_reset,
    input logic     enable,
    input logic     notify,
    input result_t  local_i      [NumChannels],
    input logic     error_valid_i,
    input reg_req_t reg_req_i
);

  logic first;
  logic follow;

  krk_cover_release u_release (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .reset_i (soft_reset),
      .first_o (first),
      .follow_o(follow)
  );

  logic record_arrives;

  always_comb begin
    record_arrives = error_valid_i;
    for (int c = 0; c < NumChannels; c++) begin
      record_arrives = record_arrives || local_i[c].valid;
    end
  end

  `KRK_COVER(dma_reset_record_after, first && enable && record_arrives, clk_i, rst_ni)
  `KRK_COVER(dma_reset_access_after, follow && reg_req_i.valid, clk_i, rst_ni)
  `KRK_COVER(dma_notify, notify, clk_i, rst_ni)

endmodule

// Parity units
module krk_parity_unit_cover
  import krk_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        arm_valid_i,
    input logic        armed_o,
    input logic        load_i,
    input bus_result_t result_o
);

  `KRK_COVER(parity_result, result_o.valid, clk_i, rst_ni)
  `KRK_COVER(parity_result_state_1, result_o.valid && result_o.state == STATE_W'(1), clk_i, rst_ni)
  `KRK_COVER(parity_rearm_while_armed, arm_valid_i && armed_o, clk_i, rst_ni)
  `KRK_COVER(parity_armed_across_load, armed_o && load_i, clk_i, rst_ni)

endmodule

bind krk_control krk_control_cover #(.N_SOURCES(NumErrorSources)) u_cover (.*);
bind krk_seq_control krk_seq_control_cover u_cover (.*);
bind krk_sequencer krk_sequencer_cover u_cover (.*);
bind krk_link_regs krk_link_regs_cover u_cover (.*);
bind krk_event_queue krk_event_queue_cover #(
    .KIND(KIND)
) u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .late_fire_i     (late_fire_i),
    .flush_i         (flush_i),
    .push_valid_i    (push_valid_i),
    .cancel_i        (cancel_i),
    .trigger_o       (trigger_o),
    .acq_event_o     (acq_event_o),
    .acq_ready_i     (acq_ready_i),
    .slots_full      (slots_full),
    .late_record     (late_record),
    .rearm_go        (rearm_go),
    .cancel_valid    (cancel_valid),
    .cancel_found    (cancel_found),
    .cancel_hit_rearm(cancel_hit_rearm),
    .rearm_valid     (rearm_q.valid)
);
bind krk_timebase krk_timebase_cover u_cover (.*);
bind krk_dma_engine krk_dma_engine_cover #(
    .MaxBurst    (MaxBurst),
    .BurstW      ($bits(start_length)),
    .OutstandingW($bits(outstanding_q))
) u_cover (.*);
bind krk_dma krk_dma_cover #(.NumChannels(NumChannels)) u_cover (.*);
bind krk_parity_unit krk_parity_unit_cover u_cover (.*);
