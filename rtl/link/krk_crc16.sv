// Link CRC-16

`include "krk_assert.svh"

module krk_crc16
  import krk_pkg::*;
#(
    parameter int DataW = LINK_W
) (
    input  logic [LINK_CRC_W-1:0] crc_i,
    input  logic [     DataW-1:0] data_i,
    output logic [LINK_CRC_W-1:0] crc_o
);

  localparam logic [LINK_CRC_W-1:0] Polynomial = 16'h1021;

  `KRK_ASSERT_INIT(data_width_positive, DataW > 0)

  // Unroll the bit-serial update, most significant data bit first
  function automatic logic [LINK_CRC_W-1:0] update(logic [LINK_CRC_W-1:0] crc,
                                                   logic [DataW-1:0] data);
    logic [LINK_CRC_W-1:0] state;
    logic feedback;
    state = crc;
    for (int b = DataW - 1; b >= 0; b--) begin
      feedback = state[LINK_CRC_W-1] ^ data[b];
      state = {state[LINK_CRC_W-2:0], 1'b0} ^ (feedback ? Polynomial : '0);
    end
    return state;
  endfunction

  assign crc_o = update(crc_i, data_i);

endmodule
