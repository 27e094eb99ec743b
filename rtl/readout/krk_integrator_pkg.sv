// Integrator internal types

package krk_integrator_pkg;

  localparam int N_CONTEXTS = 2;
  localparam int CONTEXT_W = 1;
  localparam int ORDER_SEQ_W = 4;
  localparam int ORDER_COUNT_W = $clog2(krk_pkg::ACQ_ORDER_DEPTH + 1);
  localparam int WORD_W = 2 * krk_pkg::WEIGHT_W * krk_pkg::WEIGHTS_PER_WORD;
  localparam int WORD_ADDR_W = $clog2(krk_pkg::WEIGHT_WORD_DEPTH);
  localparam int LANE_W = $clog2(krk_pkg::WEIGHTS_PER_WORD);
  localparam int PRODUCT_W = krk_pkg::MIX_W - krk_pkg::MIX_FRACTION + krk_pkg::WEIGHT_W;

  // A window may open on the port sample of the cycle its acquire was taken
  localparam int OPEN_AGE = krk_pkg::SAMPLE_TO_INTEGRATOR;
  localparam int AGE_W = $clog2(OPEN_AGE + 1);

  // A booked window opens on time only when every older window of the other
  // context has opened and ends this many cycles before its deadline. The
  // older result has then left when the predecessor in its own context must
  // be first in line.
  localparam int BOOK_GAP = 3;

  // A refused or retired result leaves at least PACE_GAP cycles after the
  // previous result and only while its channel owes at most PACE_OWED records
  // to the record path staging
  localparam int PACE_GAP = 10;
  localparam int PACE_GAP_W = $clog2(PACE_GAP + 1);
  localparam int PACE_OWED = 1;

  // A window with this many samples left has its result complete in seven
  // cycles, one for each result that the order store can hold ahead of it
  localparam int PACE_AHEAD = krk_pkg::ACQ_ORDER_DEPTH - 3;

  // Seven results on their way to the record path, one arriving and a full
  // staging
  localparam int OWED_MAX = krk_pkg::RECORD_STAGE_DEPTH + 8;
  localparam int OWED_W = $clog2(OWED_MAX + 1);

  // Held windows of a context: ended, running or waiting, and booked
  localparam int N_HELD = 3;
  localparam int HELD_PEND = 0;
  localparam int HELD_RUN = 1;
  localparam int HELD_BOOK = 2;

  typedef logic [krk_pkg::OPEN_TIME_W-1:0] open_time_t;

  // Timestamp, epoch and load strobe of a sample at the integrator port
  typedef struct packed {
    open_time_t now;
    krk_pkg::epoch_t epoch;
    logic load;
  } sample_tag_t;

  // Accepted acquire waiting in a context
  typedef struct packed {
    krk_pkg::deadline_t deadline;
    krk_pkg::deadline_t end_time;
    logic [krk_pkg::LENGTH_W-1:0] length;
    logic [krk_pkg::BASE_W-1:0] base;
    logic [krk_pkg::SERIAL_W-1:0] serial;
    logic late;
    logic [ORDER_SEQ_W-1:0] seq;
  } window_t;

  // Order store entry, one per acquire taken
  typedef struct packed {
    logic refused;
    logic retired;
    logic [CONTEXT_W-1:0] context_id;
    logic [ORDER_SEQ_W-1:0] seq;
    logic [krk_pkg::SERIAL_W-1:0] serial;
    krk_pkg::epoch_t epoch;
    krk_pkg::load_count_t loads;
    open_time_t open_time;
  } order_entry_t;

  // Result fields of a window, apart from the accumulators
  typedef struct packed {
    logic [krk_pkg::SERIAL_W-1:0] serial;
    krk_pkg::epoch_t epoch;
    open_time_t open_time;
    logic taint;
    logic invalid;
    logic sync;
    logic late;
  } window_meta_t;

  typedef struct packed {
    logic valid;
    logic opened;
    logic [ORDER_SEQ_W-1:0] seq;
    krk_pkg::deadline_t end_time;
  } held_window_t;

  // Context state seen by the booking logic
  typedef struct packed {
    logic busy;
    logic book_free;
    krk_pkg::deadline_t newest_end;
    logic [ORDER_SEQ_W-1:0] newest_seq;
    held_window_t [N_HELD-1:0] held;
  } context_status_t;

  // Serial-number order of two acquire sequence numbers: a was taken after b
  function automatic logic seq_after(logic [ORDER_SEQ_W-1:0] a, logic [ORDER_SEQ_W-1:0] b);
    logic [ORDER_SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[ORDER_SEQ_W-1] && diff != '0;
  endfunction

  // Count a load into a saturating load count
  function automatic krk_pkg::load_count_t count_load(krk_pkg::load_count_t loads, logic load);
    if (load && loads != krk_pkg::load_count_t'(krk_pkg::LOAD_COUNT_MAX)) begin
      return loads + 1'b1;
    end
    return loads;
  endfunction

  // Half the deadline range, the largest distance a deadline can lie ahead
  localparam krk_pkg::deadline_t DEADLINE_HALF = {1'b1, {(krk_pkg::DEADLINE_W - 1) {1'b0}}};

  // A deadline lies more than ACQ_LEAD and at most DEADLINE_HALF cycles after
  // the given timestamp. Exactly DEADLINE_HALF counts as ahead because such a
  // deadline never reads as reached.
  function automatic logic far_ahead(krk_pkg::deadline_t deadline, krk_pkg::deadline_t now);
    krk_pkg::deadline_t ahead;
    ahead = deadline - now;
    return ahead > krk_pkg::DEADLINE_W'(krk_pkg::ACQ_LEAD) && ahead <= DEADLINE_HALF;
  endfunction

endpackage
