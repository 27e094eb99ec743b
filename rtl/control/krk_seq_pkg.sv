// Sequencer internal types

package krk_seq_pkg;

  import krk_pkg::*;

  // Fetch buffer depth, enough for one instruction per cycle with a read in flight
  localparam int FETCH_BUFFER_DEPTH = 3;
  localparam int FETCH_COUNT_W = 2;

  // Fetch address with one bit beyond the end of memory
  localparam int FETCH_PC_W = PC_W + 1;

  // Instruction fetched from memory, as held in the fetch buffer
  typedef struct packed {
    logic [PC_W-1:0] pc;
    logic [INSTR_W-1:0] word;
    logic parity_error;
    logic range_error;
  } fetch_entry_t;

  // Decoded instruction entering execute
  typedef struct packed {
    logic [PC_W-1:0] pc;
    logic [INSTR_W-1:0] word;
    logic fault;
    error_cause_e cause;
    logic [REG_SEL_W-1:0] source_a;
    logic [REG_SEL_W-1:0] source_b;
    timestamp_t sync_target;
  } seq_decoded_t;

  // Time cursor
  typedef struct packed {
    timestamp_t cycle;
    phase_t phase;
  } cursor_t;

  // Views of one instruction word
  typedef union packed {
    logic [INSTR_W-1:0] raw;
    instr_jump_t jump;
    instr_branch_t branch;
    instr_dbnz_t dbnz;
    instr_alu_t alu;
    instr_alui_t alui;
    instr_advance_t advance;
    instr_play_t play;
    instr_acquire_t acquire;
    instr_cancel_t cancel;
    instr_frame_t frame;
    instr_arm_t arm;
    instr_arm_parity_t arm_parity;
    instr_wait_t wait_for;
    instr_barrier_t barrier;
  } instr_u;

endpackage
