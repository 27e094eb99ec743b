// Router reference model

package krk_router_model_pkg;

  import krk_pkg::*;

  localparam int NumChannels = N_CHANNELS;
  localparam int NumSequencers = N_SEQUENCERS;
  localparam int NumParity = N_PARITY;
  localparam int NumSlots = N_REQ_SLOTS;
  localparam int NumSources = 2 * NumChannels + NumParity;

  // Inputs of one cycle
  typedef struct {
    logic reset;
    time_info_t time_info;
    result_t local_result[NumChannels];
    result_t remote_result[NumChannels];
    logic link_gap;
    arm_req_t arm[NumSequencers];
    parity_arm_t parity_arm[NumSequencers];
    logic release_valid[NumSequencers];
    logic [SLOT_W-1:0] release_slot[NumSequencers];
    logic soft_reset[NumSequencers];
    reg_req_t reg_req;
  } stimulus_t;

  // A result as a request sees it
  typedef struct packed {
    logic valid;
    logic [SERIAL_W-1:0] serial;
    logic [STATE_W-1:0] state;
    result_flags_t flags;
    epoch_t epoch;
    load_count_t loads;
    deadline_t open_cycle;
    result_t full;
  } seen_t;

  typedef struct packed {
    logic armed;
    logic known_source;
    int unsigned source;
    logic any_serial;
    logic [SERIAL_W-1:0] serial;
    epoch_t epoch;
    deadline_t not_before;
    slot_status_t status;
  } request_t;

  typedef struct packed {
    logic armed;
    logic starting;
    logic [2*NumChannels-1:0] waiting_for;
    deadline_t not_before;
    epoch_t epoch;
    load_count_t loads;
    logic parity;
    logic erasure;
    result_flags_t flags;
  } parity_unit_t;

  function automatic seen_t seen_of(result_t result);
    seen_t seen;
    seen.valid = result.valid;
    seen.serial = result.tag[SERIAL_W-1:0];
    seen.state = result.state;
    seen.flags = result.flags;
    seen.epoch = result.epoch;
    seen.loads = result.loads;
    seen.open_cycle = result.open_time[DEADLINE_W-1:0];
    seen.full = result;
    return seen;
  endfunction

  // Loads seen so far, saturating
  function automatic load_count_t count_load(load_count_t loads, logic load);
    return load && loads != load_count_t'(LOAD_COUNT_MAX) ? loads + 1'b1 : loads;
  endfunction

  function automatic logic at_or_after(deadline_t a, deadline_t b);
    deadline_t distance;
    distance = a - b;
    return distance[DEADLINE_W-1] == 1'b0;
  endfunction

  class router_model;

    // Results on the bus this cycle, entered at the router one cycle before
    seen_t entered[NumSources];
    // Last result of every source, as of the end of the previous cycle
    seen_t kept[NumSources];
    request_t requests[NumSequencers][NumSlots];
    parity_unit_t parity_units[NumParity];
    logic bound[NumParity];
    logic [SEQ_W-1:0] owner[NumParity];
    logic [NumChannels-1:0] remote_record_enable;
    result_record_t snapshot;
    int unsigned snapshot_channel;
    logic snapshot_valid;
    reg_rsp_t response;
    result_t local_out[NumChannels];
    result_t remote_out[NumChannels];

    // Event counts, for coverage checks at the end of the test
    int unsigned fills_on_bus;
    int unsigned fills_at_arm;
    int unsigned parity_results;
    int unsigned parity_erasures;
    int unsigned stale_rejects;
    int unsigned epoch_rejects;
    int unsigned load_rejects;
    int unsigned gaps_marked;

    function new();
      reset();
      fills_on_bus = 0;
      fills_at_arm = 0;
      parity_results = 0;
      parity_erasures = 0;
      stale_rejects = 0;
      epoch_rejects = 0;
      load_rejects = 0;
      gaps_marked = 0;
    endfunction

    function void reset();
      for (int b = 0; b < NumSources; b++) begin
        entered[b] = '0;
        kept[b] = '0;
      end
      for (int s = 0; s < NumSequencers; s++) begin
        for (int k = 0; k < NumSlots; k++) begin
          requests[s][k] = '0;
        end
      end
      for (int u = 0; u < NumParity; u++) begin
        parity_units[u] = '0;
        bound[u] = 1'b0;
        owner[u] = '0;
      end
      remote_record_enable = '0;
      snapshot_valid = 1'b0;
      snapshot_channel = 0;
      snapshot = '0;
      response = '0;
      for (int c = 0; c < NumChannels; c++) begin
        local_out[c]  = '0;
        remote_out[c] = '0;
      end
    endfunction

    // Qualifying rule of a request
    function automatic logic qualifies(seen_t seen, logic any_serial, logic [SERIAL_W-1:0] serial,
                                       epoch_t epoch, deadline_t not_before);
      return seen.valid && (any_serial || seen.serial == serial) && seen.epoch == epoch
          && seen.loads != load_count_t'(LOAD_COUNT_MAX) && at_or_after(seen.open_cycle, not_before);
    endfunction

    function automatic result_record_t record_of(seen_t seen);
      result_record_t record;
      record = '0;
      if (seen.valid) begin
        record.rtype = REC_RESULT;
        record.tag = seen.full.tag;
        record.state = seen.full.state;
        record.flags = seen.full.flags;
        record.epoch = seen.full.epoch;
        record.i = seen.full.i;
        record.q = seen.full.q;
        record.open_time = seen.full.open_time;
      end
      return record;
    endfunction

    // Register access, answered in the next cycle
    function void access (reg_req_t request, seen_t now_kept[NumSources]);
      logic [11:0] offset;
      logic [REG_DATA_W-1:0] words[4];
      result_record_t record;
      int unsigned channel;
      int unsigned word;
      response = '0;
      if (!request.valid) return;
      offset = request.addr[11:0];
      response.ack = 1'b1;
      response.resp = RESP_OKAY;
      if (offset < 12'h010 && offset[1:0] == 2'b00) begin
        int unsigned unit = int'(offset[3:2]);
        response.rdata = '0;
        response.rdata[8] = bound[unit];
        response.rdata[4:0] = owner[unit];
        if (request.write) begin
          bound[unit] = request.wdata[8];
          owner[unit] = request.wdata[4:0];
        end
      end else if (offset == 12'h020) begin
        response.rdata = 32'(remote_record_enable);
        if (request.write) begin
          remote_record_enable = request.wdata[NumChannels-1:0];
        end
      end else if (offset >= 12'h100 && offset < 12'h300 && offset[1:0] == 2'b00) begin
        channel = (int'(offset) - 'h100) / 16;
        word = int'(offset[3:2]);
        record = channel < NumChannels ? record_of(now_kept[channel]) : '0;
        if (!request.write) begin
          if (word == 0) begin
            snapshot = record;
            snapshot_channel = channel;
            snapshot_valid = 1'b1;
          end else if (snapshot_valid && snapshot_channel == channel) begin
            record = snapshot;
          end
          for (int w = 0; w < 4; w++) begin
            words[w] = record[32*w+:32];
          end
          response.rdata = words[word];
        end
      end else begin
        response.resp = RESP_DECERR;
      end
      if (request.write) begin
        response.rdata = '0;
      end
    endfunction

    // Advance one cycle with the inputs of that cycle
    function void step(stimulus_t in);
      seen_t now_kept [NumSources];
      logic  accepted [ NumParity];
      logic  cancelled[ NumParity];
      seen_t completed[ NumParity];

      if (in.reset) begin
        reset();
        return;
      end

      // Parity arms come only from the bound owner, never in its reset
      // An owner that names an absent sequencer binds the unit to none
      for (int u = 0; u < NumParity; u++) begin
        int unsigned s = int'(owner[u]);
        logic owned;
        owned = bound[u] && s < NumSequencers;
        accepted[u] = 1'b0;
        cancelled[u] = 1'b0;
        if (owned) begin
          accepted[u] = in.parity_arm[s].valid && int'(in.parity_arm[s].unit) == u
              && !in.soft_reset[s];
          cancelled[u] = in.soft_reset[s];
        end
      end

      // Kept results include the one entering now; a load or a parity re-arm drops them
      for (int b = 0; b < NumSources; b++) begin
        now_kept[b] = entered[b].valid ? entered[b] : kept[b];
        if (in.time_info.load) begin
          now_kept[b] = '0;
        end
        if (b >= 2 * NumChannels && accepted[b-2*NumChannels]) begin
          now_kept[b] = '0;
        end
      end

      // Request slots
      for (int s = 0; s < NumSequencers; s++) begin
        for (int k = 0; k < NumSlots; k++) begin
          request_t r;
          r = requests[s][k];
          if (in.soft_reset[s]) begin
            r = '0;
          end else if (in.arm[s].valid && int'(in.arm[s].slot) == k) begin
            r = '0;
            r.armed = 1'b1;
            r.serial = in.arm[s].serial;
            r.epoch = in.time_info.epoch;
            r.not_before = in.arm[s].not_before;
            case (in.arm[s].kind)
              SRC_KIND_LOCAL: begin
                r.known_source = int'(in.arm[s].index) < NumChannels;
                r.source = int'(in.arm[s].index);
              end
              SRC_KIND_REMOTE: begin
                r.known_source = int'(in.arm[s].index) < NumChannels;
                r.source = NumChannels + int'(in.arm[s].index);
              end
              SRC_KIND_PARITY: begin
                r.known_source = int'(in.arm[s].index) < NumParity;
                r.source = 2 * NumChannels + int'(in.arm[s].index);
                r.any_serial = 1'b1;
              end
              default: r.known_source = 1'b0;
            endcase
            r.status.flags.link_gap = in.link_gap;
            if (r.known_source && qualifies(
                    now_kept[r.source], r.any_serial, r.serial, r.epoch, r.not_before
                )) begin
              r.status = '0;
              r.status.filled = 1'b1;
              r.status.state = now_kept[r.source].state;
              r.status.flags = now_kept[r.source].flags;
              fills_at_arm++;
            end
          end else if (in.release_valid[s] && int'(in.release_slot[s]) == k) begin
            r = '0;
          end else if (r.armed && !r.status.filled && r.known_source) begin
            seen_t seen = entered[r.source];
            seen.loads = count_load(seen.loads, in.time_info.load);
            if (qualifies(seen, r.any_serial, r.serial, r.epoch, r.not_before)) begin
              r.status = '0;
              r.status.filled = 1'b1;
              r.status.state = seen.state;
              r.status.flags = seen.flags;
              fills_on_bus++;
            end else begin
              if (seen.valid && (r.any_serial || seen.serial == r.serial)) begin
                if (seen.epoch != r.epoch) epoch_rejects++;
                else if (seen.loads == load_count_t'(LOAD_COUNT_MAX)) load_rejects++;
                else stale_rejects++;
              end
              if (in.link_gap) begin
                if (!r.status.flags.link_gap) gaps_marked++;
                r.status.flags.link_gap = 1'b1;
              end
            end
          end else if (r.armed && !r.status.filled && in.link_gap) begin
            r.status.flags.link_gap = 1'b1;
          end
          requests[s][k] = r;
        end
      end

      // Parity parity_units collect from the results entering the router now
      for (int u = 0; u < NumParity; u++) begin
        parity_unit_t p;
        p = parity_units[u];
        completed[u] = '0;
        if (p.armed) begin
          p.loads = count_load(p.loads, in.time_info.load);
          for (int m = 0; m < 2 * NumChannels; m++) begin
            seen_t member;
            logic  found;
            found  = 1'b0;
            member = '0;
            if (p.waiting_for[m]) begin
              seen_t from_kept = now_kept[m];
              seen_t from_input = seen_of(
                  m < NumChannels ? in.local_result[m] : in.remote_result[m-NumChannels]
              );
              // A load drops the kept results, but one on the bus now is
              // still tested in the first armed cycle, with the load counted
              if (in.time_info.load) begin
                from_kept = entered[m];
                from_kept.loads = count_load(from_kept.loads, 1'b1);
              end
              if (p.starting && qualifies(from_kept, 1'b1, '0, p.epoch, p.not_before)) begin
                member = from_kept;
                found  = 1'b1;
              end else if (qualifies(from_input, 1'b1, '0, p.epoch, p.not_before)) begin
                member = from_input;
                found  = 1'b1;
              end
            end
            if (found) begin
              p.waiting_for[m] = 1'b0;
              if (member.state == 2'd1) p.parity = !p.parity;
              if (member.state == 2'd2 || member.flags.erasure) p.erasure = 1'b1;
              p.flags = p.flags | member.flags;
            end
          end
          p.starting = 1'b0;
          if (p.waiting_for == '0 && !accepted[u] && !cancelled[u]) begin
            completed[u].valid = 1'b1;
            completed[u].state = {1'b0, p.parity};
            completed[u].flags = p.flags;
            completed[u].flags.erasure = p.erasure;
            completed[u].epoch = p.epoch;
            completed[u].loads = p.loads;
            completed[u].open_cycle = p.not_before;
            p.armed = 1'b0;
            parity_results++;
            if (p.erasure) parity_erasures++;
          end
        end
        if (cancelled[u]) begin
          p = '0;
        end else if (accepted[u]) begin
          int unsigned s = int'(owner[u]);
          p = '0;
          p.armed = 1'b1;
          p.starting = 1'b1;
          p.waiting_for = {in.parity_arm[s].remote_mask, in.parity_arm[s].local_mask};
          p.not_before = in.parity_arm[s].not_before;
          p.epoch = in.time_info.epoch;
          p.loads = count_load('0, in.time_info.load);
        end
        parity_units[u] = p;
      end

      // Registers see the kept local results of this cycle
      access (in.reg_req, now_kept);

      // Results enter the bus in the next cycle
      for (int c = 0; c < NumChannels; c++) begin
        entered[c] = seen_of(in.local_result[c]);
        entered[NumChannels+c] = seen_of(in.remote_result[c]);
        local_out[c] = in.local_result[c];
        remote_out[c] = in.remote_result[c];
      end
      for (int u = 0; u < NumParity; u++) begin
        entered[2*NumChannels+u] = completed[u];
      end
      kept = now_kept;
    endfunction

  endclass

endpackage
