// Timebase cover points

`include "krk_assert.svh"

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

bind krk_timebase krk_timebase_cover u_cover (.*);
