// Sequencer fetch and decode

`include "krk_assert.svh"

module krk_seq_fetch
  import krk_pkg::*;
  import krk_seq_pkg::*;
#(
    parameter  bit FULL_BUILD = 1'b1,
    localparam int ImemWidth  = INSTR_W + INSTR_PARITY_W
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  timestamp_t                   now_i,
    input  logic                         run_i,
    input  logic                         restart_i,
    input  logic         [     PC_W-1:0] start_pc_i,
    input  logic                         flush_i,
    input  logic                         redirect_i,
    input  logic         [     PC_W-1:0] redirect_pc_i,
    input  logic                         pop_i,
    output logic                         head_valid_o,
    output seq_decoded_t                 head_o,
    input  logic                         host_en_i,
    input  logic                         host_we_i,
    input  logic         [     PC_W-1:0] host_addr_i,
    input  logic         [ImemWidth-1:0] host_wdata_i,
    output logic         [  INSTR_W-1:0] host_rdata_o
);

  localparam int CountMax = FETCH_BUFFER_DEPTH;
  localparam logic [FETCH_PC_W-1:0] PastEnd = FETCH_PC_W'(IMEM_DEPTH);

  // Buffer index arithmetic modulo the depth
  function automatic logic [FETCH_COUNT_W-1:0] wrap_add(logic [FETCH_COUNT_W-1:0] base,
                                                        logic [FETCH_COUNT_W-1:0] offset);
    logic [FETCH_COUNT_W:0] sum;
    sum = {1'b0, base} + {1'b0, offset};
    if (sum >= (FETCH_COUNT_W + 1)'(CountMax)) begin
      sum = sum - (FETCH_COUNT_W + 1)'(CountMax);
    end
    return sum[FETCH_COUNT_W-1:0];
  endfunction

  logic [FETCH_PC_W-1:0] fetch_pc_d;
  logic [FETCH_PC_W-1:0] fetch_pc_q;
  logic [FETCH_PC_W-1:0] decode_pc_d;
  logic [FETCH_PC_W-1:0] decode_pc_q;
  logic inflight_d;
  logic inflight_q;
  logic [PC_W-1:0] inflight_pc_d;
  logic [PC_W-1:0] inflight_pc_q;
  logic token_d;
  logic token_q;
  logic [FETCH_COUNT_W-1:0] head_d;
  logic [FETCH_COUNT_W-1:0] head_q;
  logic [FETCH_COUNT_W-1:0] count_d;
  logic [FETCH_COUNT_W-1:0] count_q;
  fetch_entry_t buffer_q[FETCH_BUFFER_DEPTH];

  logic refetch;
  logic clear;
  logic room;
  logic fetch_issue;
  logic token_issue;
  logic ram_en;
  logic ram_we;
  logic [PC_W-1:0] ram_addr;
  logic [ImemWidth-1:0] ram_rdata;
  logic forward;
  logic pop_buffer;
  logic buffer_write;
  logic [FETCH_COUNT_W-1:0] write_index;
  fetch_entry_t write_entry;
  fetch_entry_t head_entry;
  logic [FETCH_PC_W-1:0] next_decode_pc;

  // A host write changes words that may already sit in the buffer, so the
  // buffer is refilled from the next instruction to decode.
  assign refetch = host_en_i && host_we_i && run_i;
  assign clear = flush_i || restart_i || redirect_i || refetch;

  // Issue a read only when the buffer has room for it and the data in flight
  assign room = 32'(count_q) + 32'(inflight_q) < CountMax;
  assign fetch_issue = run_i && !clear && !host_en_i && !fetch_pc_q[PC_W] && room;
  assign token_issue = run_i && !clear && fetch_pc_q[PC_W] && !token_q && !inflight_q
      && 32'(count_q) < CountMax;

  assign ram_en = host_en_i || fetch_issue;
  assign ram_we = host_en_i && host_we_i;
  assign ram_addr = host_en_i ? host_addr_i : fetch_pc_q[PC_W-1:0];

  krk_ram_sp #(
      .DEPTH(IMEM_DEPTH),
      .WIDTH(ImemWidth)
  ) u_imem (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(host_wdata_i),
      .rdata_o(ram_rdata)
  );

  assign host_rdata_o = ram_rdata[INSTR_W-1:0];

  // Fill the buffer from memory, or with a range fault past the last word
  always_comb begin
    write_entry = '0;
    if (inflight_q) begin
      write_entry.pc = inflight_pc_q;
      write_entry.word = ram_rdata[INSTR_W-1:0];
      write_entry.parity_error = instr_parity(ram_rdata[INSTR_W-1:0]) !=
          ram_rdata[ImemWidth-1:INSTR_W];
    end else begin
      write_entry.pc = PC_W'(IMEM_DEPTH - 1);
      write_entry.range_error = 1'b1;
    end
  end

  // Decode the word straight from memory when the buffer is empty. A word
  // popped that way is never written to the buffer.
  assign forward = count_q == '0 && inflight_q;
  assign pop_buffer = pop_i && !forward;
  assign buffer_write = !clear && (inflight_q || token_issue) && !(pop_i && forward);
  assign write_index = wrap_add(head_q, count_q);

  always_ff @(posedge clk_i) begin
    if (buffer_write) begin
      buffer_q[write_index] <= write_entry;
    end
  end

  assign head_entry = forward ? write_entry : buffer_q[head_q];
  assign next_decode_pc = {1'b0, head_entry.pc} + 1'b1;

  // Track the fetch address, the next address to decode and the buffer
  always_comb begin
    fetch_pc_d = fetch_pc_q;
    decode_pc_d = decode_pc_q;
    inflight_d = fetch_issue;
    inflight_pc_d = fetch_pc_q[PC_W-1:0];
    token_d = token_q || token_issue;
    head_d = head_q;
    count_d = count_q;

    if (pop_i) begin
      decode_pc_d = next_decode_pc;
    end
    if (fetch_issue) begin
      fetch_pc_d = fetch_pc_q + 1'b1;
    end

    if (clear) begin
      inflight_d = 1'b0;
      token_d = 1'b0;
      head_d = '0;
      count_d = '0;
    end else begin
      if (pop_buffer) begin
        head_d = wrap_add(head_q, FETCH_COUNT_W'(1));
      end
      count_d = count_q + FETCH_COUNT_W'(buffer_write) - FETCH_COUNT_W'(pop_buffer);
    end

    if (restart_i) begin
      fetch_pc_d  = {1'b0, start_pc_i};
      decode_pc_d = {1'b0, start_pc_i};
    end else if (redirect_i) begin
      fetch_pc_d  = {1'b0, redirect_pc_i};
      decode_pc_d = {1'b0, redirect_pc_i};
    end else if (refetch) begin
      fetch_pc_d = pop_i ? next_decode_pc : decode_pc_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pc_q <= '0;
      decode_pc_q <= '0;
      inflight_q <= 1'b0;
      token_q <= 1'b0;
      head_q <= '0;
      count_q <= '0;
    end else begin
      fetch_pc_q <= fetch_pc_d;
      decode_pc_q <= decode_pc_d;
      inflight_q <= inflight_d;
      token_q <= token_d;
      head_q <= head_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    inflight_pc_q <= inflight_pc_d;
  end

  // Decode the buffer head
  opcode_e op;
  instr_u instr;
  logic op_legal;
  logic field_illegal;
  logic names_absent;
  seq_decoded_t decoded;

  assign instr = head_entry.word;
  assign op = instr.jump.op;

  always_comb begin
    op_legal = 1'b1;
    field_illegal = 1'b0;
    unique case (op)
      OP_NOP, OP_HALT, OP_JUMP, OP_DBNZ, OP_ADVANCE_R, OP_CURSOR_SYNC, OP_PLAY, OP_ACQUIRE,
          OP_CANCEL, OP_FRAME_ADD, OP_FRAME_ADD_R, OP_ARM_PARITY, OP_WAIT, OP_BARRIER: begin
      end
      OP_BRANCH: field_illegal = instr.branch.cond[3];
      OP_ALU, OP_ALUI: field_illegal = instr.alu.func[3];
      OP_ADVANCE: field_illegal = 32'(instr.advance.phase) >= PHASES_PER_CYCLE;
      OP_ARM: field_illegal = instr.arm.kind == source_kind_e'(2'd3);
      default: op_legal = 1'b0;
    endcase
  end

  // Refuse a channel that this size lacks. Masks come from registers, so
  // execute checks those of ARM_PARITY and BARRIER.
  assign names_absent = op == OP_ARM && instr.arm.kind != SRC_KIND_PARITY
      && ABSENT_CHANNELS[instr.arm.index];

  // Pick the register operands for execute
  always_comb begin
    decoded = '0;
    decoded.pc = head_entry.pc;
    decoded.word = instr.raw;
    decoded.cause = ERR_ILLEGAL_OPCODE;
    if (head_entry.parity_error) begin
      decoded.fault = 1'b1;
      decoded.cause = ERR_IMEM_PARITY;
    end else if (head_entry.range_error) begin
      decoded.fault = 1'b1;
      decoded.cause = ERR_PC_RANGE;
    end else if (!op_legal || field_illegal || names_absent) begin
      decoded.fault = 1'b1;
      decoded.cause = ERR_ILLEGAL_OPCODE;
    end else if (op == OP_ACQUIRE && !FULL_BUILD) begin
      decoded.fault = 1'b1;
      decoded.cause = ERR_ACQUIRE_ILLEGAL;
    end

    unique case (op)
      OP_BRANCH: begin
        decoded.source_a = instr.branch.rs;
        decoded.source_b = instr.branch.rt;
      end
      OP_ALU: begin
        decoded.source_a = instr.alu.rs;
        decoded.source_b = instr.alu.rt;
      end
      OP_ALUI: decoded.source_a = instr.alu.rs;
      OP_DBNZ, OP_ADVANCE_R, OP_FRAME_ADD_R: decoded.source_a = instr.advance.rs;
      OP_PLAY: begin
        decoded.source_a = instr.play.period_reg;
        decoded.source_b = instr.play.pred_reg;
      end
      OP_ACQUIRE: decoded.source_a = instr.acquire.period_reg;
      OP_ARM_PARITY: begin
        decoded.source_a = instr.arm_parity.rs;
        decoded.source_b = instr.arm_parity.rt;
      end
      OP_BARRIER: decoded.source_a = instr.barrier.rs;
      default: begin
      end
    endcase

    // The cursor target uses the timestamp of the first execute cycle
    decoded.sync_target = now_i + TS_W'(instr.advance.cycles) + 1'b1;
  end

  assign head_valid_o = count_q != '0 || inflight_q;
  assign head_o = decoded;

  // Buffer and fetch invariants
  `KRK_ASSERT(count_in_range, 32'(count_q) <= CountMax, clk_i, rst_ni)
  `KRK_ASSERT(pop_needs_entry, pop_i |-> count_q != '0 || inflight_q, clk_i, rst_ni)
  `KRK_ASSERT(no_overflow, buffer_write && !pop_buffer |-> 32'(count_q) < CountMax, clk_i, rst_ni)
  `KRK_ASSERT(forward_not_buffered, pop_i && forward |-> !buffer_write, clk_i, rst_ni)
  `KRK_ASSERT(host_or_fetch, !(host_en_i && fetch_issue), clk_i, rst_ni)
  `KRK_ASSERT(fetch_in_range, fetch_issue |-> fetch_pc_q < PastEnd, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(head_valid_known, head_valid_o, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(pop_known, pop_i, clk_i, rst_ni)

endmodule
