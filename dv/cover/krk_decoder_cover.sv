// Decoder cover points

`include "krk_assert.svh"

module krk_decoder_cover
  import krk_pkg::*;
  import krk_decoder_pkg::*;
#(
    parameter  int NumChannels = N_CHANNELS,
    localparam int NumMembers  = 2 * NumChannels
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input decoder_config_t                  config_i,
    input logic                             arm_valid_i,
    input logic                             cancel_i,
    input logic                             load_i,
    input logic                             clear_reference_i,
    input table_request_t                   table_i,
    input logic                             table_ready_o,
    input logic                             armed_o,
    input logic                             busy_o,
    input decoder_slot_t                    slot_o,
    input syndrome_t                        reference_o,
    input logic                             first_round_q,
    input logic            [SYNDROME_W-1:0] take,
    input logic            [SYNDROME_W-1:0] remaining,
    input logic            [NumMembers-1:0] from_last
);

  // Member of each source, and sources that share one
  int member[SYNDROME_W];
  logic [SYNDROME_W-1:0] enabled;
  logic [SYNDROME_W-1:0] kept_take;
  logic shared_member;

  for (genvar b = 0; b < SYNDROME_W; b++) begin : g_source
    assign member[b] = config_i.sources[b].remote ?
        NumChannels + int'(config_i.sources[b].channel) : int'(config_i.sources[b].channel);
    assign enabled[b] = config_i.sources[b].enable;
    assign kept_take[b] = take[b] && member[b] < NumMembers && from_last[member[b]%NumMembers];
  end

  always_comb begin
    shared_member = 1'b0;
    for (int b = 0; b < SYNDROME_W; b++) begin
      for (int other = b + 1; other < SYNDROME_W; other++) begin
        if (enabled[b] && enabled[other] && member[b] == member[other]) begin
          shared_member = 1'b1;
        end
      end
    end
  end

  // Decodes by mode
  `KRK_COVER(decoder_direct_decode, slot_o.valid && !config_i.difference, clk_i, rst_ni)
  `KRK_COVER(decoder_difference_decode, slot_o.valid && config_i.difference && !first_round_q,
             clk_i, rst_ni)
  `KRK_COVER(decoder_first_round_decode, slot_o.valid && config_i.difference && first_round_q,
             clk_i, rst_ni)
  `KRK_COVER(decoder_erasure_decode, slot_o.valid && slot_o.flags.erasure, clk_i, rst_ni)
  `KRK_COVER(decoder_difference_erasure,
             slot_o.valid && config_i.difference && slot_o.flags.erasure, clk_i, rst_ni)
  `KRK_COVER(decoder_empty_decode, slot_o.valid && enabled == '0, clk_i, rst_ni)
  `KRK_COVER(decoder_shared_channel_decode, slot_o.valid && shared_member, clk_i, rst_ni)
  `KRK_COVER(decoder_kept_member, kept_take != '0, clk_i, rst_ni)
  `KRK_COVER(decoder_reference_clear, clear_reference_i && reference_o != '0, clk_i, rst_ni)

  // Cancels and re-arms
  `KRK_COVER(decoder_rearm_collecting, arm_valid_i && armed_o, clk_i, rst_ni)
  `KRK_COVER(decoder_rearm_at_completion, arm_valid_i && armed_o && remaining == '0, clk_i, rst_ni)
  `KRK_COVER(decoder_rearm_cancels_lookup, arm_valid_i && busy_o, clk_i, rst_ni)
  `KRK_COVER(decoder_cancel_collecting, cancel_i && armed_o, clk_i, rst_ni)
  `KRK_COVER(decoder_cancel_lookup, cancel_i && busy_o, clk_i, rst_ni)
  `KRK_COVER(decoder_armed_across_load, armed_o && load_i, clk_i, rst_ni)
  `KRK_COVER(decoder_load_in_lookup, busy_o && load_i, clk_i, rst_ni)

  // Table accesses of each kind
  logic accept;
  assign accept = table_i.valid && table_ready_o;

  `KRK_COVER(decoder_table_hold_write, accept && table_i.write && table_i.word == TABLE_WORD_LOW,
             clk_i, rst_ni)
  `KRK_COVER(decoder_table_correction_write,
             accept && table_i.write && table_i.word == TABLE_WORD_HIGH, clk_i, rst_ni)
  `KRK_COVER(decoder_table_flip_write, accept && table_i.write && table_i.word == TABLE_WORD_FLIP,
             clk_i, rst_ni)
  `KRK_COVER(decoder_table_low_read, accept && !table_i.write && table_i.word == TABLE_WORD_LOW,
             clk_i, rst_ni)
  `KRK_COVER(decoder_table_high_read, accept && !table_i.write && table_i.word == TABLE_WORD_HIGH,
             clk_i, rst_ni)
  `KRK_COVER(decoder_table_flip_read, accept && !table_i.write && table_i.word == TABLE_WORD_FLIP,
             clk_i, rst_ni)
  `KRK_COVER(decoder_table_zero_word, accept && table_i.word == TABLE_WORD_ZERO, clk_i, rst_ni)

endmodule

bind krk_decoder krk_decoder_cover #(.NumChannels(NumChannels)) u_cover (.*);
