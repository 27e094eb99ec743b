// Lookup-table decoder types

// Each build and each unit uses only some of these constants
// verilator lint_off UNUSEDPARAM
package krk_decoder_pkg;

  import krk_pkg::*;

  // Sizes, the same in every build
  localparam int N_DECODERS = 2;
  localparam int DECODER_W = $clog2(N_DECODERS);
  localparam int DECODER_FIELD_W = 2;
  localparam int SYNDROME_W = 10;
  localparam int TABLE_DEPTH = 2 ** SYNDROME_W;
  localparam int PAIR_W = 2;
  localparam int CORRECTION_W = PAIR_W * FORMAT_UNITS;
  localparam int CORRECTION_HALF_W = CORRECTION_W / 2;

  // Table rows: four entries per row of each macro
  localparam int TABLE_ENTRIES_PER_ROW = 4;
  localparam int TABLE_ENTRY_SEL_W = $clog2(TABLE_ENTRIES_PER_ROW);
  localparam int TABLE_ROWS = TABLE_DEPTH / TABLE_ENTRIES_PER_ROW;
  localparam int TABLE_ROW_ADDR_W = $clog2(TABLE_ROWS);
  localparam int CORRECTION_ROW_W = TABLE_ENTRIES_PER_ROW * CORRECTION_W;
  localparam int FLIP_SLOT_W = 16;
  localparam int FLIP_ROW_W = TABLE_ENTRIES_PER_ROW * FLIP_SLOT_W;

  // Cycles from the cycle of the last member to the bus slot
  localparam int DECODE_LATENCY = 3;

  // Low bits of the not-before cycle that a decode record keeps
  localparam int DECODE_RECORD_TIME_W = 26;

  // Correction pair of one sequencer
  localparam int PAIR_X = 0;
  localparam int PAIR_Z = 1;

  typedef logic [SYNDROME_W-1:0] syndrome_t;
  typedef logic [CORRECTION_W-1:0] correction_t;

  // One syndrome bit's source, as in DECODER_SOURCE
  typedef struct packed {
    logic enable;
    logic remote;
    logic [CHANNEL_W-1:0] channel;
  } decoder_source_t;

  // Set-up of one decoder, written only while it is unbound
  typedef struct packed {
    logic difference;
    syndrome_t first_mask;
    decoder_source_t [SYNDROME_W-1:0] sources;
  } decoder_config_t;

  // Arm from the owner's ARM_DECODE
  typedef struct packed {
    logic [SERIAL_W-1:0] serial;
    logic first_round;
    deadline_t not_before;
  } decode_arm_t;

  // Decoder bus slot; each wait unit takes only its own pair as its state
  typedef struct packed {
    logic valid;
    correction_t correction;
    result_flags_t flags;
    epoch_t epoch;
    load_count_t loads;
    deadline_t open_cycle;
  } decoder_slot_t;

  // Completed decode, for the decode record
  typedef struct packed {
    logic valid;
    syndrome_t syndrome;
    syndrome_t address;
    correction_t correction;
    result_flags_t flags;
    epoch_t epoch;
    deadline_t not_before;
  } decode_event_t;

  // Host access to a table entry, one 32-bit word at a time
  typedef enum logic [1:0] {
    TABLE_WORD_LOW  = 2'd0,
    TABLE_WORD_HIGH = 2'd1,
    TABLE_WORD_FLIP = 2'd2,
    TABLE_WORD_ZERO = 2'd3
  } table_word_e;

  typedef struct packed {
    logic valid;
    logic write;
    syndrome_t entry;
    table_word_e word;
    logic [REG_DATA_W-1:0] wdata;
  } table_request_t;

  // Result of one member as a syndrome source would take it
  typedef struct packed {
    logic qualified;
    logic one;
    logic erased;
    result_flags_t flags;
  } decode_member_t;

  // Decode in flight from the syndrome to the bus slot
  typedef struct packed {
    syndrome_t syndrome;
    syndrome_t address;
    result_flags_t flags;
    epoch_t epoch;
    load_count_t loads;
    deadline_t not_before;
  } decode_stage_t;

  // Host table access: the row is read, then answered or written back
  typedef enum logic [1:0] {
    TABLE_IDLE   = 2'd0,
    TABLE_READ   = 2'd1,
    TABLE_ANSWER = 2'd2
  } table_state_e;

  // Correction bits of the sequencers that the chip has
  function automatic correction_t present_pairs();
    correction_t pairs;
    for (int s = 0; s < FORMAT_UNITS; s++) begin
      pairs[PAIR_W*s+:PAIR_W] = {PAIR_W{!ABSENT_SEQUENCERS[s]}};
    end
    return pairs;
  endfunction

  // Decode record, record type 3
  localparam logic [2:0] REC_DECODE = 3'd3;

  typedef struct packed {
    logic ring_phase;
    logic [2:0] record_type;
    logic [DECODER_FIELD_W-1:0] decoder;
    syndrome_t syndrome;
    syndrome_t address;
    result_flags_t flags;
    epoch_t epoch;
    logic [DECODE_RECORD_TIME_W-1:0] not_before;
    correction_t correction;
  } decode_record_t;

endpackage
// verilator lint_on UNUSEDPARAM
