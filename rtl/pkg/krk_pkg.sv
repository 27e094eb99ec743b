// Karakul-QRS shared definitions

// Size select: 16 qubits unless the build defines KRK_QUBITS as 24 or 4
`ifndef KRK_QUBITS
`define KRK_QUBITS 16
`endif

package krk_pkg;

  // Sizes
  localparam int N_QUBITS = `KRK_QUBITS;
  localparam int N_FEEDLINES = N_QUBITS > 16 ? 3 : 2;
  localparam int N_CHANNELS = N_QUBITS;
  localparam int N_SEQUENCERS = N_QUBITS;
  localparam int N_PARITY = 4;
  localparam int N_LANES = 6;
  localparam int N_REQ_SLOTS = 4;
  localparam int N_FRAMES = 4;
  localparam int N_REGS = 16;
  localparam int QUEUE_DEPTH = 16;
  localparam int ACQ_ORDER_DEPTH = 8;

  // Record, link and instruction format. Its fields are this wide at every
  // size, so a chip of fewer than 32 qubits leaves the indices and mask bits
  // of absent units unused. FORMAT_VERSION is in VERSION and in every link
  // header; the released format, version 1, had 4-bit indices.
  localparam int FORMAT_VERSION = 2;
  localparam int FORMAT_INDEX_W = 5;
  localparam int FORMAT_MASK_W = 32;
  localparam int FORMAT_UNITS = 2 ** FORMAT_INDEX_W;

  // Result bus: local, remote and parity slots
  localparam int N_BUS_SLOTS = 2 * N_CHANNELS + N_PARITY;

  localparam int FEEDLINE_W = $clog2(N_FEEDLINES);
  localparam int CHANNEL_W = FORMAT_INDEX_W;
  localparam int SEQ_W = FORMAT_INDEX_W;
  localparam int CHANNEL_SEL_W = $clog2(N_CHANNELS);
  localparam int SEQ_SEL_W = $clog2(N_SEQUENCERS);

  // Format mask bits of the units a reduced size lacks
  localparam logic [FORMAT_MASK_W-1:0] ABSENT_CHANNELS =
      FORMAT_MASK_W'(~((64'(1) << N_CHANNELS) - 1));
  localparam logic [FORMAT_MASK_W-1:0] ABSENT_SEQUENCERS =
      FORMAT_MASK_W'(~((64'(1) << N_SEQUENCERS) - 1));
  localparam int PARITY_W = $clog2(N_PARITY);
  localparam int SLOT_W = $clog2(N_REQ_SLOTS);
  localparam int FRAME_SEL_W = $clog2(N_FRAMES);
  localparam int REG_SEL_W = $clog2(N_REGS);
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

  // Time
  localparam int TS_W = 64;
  localparam int DEADLINE_W = 32;
  localparam int PHASE_W = 3;
  localparam int PHASES_PER_CYCLE = 6;
  localparam int OPEN_TIME_W = 40;
  localparam int EPOCH_W = 2;
  localparam int PERIOD_W = 24;
  localparam int LOOKAHEAD_LIMIT_LOG2 = 30;

  // Readout pipeline
  localparam int SAMPLE_W = 12;
  localparam int INGRESS_W = 13;
  localparam int NCO_PHASE_W = 32;
  localparam int SINCOS_W = 24;
  // The mixer output keeps MIX_FRACTION bits below the scale that the
  // integrator accumulates, so that its rounding cannot add up over a window
  localparam int MIX_W = 29;
  localparam int MIX_SHIFT = 10;
  localparam int MIX_FRACTION = 7;
  localparam int WEIGHT_W = 16;
  localparam int WEIGHT_DEPTH = 1024;
  localparam int WEIGHT_ADDR_W = 10;
  localparam int WEIGHT_WORD_DEPTH = 256;
  localparam int WEIGHTS_PER_WORD = 4;
  localparam int ACC_W = 48;
  localparam int IQ_W = 24;
  localparam int COEF_W = 16;
  localparam int COEF_FRAC = 14;
  localparam int PROJ_W = 32;
  // Shortest window, which also keeps the local record rate at two thirds of
  // a record per cycle when the channel count grows past 16
  localparam int WINDOW_MIN_FLOOR = 48;
  localparam int WINDOW_MIN = 3 * N_CHANNELS > WINDOW_MIN_FLOOR ? 3 * N_CHANNELS : WINDOW_MIN_FLOOR;
  localparam int ACQUIRE_PERIOD_MIN = WINDOW_MIN;
  localparam int WINDOW_MAX = 1024;
  localparam int LENGTH_W = 11;
  localparam int BASE_W = 8;

  // Fixed latencies in cycles
  localparam int INGRESS_LATENCY = 2;
  localparam int MIXER_LATENCY = 4;
  localparam int SAMPLE_TO_INTEGRATOR = INGRESS_LATENCY + MIXER_LATENCY;
  localparam int INTEGRATOR_LATENCY = 3;
  localparam int DISCRIMINATOR_LATENCY = 6;
  localparam int ROUTER_LATENCY = 2;
  localparam int ACQ_LEAD = 8;
  localparam int SYNC_INPUT_LATENCY = 2;

  // Tags and events
  localparam int SERIAL_W = 4;
  localparam int TAG_W = CHANNEL_W + SERIAL_W;
  localparam int STATE_W = 2;
  localparam int EVENT_ID_W = 8;
  localparam int WAVE_W = 10;
  localparam int AMP_W = 16;
  localparam int FRAME_PHASE_W = 16;

  // Sequencer
  localparam int INSTR_W = 64;
  localparam int INSTR_PARITY_W = 8;
  localparam int IMEM_DEPTH = 4096;
  localparam int PC_W = 12;
  localparam int DATA_W = 32;

  // Records and buses
  localparam int RECORD_W = 128;
  localparam int REG_ADDR_W = 24;
  localparam int REG_DATA_W = 32;
  localparam int LINK_W = 64;
  localparam int DMA_DATA_W = 128;
  localparam int DMA_ADDR_W = 64;

  // Local records staged per channel in the record path. Ten places hold the
  // two records that pacing can leave owed and the eight results that the
  // order store can send at once. A software reset returns the credits of a
  // full staging and one arrival in one cycle.
  localparam int RECORD_STAGE_DEPTH = 10;
  localparam int RECORD_CREDIT_W = $clog2(RECORD_STAGE_DEPTH + 2);
  typedef logic [RECORD_CREDIT_W-1:0] record_credit_t;

  typedef logic [TS_W-1:0] timestamp_t;
  typedef logic [DEADLINE_W-1:0] deadline_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [EVENT_ID_W-1:0] event_id_t;

  // Loads a result has seen, saturating at LOAD_COUNT_MAX
  localparam int LOAD_COUNT_W = 3;
  localparam int LOAD_COUNT_MAX = 4;
  typedef logic [LOAD_COUNT_W-1:0] load_count_t;

  // ---------------------------------------------------------------------------
  // Converter and readout datapath
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic valid;
    logic [N_LANES-1:0] overrange;
    logic [N_LANES-1:0][SAMPLE_W-1:0] sample;
  } adc_word_t;

  typedef struct packed {
    logic valid;
    logic [N_LANES-1:0] taint;
    logic [N_LANES-1:0][INGRESS_W-1:0] sample;
  } ingress_word_t;

  typedef struct packed {
    logic valid;
    logic taint;
    logic signed [MIX_W-1:0] i;
    logic signed [MIX_W-1:0] q;
  } cplx_sample_t;

  typedef struct packed {
    logic signed [WEIGHT_W-1:0] q;
    logic signed [WEIGHT_W-1:0] i;
  } weight_t;

  typedef struct packed {
    logic [SERIAL_W-1:0] serial;
    logic [LENGTH_W-1:0] length;
    logic [BASE_W-1:0]   base;
  } acq_payload_t;

  // Acquire event as it leaves its queue, ACQ_LEAD cycles ahead of the window
  typedef struct packed {
    logic valid;
    logic late;
    event_id_t id;
    deadline_t deadline;
    acq_payload_t payload;
  } acq_event_t;

  // Result flags, shared by records, the result bus and the sequencer
  typedef struct packed {
    logic link_gap;
    logic timeout;
    logic remote;
    logic clip;
    logic refused;
    logic late;
    logic sync;
    logic invalid;
    logic taint;
    logic erasure;
  } result_flags_t;

  localparam int FLAGS_W = $bits(result_flags_t);

  // Integrator output, one per window, in window-opening order per channel
  typedef struct packed {
    logic valid;
    tag_t tag;
    epoch_t epoch;
    load_count_t loads;
    logic [OPEN_TIME_W-1:0] open_time;
    result_flags_t flags;
    logic signed [ACC_W-1:0] acc_i;
    logic signed [ACC_W-1:0] acc_q;
  } window_result_t;

  // Discriminator parameter set
  typedef struct packed {
    logic [5:0] shift;
    logic signed [COEF_W-1:0] m00;
    logic signed [COEF_W-1:0] m01;
    logic signed [COEF_W-1:0] m10;
    logic signed [COEF_W-1:0] m11;
    logic signed [PROJ_W-1:0] threshold0;
    logic signed [PROJ_W-1:0] threshold1;
    logic [PROJ_W-2:0] margin;
  } disc_params_t;

  // Discriminated result, local or remote
  typedef struct packed {
    logic valid;
    tag_t tag;
    logic [STATE_W-1:0] state;
    result_flags_t flags;
    epoch_t epoch;
    load_count_t loads;
    logic [OPEN_TIME_W-1:0] open_time;
    logic signed [IQ_W-1:0] i;
    logic signed [IQ_W-1:0] q;
  } result_t;

  // Result bus slot as seen by wait and parity units
  typedef struct packed {
    logic valid;
    logic [SERIAL_W-1:0] serial;
    logic [STATE_W-1:0] state;
    result_flags_t flags;
    epoch_t epoch;
    load_count_t loads;
    deadline_t open_cycle;
  } bus_result_t;

  // ---------------------------------------------------------------------------
  // Records (128 bits, little-endian words on the host ring)
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    REC_NONE = 3'd0,
    REC_RESULT = 3'd1,
    REC_REMOTE = 3'd2,
    REC_ERROR = 3'd4,
    REC_OVERFLOW = 3'd5
  } record_type_e;

  typedef struct packed {
    logic ring_phase;
    record_type_e rtype;
    tag_t tag;
    logic [STATE_W-1:0] state;
    result_flags_t flags;
    epoch_t epoch;
    logic [12:0] reserved;
    logic signed [IQ_W-1:0] i;
    logic signed [IQ_W-1:0] q;
    logic [OPEN_TIME_W-1:0] open_time;
  } result_record_t;

  // Unit of an error record's source, beside the instance index
  typedef enum logic [3:0] {
    SRC_SEQUENCER = 4'h0,
    SRC_TRIGGER_QUEUE = 4'h1,
    SRC_ACQUIRE_QUEUE = 4'h2,
    SRC_INGRESS = 4'h3,
    SRC_TIMEBASE = 4'h4,
    SRC_BARRIER = 4'h5,
    SRC_LINK_RX = 4'h6,
    SRC_LINK_TX = 4'h7,
    SRC_INTEGRATOR = 4'h9
  } error_unit_e;

  typedef struct packed {
    error_unit_e unit;
    logic [FORMAT_INDEX_W-1:0] index;
  } error_source_t;

  // Instance of the link receiver's second source, which reports results of
  // channels that the receiver lacks
  localparam int LINK_RX_CHANNEL_INDEX = 1;

  localparam int ERROR_DETAIL_W = 43;

  typedef enum logic [7:0] {
    ERR_ILLEGAL_OPCODE = 8'h01,
    ERR_IMEM_PARITY = 8'h02,
    ERR_PC_RANGE = 8'h03,
    ERR_TIMELINE = 8'h04,
    ERR_NOT_OWNER = 8'h05,
    ERR_ACQUIRE_ILLEGAL = 8'h06,
    ERR_LATE_EVENT = 8'h10,
    ERR_CHAIN_END = 8'h11,
    ERR_FROZEN_LANE = 8'h20,
    ERR_SYNC_ALARM = 8'h30,
    ERR_SYNC_MISSING = 8'h31,
    ERR_BARRIER_BROKEN = 8'h40,
    ERR_BARRIER_TIMEOUT = 8'h41,
    ERR_LINK_CRC = 8'h50,
    ERR_LINK_FRAMING = 8'h51,
    ERR_LINK_GAP = 8'h52,
    ERR_LINK_TX_DROP = 8'h53,
    ERR_LINK_VERSION = 8'h54,
    ERR_LINK_CHANNEL = 8'h55,
    ERR_ACQUIRE_REFUSED = 8'h60,
    ERR_ACQUIRE_RETIRED = 8'h61
  } error_cause_e;

  typedef struct packed {
    logic ring_phase;
    record_type_e rtype;
    error_source_t source;
    error_cause_e cause;
    logic [ERROR_DETAIL_W-1:0] detail;
    timestamp_t time_stamp;
  } error_record_t;

  typedef struct packed {
    logic valid;
    error_source_t source;
    error_cause_e cause;
    logic [ERROR_DETAIL_W-1:0] detail;
  } error_event_t;

  // ---------------------------------------------------------------------------
  // Feedback link
  // ---------------------------------------------------------------------------

  localparam int LINK_SEQ_W = 16;
  localparam int LINK_COUNT_W = 8;
  localparam int LINK_MAX_RESULTS = 16;
  localparam int LINK_ENTRY_W = 32;
  localparam int LINK_TIME_W = 15;
  localparam int LINK_VERSION_W = 8;
  localparam int LINK_CRC_W = 16;
  localparam logic [LINK_CRC_W-1:0] LINK_CRC_INIT = 16'hFFFF;
  localparam int LINK_DROP_W = 8;

  // Result flags that a link entry carries, erasure in bit 0
  typedef struct packed {
    logic clip;
    logic late;
    logic sync;
    logic invalid;
    logic taint;
    logic erasure;
  } link_flags_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [SERIAL_W-1:0] serial;
    logic [STATE_W-1:0] state;
    link_flags_t flags;
    logic [LINK_TIME_W-1:0] open_time;
  } link_entry_t;

  typedef struct packed {
    logic [LINK_SEQ_W-1:0] seq_number;
    logic [LINK_COUNT_W-1:0] count;
    logic [LINK_DROP_W-1:0] drops;
    logic [LINK_VERSION_W-1:0] version;
    logic [23:0] reserved;
  } link_header_t;

  // ---------------------------------------------------------------------------
  // Timebase
  // ---------------------------------------------------------------------------

  typedef struct packed {
    timestamp_t now;
    epoch_t epoch;
    logic load;
  } time_info_t;

  // ---------------------------------------------------------------------------
  // Timed events
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [WAVE_W-1:0] wave;
    logic [AMP_W-1:0] amplitude;
    logic [FRAME_PHASE_W-1:0] frame_phase;
  } trigger_payload_t;

  localparam int EVENT_PAYLOAD_W = $bits(trigger_payload_t);

  typedef struct packed {
    event_id_t id;
    deadline_t deadline;
    phase_t phase;
    logic [PERIOD_W-1:0] period;
    logic [EVENT_PAYLOAD_W-1:0] payload;
  } event_t;

  typedef struct packed {
    logic valid;
    logic [WAVE_W-1:0] wave;
    logic [AMP_W-1:0] amplitude;
    logic [FRAME_PHASE_W-1:0] frame_phase;
    phase_t fine_delay;
    logic late;
  } trigger_t;

  typedef struct packed {
    logic valid;
    event_id_t id;
  } cancel_t;

  // ---------------------------------------------------------------------------
  // Sequencer to router and barrier
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SRC_KIND_LOCAL  = 2'd0,
    SRC_KIND_REMOTE = 2'd1,
    SRC_KIND_PARITY = 2'd2
  } source_kind_e;

  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    source_kind_e kind;
    logic [CHANNEL_W-1:0] index;
    logic [SERIAL_W-1:0] serial;
    deadline_t not_before;
  } arm_req_t;

  typedef struct packed {
    logic valid;
    logic [PARITY_W-1:0] unit;
    logic [N_CHANNELS-1:0] local_mask;
    logic [N_CHANNELS-1:0] remote_mask;
    deadline_t not_before;
  } parity_arm_t;

  // Request slot state returned to the sequencer
  typedef struct packed {
    logic filled;
    logic [STATE_W-1:0] state;
    result_flags_t flags;
  } slot_status_t;

  typedef struct packed {
    logic waiting;
    logic active;
    logic [N_SEQUENCERS-1:0] mask;
    timestamp_t cursor;
    phase_t cursor_phase;
    deadline_t timeout_at;
  } barrier_req_t;

  typedef struct packed {
    logic release_now;
    logic broken;
    timestamp_t cursor;
    phase_t cursor_phase;
  } barrier_rsp_t;

  // ---------------------------------------------------------------------------
  // Instruction set
  // ---------------------------------------------------------------------------

  typedef enum logic [5:0] {
    OP_NOP = 6'h00,
    OP_HALT = 6'h01,
    OP_JUMP = 6'h02,
    OP_BRANCH = 6'h03,
    OP_DBNZ = 6'h04,
    OP_ALU = 6'h08,
    OP_ALUI = 6'h09,
    OP_ADVANCE = 6'h10,
    OP_ADVANCE_R = 6'h11,
    OP_CURSOR_SYNC = 6'h12,
    OP_PLAY = 6'h18,
    OP_ACQUIRE = 6'h19,
    OP_CANCEL = 6'h1a,
    OP_FRAME_ADD = 6'h20,
    OP_FRAME_ADD_R = 6'h21,
    OP_ARM = 6'h28,
    OP_ARM_PARITY = 6'h29,
    OP_WAIT = 6'h2a,
    OP_BARRIER = 6'h30
  } opcode_e;

  typedef enum logic [3:0] {
    ALU_ADD = 4'h0,
    ALU_SUB = 4'h1,
    ALU_AND = 4'h2,
    ALU_OR  = 4'h3,
    ALU_XOR = 4'h4,
    ALU_SHL = 4'h5,
    ALU_SHR = 4'h6,
    ALU_SRA = 4'h7
  } alu_func_e;

  typedef enum logic [3:0] {
    COND_EQ = 4'h0,
    COND_NE = 4'h1,
    COND_LT = 4'h2,
    COND_GE = 4'h3,
    COND_LTU = 4'h4,
    COND_GEU = 4'h5,
    COND_MASK_EQ = 4'h6,
    COND_MASK_NE = 4'h7
  } branch_cond_e;

  typedef struct packed {
    opcode_e op;
    logic [57:12] unused;
    logic [PC_W-1:0] target;
  } instr_jump_t;

  typedef struct packed {
    opcode_e op;
    branch_cond_e cond;
    logic [3:0] rs;
    logic [3:0] rt;
    logic [15:0] mask;
    logic [15:0] value;
    logic [13:12] unused;
    logic [PC_W-1:0] target;
  } instr_branch_t;

  typedef struct packed {
    opcode_e op;
    logic [3:0] unused_hi;
    logic [3:0] rs;
    logic [49:12] unused;
    logic [PC_W-1:0] target;
  } instr_dbnz_t;

  typedef struct packed {
    opcode_e op;
    alu_func_e func;
    logic [3:0] rd;
    logic [3:0] rs;
    logic [3:0] rt;
    logic [41:0] unused;
  } instr_alu_t;

  typedef struct packed {
    opcode_e op;
    alu_func_e func;
    logic [3:0] rd;
    logic [3:0] rs;
    logic [45:32] unused;
    logic [31:0] imm;
  } instr_alui_t;

  typedef struct packed {
    opcode_e op;
    logic [57:54] unused_hi;
    logic [3:0] rs;
    logic [49:35] unused;
    phase_t phase;
    logic [31:0] cycles;
  } instr_advance_t;

  typedef struct packed {
    opcode_e op;
    logic [WAVE_W-1:0] wave;
    logic [AMP_W-1:0] amplitude;
    logic [FRAME_SEL_W-1:0] frame;
    event_id_t id;
    logic [3:0] period_reg;
    logic pred_enable;
    logic pred_negate;
    logic [3:0] pred_reg;
    logic [STATE_W-1:0] pred_state;
    logic [9:0] offset;
  } instr_play_t;

  typedef struct packed {
    opcode_e op;
    logic [SERIAL_W-1:0] serial;
    logic [LENGTH_W-1:0] length;
    logic [BASE_W-1:0] base;
    event_id_t id;
    logic [3:0] period_reg;
    logic arm_enable;
    logic [SLOT_W-1:0] arm_slot;
    logic [11:0] offset;
    logic [7:0] unused;
  } instr_acquire_t;

  typedef struct packed {
    opcode_e op;
    event_id_t id;
    logic cancel_acquire;
    logic cancel_trigger;
    logic [47:0] unused;
  } instr_cancel_t;

  typedef struct packed {
    opcode_e op;
    logic [FRAME_SEL_W-1:0] frame;
    logic [55:54] unused_hi;
    logic [3:0] rs;
    logic [49:16] unused;
    logic [FRAME_PHASE_W-1:0] imm;
  } instr_frame_t;

  typedef struct packed {
    opcode_e op;
    logic [SLOT_W-1:0] slot;
    source_kind_e kind;
    logic [CHANNEL_W-1:0] index;
    logic [SERIAL_W-1:0] serial;
    logic [44:32] unused;
    logic [31:0] offset;
  } instr_arm_t;

  typedef struct packed {
    opcode_e op;
    logic [PARITY_W-1:0] unit;
    logic [SLOT_W-1:0] slot;
    logic [3:0] rs;
    logic [3:0] rt;
    logic [45:16] unused;
    logic [15:0] offset;
  } instr_arm_parity_t;

  typedef struct packed {
    opcode_e op;
    logic [SLOT_W-1:0] slot;
    logic [3:0] rd;
    logic [STATE_W-1:0] default_state;
    logic [49:32] unused;
    logic [31:0] timeout;
  } instr_wait_t;

  typedef struct packed {
    opcode_e op;
    logic [57:54] unused_hi;
    logic [3:0] rs;
    logic [49:42] unused_mid;
    logic [3:0] rd;
    logic [37:32] unused;
    logic [31:0] timeout;
  } instr_barrier_t;

  typedef enum logic [2:0] {
    SEQ_IDLE = 3'd0,
    SEQ_RUNNING = 3'd1,
    SEQ_WAITING = 3'd2,
    SEQ_BARRIER = 3'd3,
    SEQ_DONE = 3'd4,
    SEQ_HALTED = 3'd5,
    SEQ_RESET = 3'd6
  } seq_status_e;

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } bus_resp_e;

  // One access at a time. req.valid is a one-cycle command to the unit
  // whose window sel names; the unit answers with one rsp.ack pulse later.
  typedef struct packed {
    logic valid;
    logic write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } reg_req_t;

  typedef struct packed {
    logic ack;
    bus_resp_e resp;
    logic [REG_DATA_W-1:0] rdata;
  } reg_rsp_t;

  // Register windows
  localparam logic [REG_ADDR_W-1:0] WIN_GLOBAL = 24'h00_0000;
  localparam logic [REG_ADDR_W-1:0] WIN_TIMEBASE = 24'h00_1000;
  localparam logic [REG_ADDR_W-1:0] WIN_INGRESS = 24'h00_2000;
  localparam logic [REG_ADDR_W-1:0] WIN_NCO = 24'h00_3000;
  localparam logic [REG_ADDR_W-1:0] WIN_READOUT = 24'h00_4000;
  localparam logic [REG_ADDR_W-1:0] WIN_ROUTER = 24'h00_5000;
  localparam logic [REG_ADDR_W-1:0] WIN_LINK = 24'h00_6000;
  localparam logic [REG_ADDR_W-1:0] WIN_DMA = 24'h00_7000;
  localparam logic [REG_ADDR_W-1:0] WIN_CAPTURE = 24'h00_8000;
  localparam logic [REG_ADDR_W-1:0] WIN_SEQUENCER = 24'h01_0000;
  localparam logic [REG_ADDR_W-1:0] WIN_IMEM = 24'h10_0000;
  localparam logic [REG_ADDR_W-1:0] WIN_WEIGHTS = 24'h20_0000;
  localparam logic [REG_ADDR_W-1:0] WIN_CAPTURE_DATA = 24'h30_0000;

  localparam int INGRESS_STRIDE = 'h100;
  localparam int NCO_STRIDE = 'h20;
  localparam int READOUT_STRIDE = 'h80;
  localparam int SEQUENCER_STRIDE = 'h1000;
  localparam int IMEM_STRIDE = 'h8000;
  localparam int WEIGHTS_STRIDE = 'h1000;

  // Interrupt causes
  typedef enum int unsigned {
    IRQ_NOTIFY = 0,
    IRQ_SEQ_DONE = 1,
    IRQ_SEQ_HALT = 2,
    IRQ_SYNC_ALARM = 3,
    IRQ_LATE = 4,
    IRQ_INGRESS = 5,
    IRQ_BARRIER = 6,
    IRQ_DMA_ERROR = 7,
    IRQ_LINK = 8,
    IRQ_RECORD_DROP = 9
  } irq_cause_e;

  localparam int N_IRQ_CAUSES = 10;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Serial-number compare of deadlines: a is at or after b
  function automatic logic time_reached(deadline_t a, deadline_t b);
    deadline_t diff;
    diff = a - b;
    return !diff[DEADLINE_W-1];
  endfunction

  // Even parity per instruction byte
  function automatic logic [INSTR_PARITY_W-1:0] instr_parity(logic [INSTR_W-1:0] word);
    logic [INSTR_PARITY_W-1:0] parity;
    for (int b = 0; b < INSTR_PARITY_W; b++) begin
      parity[b] = ^word[b*8+:8];
    end
    return parity;
  endfunction

endpackage
