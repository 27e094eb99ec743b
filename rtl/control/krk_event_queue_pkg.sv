// Timed event queue definitions

package krk_event_queue_pkg;

  // Destination of a queue: pulse-trigger port or integrator acquire port
  typedef enum logic {
    QUEUE_TRIGGER = 1'b0,
    QUEUE_ACQUIRE = 1'b1
  } queue_kind_e;

endpackage
