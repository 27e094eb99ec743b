// Sequencer register file and ALU

`include "krk_assert.svh"

module krk_seq_alu
  import krk_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic         [REG_SEL_W-1:0] source_a_i,
    input  logic         [REG_SEL_W-1:0] source_b_i,
    input  alu_func_e                    func_i,
    input  logic                         use_imm_i,
    input  logic         [   DATA_W-1:0] imm_i,
    input  branch_cond_e                 cond_i,
    input  logic         [         15:0] mask_i,
    input  logic         [         15:0] value_i,
    input  logic                         write_i,
    input  logic         [REG_SEL_W-1:0] write_index_i,
    input  logic         [   DATA_W-1:0] write_data_i,
    input  logic                         host_write_i,
    input  logic         [REG_SEL_W-1:0] host_index_i,
    input  logic         [   DATA_W-1:0] host_wdata_i,
    output logic         [   DATA_W-1:0] host_rdata_o,
    output logic         [   DATA_W-1:0] source_a_o,
    output logic         [   DATA_W-1:0] source_b_o,
    output logic         [  STATE_W-1:0] pred_source_o,
    output logic         [   DATA_W-1:0] result_o,
    output logic         [   DATA_W-1:0] decrement_o,
    output logic                         cond_o
);

  logic [N_REGS-1:0][DATA_W-1:0] regs_d;
  logic [N_REGS-1:0][DATA_W-1:0] regs_q;
  logic [DATA_W-1:0] operand_a;
  logic [DATA_W-1:0] source_b;
  logic [DATA_W-1:0] operand_b;
  logic [4:0] shift;
  logic [DATA_W-1:0] masked;

  // Read r0 as zero
  assign operand_a = source_a_i == '0 ? '0 : regs_q[source_a_i];
  assign source_b = source_b_i == '0 ? '0 : regs_q[source_b_i];
  assign pred_source_o = source_b[STATE_W-1:0];
  assign source_a_o = operand_a;
  assign source_b_o = source_b;
  assign host_rdata_o = host_index_i == '0 ? '0 : regs_q[host_index_i];

  // Compute the ALU result
  assign operand_b = use_imm_i ? imm_i : source_b;
  assign shift = operand_b[4:0];

  always_comb begin
    unique case (func_i)
      ALU_ADD: result_o = operand_a + operand_b;
      ALU_SUB: result_o = operand_a - operand_b;
      ALU_AND: result_o = operand_a & operand_b;
      ALU_OR:  result_o = operand_a | operand_b;
      ALU_XOR: result_o = operand_a ^ operand_b;
      ALU_SHL: result_o = operand_a << shift;
      ALU_SHR: result_o = operand_a >> shift;
      ALU_SRA: result_o = DATA_W'($signed(operand_a) >>> shift);
      default: result_o = operand_a;
    endcase
  end

  assign decrement_o = operand_a - 1'b1;

  // Evaluate the branch condition
  assign masked = operand_a & DATA_W'(mask_i);

  always_comb begin
    unique case (cond_i)
      COND_EQ: cond_o = operand_a == source_b;
      COND_NE: cond_o = operand_a != source_b;
      COND_LT: cond_o = $signed(operand_a) < $signed(source_b);
      COND_GE: cond_o = $signed(operand_a) >= $signed(source_b);
      COND_LTU: cond_o = operand_a < source_b;
      COND_GEU: cond_o = operand_a >= source_b;
      COND_MASK_EQ: cond_o = masked == DATA_W'(value_i);
      COND_MASK_NE: cond_o = masked != DATA_W'(value_i);
      default: cond_o = 1'b0;
    endcase
  end

  // Write one register per cycle, from execute or from the host
  always_comb begin
    regs_d = regs_q;
    if (clear_i) begin
      regs_d = '0;
    end else if (write_i) begin
      regs_d[write_index_i] = write_data_i;
    end else if (host_write_i) begin
      regs_d[host_index_i] = host_wdata_i;
    end
    regs_d[0] = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= '0;
    end else begin
      regs_q <= regs_d;
    end
  end

  `KRK_ASSERT(one_writer, !(write_i && host_write_i), clk_i, rst_ni)
  `KRK_ASSERT(r0_zero, regs_q[0] == '0, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(write_known, write_i, clk_i, rst_ni)

endmodule
