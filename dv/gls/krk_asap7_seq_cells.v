// ASAP7 sequential cells for Verilator

// The platform models build every flop and latch from a sequential UDP
// (altos_dff, altos_dff_sr_0, altos_latch). Release 5.052 of Verilator lowers
// such a UDP to a clocked block with blocking writes and may order the block
// of one flop after that of the flop feeding it, so a value can pass two
// flops at one edge. The Verilator runs therefore take these models in place
// of the whole sequential cell file. Each follows the ff, latch or statetable
// group of its cell in the Liberty file and writes its state with a
// nonblocking assignment. Icarus keeps the platform models.

`timescale 1ns / 10ps

// Flop with asynchronous preset and clear
// The Liberty clear (!SETN) drives IQN low and wins over the preset
// (!RESETN), as clear_preset_var1 is L. The clock edge and the pins write
// separate registers, and the two marks differ while a clock edge came last.
// A release of SETN while RESETN is low thus leaves IQN high, as in Liberty.
module DFFASRHQNx1_ASAP7_75t_R (
    output QN,
    input  D,
    input  RESETN,
    input  SETN,
    input  CLK
);
  reg clocked;
  reg clock_mark;
  reg forced;
  reg forced_mark;

  // Take the pin value at a clock edge while a pin is low. A reset that is
  // low from the first evaluation has no edge in Verilator, and the pin block
  // alone would then leave the flop at its random initial state.
  always @(posedge CLK) begin
    clocked <= !SETN ? 1'b0 : !RESETN ? 1'b1 : !D;
    clock_mark <= !forced_mark;
  end

  always @(negedge SETN or negedge RESETN or posedge SETN) begin
    if (!SETN) forced <= 1'b0;
    else if (!RESETN) forced <= 1'b1;
    forced_mark <= clock_mark;
  end

  assign QN = !SETN ? 1'b0 : !RESETN ? 1'b1 : clock_mark != forced_mark ? clocked : forced;
endmodule

// Rising-edge flops
module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule

// Falling-edge flops
module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= !D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= !D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= !D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(negedge CLK) Q <= D;
endmodule

// Latches open while CLK is high
module DHLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(CLK or D) if (CLK) Q <= D;
endmodule

module DHLx2_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(CLK or D) if (CLK) Q <= D;
endmodule

module DHLx3_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(CLK or D) if (CLK) Q <= D;
endmodule

// Latches open while CLK is low
module DLLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(CLK or D) if (!CLK) Q <= D;
endmodule

module DLLx2_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(CLK or D) if (!CLK) Q <= D;
endmodule

module DLLx3_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(CLK or D) if (!CLK) Q <= D;
endmodule

// Clock gates
module krk_asap7_icg (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;

  always @(CLK or ENA or SE) if (!CLK) enable <= ENA || SE;

  assign GCLK = CLK && enable;
endmodule

module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  krk_asap7_icg u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx2_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  krk_asap7_icg u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx2p67DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  krk_asap7_icg u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx3_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  krk_asap7_icg u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx4DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  krk_asap7_icg u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx4_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  krk_asap7_icg u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx5_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  krk_asap7_icg u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx5p33DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  krk_asap7_icg u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx6p67DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  krk_asap7_icg u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx8DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  krk_asap7_icg u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

// Scan flops, rising edge
module SDFHx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(posedge CLK) QN <= SE ? !SI : !D;
endmodule

module SDFHx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(posedge CLK) QN <= SE ? !SI : !D;
endmodule

module SDFHx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(posedge CLK) QN <= SE ? !SI : !D;
endmodule

module SDFHx4_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(posedge CLK) QN <= SE ? !SI : !D;
endmodule

// Scan flops, falling edge
module SDFLx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(negedge CLK) QN <= SE ? !SI : !D;
endmodule

module SDFLx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(negedge CLK) QN <= SE ? !SI : !D;
endmodule

module SDFLx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(negedge CLK) QN <= SE ? !SI : !D;
endmodule

module SDFLx4_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      SE,
    input      SI,
    input      CLK
);
  always @(negedge CLK) QN <= SE ? !SI : !D;
endmodule
