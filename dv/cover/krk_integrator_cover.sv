// Integrator cover points

`include "krk_assert.svh"

module krk_integrator_cover #(
    parameter int NumContexts = 2
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   load,
    input logic [NumContexts-1:0] open,
    input logic [NumContexts-1:0] done
);

  logic [NumContexts-1:0] open_q;
  logic [NumContexts-1:0] integrating;

  assign integrating = open & ~done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open;
    end
  end

  // Flag a window that opens while the other context still integrates
  logic opens_beside_other;

  always_comb begin
    opens_beside_other = 1'b0;
    for (int c = 0; c < NumContexts; c++) begin
      if (open[c] && !open_q[c] && (integrating & ~(NumContexts'(1) << c)) != '0) begin
        opens_beside_other = 1'b1;
      end
    end
  end

  `KRK_COVER(window_opens_while_other_integrates, opens_beside_other, clk_i, rst_ni)
  `KRK_COVER(load_in_open_window, load && integrating != '0, clk_i, rst_ni)

endmodule

bind krk_integrator krk_integrator_cover #(
    .NumContexts(N_CONTEXTS)
) u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .load(time_i.load),
    .open({
      status[1].held[HELD_RUN].valid && status[1].held[HELD_RUN].opened,
      status[0].held[HELD_RUN].valid && status[0].held[HELD_RUN].opened
    }),
    .done(done)
);
