// Timed event queue definitions

package krk_event_queue_pkg;

  import krk_pkg::*;

  // Destination of a queue: pulse-trigger port or integrator acquire port
  typedef enum logic {
    QUEUE_TRIGGER = 1'b0,
    QUEUE_ACQUIRE = 1'b1
  } queue_kind_e;

  localparam int QUEUE_COUNT_W = QUEUE_PTR_W + 1;

  // Queue state shown in the sequencer register window
  typedef struct packed {
    logic [QUEUE_COUNT_W-1:0] count;
    logic head_valid;
    deadline_t head_deadline;
    phase_t head_phase;
    logic [REG_DATA_W-1:0] late_count;
    logic [REG_DATA_W-1:0] cancel_miss;
  } queue_status_t;

  // Counter clears from the register window
  typedef struct packed {
    logic late_clear;
    logic cancel_miss_clear;
  } queue_control_t;

endpackage
