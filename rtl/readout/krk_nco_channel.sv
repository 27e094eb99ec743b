// Phase accumulator and lane oscillators of one channel

`include "krk_assert.svh"

module krk_nco_channel
  import krk_pkg::*;
#(
    parameter int NumLanes = N_LANES
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    load_i,
    input  logic [NCO_PHASE_W-1:0]                  offset_i,
    input  logic [     NumLanes:1][NCO_PHASE_W-1:0] step_i,
    output logic [   NumLanes-1:0][   SINCOS_W-1:0] sin_o,
    output logic [   NumLanes-1:0][   SINCOS_W-1:0] cos_o
);

  // Restart lane 0 at the offset in the load cycle itself. The phase of a
  // port cycle is formed in that cycle, two cycles ahead of its samples.
  logic [NCO_PHASE_W-1:0] base_phase;
  logic [NCO_PHASE_W-1:0] accumulator_q;

  assign base_phase = load_i ? offset_i : accumulator_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accumulator_q <= '0;
    end else begin
      accumulator_q <= base_phase + step_i[NumLanes];
    end
  end

  // Offset each lane by its multiple of the frequency
  logic [NumLanes-1:0][NCO_PHASE_W-1:0] lane_phase_q;

  always_ff @(posedge clk_i) begin
    lane_phase_q[0] <= base_phase;
    for (int lane = 1; lane < NumLanes; lane++) begin
      lane_phase_q[lane] <= base_phase + step_i[lane];
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    krk_sincos u_sincos (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .phase_i(lane_phase_q[lane]),
        .sin_o  (sin_o[lane]),
        .cos_o  (cos_o[lane])
    );
  end

  `KRK_ASSERT_KNOWN(load_known, load_i, clk_i, rst_ni)
  `KRK_ASSERT(restart_at_offset, $past(load_i) |-> lane_phase_q[0] == $past(offset_i), clk_i,
              rst_ni)

endmodule
