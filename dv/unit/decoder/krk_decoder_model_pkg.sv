// Decoder reference model

package krk_decoder_model_pkg;

  import krk_pkg::*;
  import krk_decoder_pkg::*;

  localparam int NumChannels = N_CHANNELS;
  localparam int NumMembers = 2 * NumChannels;

  // Inputs of one cycle, the table port aside
  typedef struct {
    logic reset;
    bus_result_t member[NumMembers];
    bus_result_t last[NumMembers];
    decoder_config_t settings;
    logic arm_valid;
    decode_arm_t arm;
    epoch_t epoch;
    logic load;
    logic cancel;
    logic clear_reference;
  } stimulus_t;

  // Outputs of one cycle. A correction or reference built from a table entry
  // that was never written is unknown.
  typedef struct packed {
    logic armed;
    logic busy;
    decoder_slot_t slot;
    decode_event_t decode;
    syndrome_t reference_value;
    logic correction_known;
    logic reference_known;
  } outputs_t;

  typedef struct packed {
    logic armed;
    logic [SYNDROME_W-1:0] pending;
    syndrome_t syndrome;
    logic erasure;
    result_flags_t flags;
    logic [SERIAL_W-1:0] serial;
    logic first_round;
    epoch_t epoch;
    deadline_t not_before;
    load_count_t loads;
  } collection_t;

  // One decode between its last member and the bus slot
  typedef struct packed {
    logic valid;
    syndrome_t syndrome;
    syndrome_t address;
    logic difference;
    result_flags_t flags;
    epoch_t epoch;
    deadline_t not_before;
    load_count_t loads;
    correction_t correction;
    syndrome_t flip;
    logic known;
  } decode_t;

  // Loads seen so far, saturating
  function automatic load_count_t count_load(load_count_t loads, logic load);
    return load && loads != load_count_t'(LOAD_COUNT_MAX) ? loads + 1'b1 : loads;
  endfunction

  // Pairs of the sequencers that the chip has
  function automatic correction_t present(correction_t correction);
    correction_t keep;
    keep = '0;
    for (int s = 0; s < N_SEQUENCERS; s++) begin
      keep[PAIR_W*s+:PAIR_W] = '1;
    end
    return correction & keep;
  endfunction

  function automatic int member_of(decoder_source_t source);
    return source.remote ? NumChannels + int'(source.channel) : int'(source.channel);
  endfunction

  // Router's kept results as the decoder gets them. A load drops everything
  // kept before its cycle; in the load cycle itself only the result that
  // entered in the cycle before is shown, with the load counted.
  class result_keeper;
    bus_result_t kept[NumMembers];
    logic kept_valid[NumMembers];
    logic entered[NumMembers];

    function new();
      reset();
    endfunction

    function void reset();
      for (int m = 0; m < NumMembers; m++) begin
        kept[m] = '0;
        kept_valid[m] = 1'b0;
        entered[m] = 1'b0;
      end
    endfunction

    function void view(logic load, output bus_result_t last[NumMembers]);
      for (int m = 0; m < NumMembers; m++) begin
        last[m] = kept[m];
        last[m].loads = count_load(kept[m].loads, load);
        last[m].valid = load ? entered[m] : kept_valid[m];
      end
    endfunction

    function void update(bus_result_t member[NumMembers], logic load);
      for (int m = 0; m < NumMembers; m++) begin
        kept_valid[m] = kept_valid[m] && !load;
        if (member[m].valid) begin
          kept[m] = member[m];
          kept_valid[m] = 1'b1;
        end
        entered[m] = member[m].valid;
      end
    endfunction
  endclass

  class decoder_model;
    collection_t collection;
    decode_t read_stage;
    decode_t select_stage;
    decode_t slot_stage;
    syndrome_t reference_value;
    logic reference_known;

    // Table, unknown until written, and the write hold
    correction_t corrections[TABLE_DEPTH];
    syndrome_t flips[TABLE_DEPTH];
    bit correction_written[TABLE_DEPTH];
    bit flip_written[TABLE_DEPTH];
    logic [REG_DATA_W-1:0] hold;

    // Event counts, for the checks at the end of a test
    int unsigned arms;
    int unsigned decodes;
    int unsigned erased_decodes;
    int unsigned reference_changes;
    int unsigned collections_cancelled;
    int unsigned decodes_cancelled;
    int unsigned taken_kept;
    int unsigned taken_member;
    int unsigned serial_rejects;
    int unsigned epoch_rejects;
    int unsigned load_rejects;
    int unsigned time_rejects;
    int unsigned table_reads;
    int unsigned table_writes;

    function new();
      for (int n = 0; n < TABLE_DEPTH; n++) begin
        corrections[n] = '0;
        flips[n] = '0;
        correction_written[n] = 1'b0;
        flip_written[n] = 1'b0;
      end
      reset();
      arms = 0;
      decodes = 0;
      erased_decodes = 0;
      reference_changes = 0;
      collections_cancelled = 0;
      decodes_cancelled = 0;
      taken_kept = 0;
      taken_member = 0;
      serial_rejects = 0;
      epoch_rejects = 0;
      load_rejects = 0;
      time_rejects = 0;
      table_reads = 0;
      table_writes = 0;
    endfunction

    // The table keeps its contents through a reset
    function void reset();
      collection = '0;
      read_stage = '0;
      select_stage = '0;
      slot_stage = '0;
      reference_value = '0;
      reference_known = 1'b1;
      hold = '0;
    endfunction

    function logic idle();
      return !collection.armed && !read_stage.valid && !select_stage.valid;
    endfunction

    function automatic logic qualifies(bus_result_t result);
      return result.valid && result.serial == collection.serial
          && result.epoch == collection.epoch
          && result.loads < load_count_t'(LOAD_COUNT_MAX)
          && time_reached(result.open_cycle, collection.not_before);
    endfunction

    // Count why a result of the source was passed over
    function void count_reject(bus_result_t result);
      if (!result.valid) return;
      if (result.serial != collection.serial) serial_rejects++;
      else if (result.epoch != collection.epoch) epoch_rejects++;
      else if (result.loads >= load_count_t'(LOAD_COUNT_MAX)) load_rejects++;
      else time_rejects++;
    endfunction

    // Table port: the value read, or zero for a write
    function logic [REG_DATA_W-1:0] table_access(table_request_t request, output bit known);
      int unsigned n;
      correction_t correction;
      n = int'(request.entry);
      correction = present(corrections[n]);
      known = 1'b1;
      if (request.write) begin
        table_writes++;
        case (request.word)
          TABLE_WORD_LOW: hold = request.wdata;
          TABLE_WORD_HIGH: begin
            corrections[n] = {request.wdata, hold};
            correction_written[n] = 1'b1;
          end
          TABLE_WORD_FLIP: begin
            flips[n] = request.wdata[SYNDROME_W-1:0];
            flip_written[n] = 1'b1;
          end
          default: ;
        endcase
        return '0;
      end
      table_reads++;
      case (request.word)
        TABLE_WORD_LOW: begin
          known = correction_written[n];
          return correction[CORRECTION_HALF_W-1:0];
        end
        TABLE_WORD_HIGH: begin
          known = correction_written[n];
          return correction[CORRECTION_W-1:CORRECTION_HALF_W];
        end
        TABLE_WORD_FLIP: begin
          known = flip_written[n];
          return REG_DATA_W'(flips[n]);
        end
        default: return '0;
      endcase
    endfunction

    // Outputs of this cycle, then the state for the next
    function outputs_t step(stimulus_t in);
      outputs_t out;
      logic kill;
      logic complete;
      decode_t next_read;
      decode_t next_select;
      decode_t next_slot;

      out = '0;
      if (in.reset) begin
        reset();
        return out;
      end

      // Outputs from the state
      out.armed = collection.armed;
      out.busy = read_stage.valid || select_stage.valid;
      out.reference_value = reference_value;
      out.reference_known = reference_known;
      out.correction_known = 1'b1;
      if (slot_stage.valid) begin
        out.slot.valid = 1'b1;
        out.slot.correction = slot_stage.correction;
        out.slot.flags = slot_stage.flags;
        out.slot.epoch = slot_stage.epoch;
        out.slot.loads = count_load(slot_stage.loads, in.load);
        out.slot.open_cycle = slot_stage.not_before;
        out.decode.valid = 1'b1;
        out.decode.syndrome = slot_stage.syndrome;
        out.decode.address = slot_stage.address;
        out.decode.correction = slot_stage.correction;
        out.decode.flags = slot_stage.flags;
        out.decode.epoch = slot_stage.epoch;
        out.decode.not_before = slot_stage.not_before;
        out.correction_known = slot_stage.known;
      end

      // A cancel or an arm ends the decode of the current arm up to r + 2
      kill = in.cancel || in.arm_valid;

      // Collect the first qualifying result of each pending source
      complete = 1'b0;
      if (collection.armed) begin
        collection.loads = count_load(collection.loads, in.load);
        for (int b = 0; b < SYNDROME_W; b++) begin
          if (collection.pending[b]) begin
            int m;
            bus_result_t taken;
            logic found;
            m = member_of(in.settings.sources[b]);
            found = 1'b1;
            if (qualifies(in.last[m])) begin
              taken = in.last[m];
              taken_kept++;
            end else if (qualifies(in.member[m])) begin
              taken = in.member[m];
              taken_member++;
            end else begin
              found = 1'b0;
              count_reject(in.member[m]);
            end
            if (found) begin
              collection.pending[b] = 1'b0;
              collection.syndrome[b] = taken.state == STATE_W'(1);
              collection.erasure |= taken.state[1] || taken.flags.erasure;
              collection.flags |= taken.flags;
            end
          end
        end
        complete = collection.pending == '0 && !kill;
      end

      // Address in r, rows read in r + 1, entry selected in r + 2
      next_read = '0;
      if (complete) begin
        next_read.valid = 1'b1;
        next_read.syndrome = collection.syndrome;
        next_read.difference = in.settings.difference;
        if (!in.settings.difference) begin
          next_read.address = collection.syndrome;
        end else if (collection.first_round) begin
          next_read.address = collection.syndrome & in.settings.first_mask;
        end else begin
          next_read.address = collection.syndrome ^ reference_value;
        end
        next_read.flags = collection.flags;
        next_read.flags.erasure = collection.erasure;
        next_read.epoch = collection.epoch;
        next_read.not_before = collection.not_before;
        next_read.loads = collection.loads;
        next_read.known = reference_known || !in.settings.difference || collection.first_round;
        decodes++;
        if (collection.erasure) erased_decodes++;
      end

      next_select = '0;
      if (read_stage.valid && !kill) begin
        int unsigned n;
        n = int'(read_stage.address);
        next_select = read_stage;
        next_select.loads = count_load(read_stage.loads, in.load);
        next_select.correction = present(corrections[n]);
        next_select.flip = flips[n];
        next_select.known = read_stage.known && correction_written[n];
        next_select.known &= flip_written[n] || !read_stage.difference;
      end

      next_slot = '0;
      if (select_stage.valid && !kill) begin
        next_slot = select_stage;
        next_slot.loads = count_load(select_stage.loads, in.load);
        if (select_stage.difference && !select_stage.flags.erasure) begin
          syndrome_t updated;
          updated = select_stage.syndrome ^ select_stage.flip;
          if (updated != reference_value) reference_changes++;
          reference_value = updated;
          reference_known = select_stage.known;
        end
      end

      if (kill) begin
        if (collection.armed && !complete) collections_cancelled++;
        if (read_stage.valid || select_stage.valid) decodes_cancelled++;
      end

      read_stage = next_read;
      select_stage = next_select;
      slot_stage = next_slot;

      if (in.clear_reference) begin
        reference_value = '0;
        reference_known = 1'b1;
      end

      // Arm, cancel or disarm on completion. A cancel and an arm in one cycle
      // leave the decoder disarmed, as for a parity unit.
      if (in.cancel) begin
        collection = '0;
      end else if (in.arm_valid) begin
        collection = '0;
        collection.armed = 1'b1;
        for (int b = 0; b < SYNDROME_W; b++) begin
          collection.pending[b] = in.settings.sources[b].enable;
        end
        collection.serial = in.arm.serial;
        collection.first_round = in.arm.first_round;
        collection.epoch = in.epoch;
        collection.not_before = in.arm.not_before;
        collection.loads = count_load('0, in.load);
        arms++;
      end else if (complete) begin
        collection.armed = 1'b0;
        collection.pending = '0;
      end
      return out;
    endfunction

  endclass

endpackage
