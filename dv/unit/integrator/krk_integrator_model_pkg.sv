// Integrator and discriminator reference model

package krk_integrator_model_pkg;
  import krk_pkg::*;

  typedef bit [127:0] word_t;

  localparam longint Forever = 64'sh3fff_ffff_ffff_ffff;
  localparam longint OpenAfterTake = longint'(SAMPLE_TO_INTEGRATOR);
  localparam longint ResultDelay = longint'(INTEGRATOR_LATENCY);
  localparam int Contexts = 2;
  localparam int BookGap = 3;
  localparam int ProductFraction = 7;

  // Pacing of refused and retired results
  localparam longint PaceGap = 10;
  localparam int PaceOwed = 1;
  localparam int PaceAhead = ACQ_ORDER_DEPTH - 3;

  // Serial-number compare of 32-bit cycles: a is at or after b
  function automatic bit reached(bit [31:0] a, bit [31:0] b);
    bit [31:0] diff = a - b;
    return !diff[31];
  endfunction

  // Multiply a mixer sample by a weight and drop the mixer's fraction bits
  function automatic longint product(int sample, longint weight);
    return (longint'(sample) * weight) >>> ProductFraction;
  endfunction

  // A deadline lies more than ACQ_LEAD and at most 2^31 cycles after a timestamp
  function automatic bit far_ahead(bit [31:0] deadline, bit [31:0] now);
    bit [31:0] ahead = deadline - now;
    return ahead > ACQ_LEAD && ahead <= 32'h8000_0000;
  endfunction

  // One state of a weight word and the cycles in which a window can read it
  class weight_version;
    word_t value;
    bit [3:0] known;
    longint from_cycle;
    longint until_cycle;
  endclass

  // Weight memory as the host wrote it, with the uncertainty of each write
  class weight_store;
    weight_version versions[WEIGHT_WORD_DEPTH][$];

    function weight_version latest(int word);
      if (versions[word].size() == 0) return null;
      return versions[word][versions[word].size()-1];
    endfunction

    // A write may reach the memory from the cycle after its request
    function void write_issue(int index, bit [31:0] data, longint cycle);
      int word = index / WEIGHTS_PER_WORD;
      int lane = index % WEIGHTS_PER_WORD;
      weight_version previous = latest(word);
      weight_version version = new();
      version.value = previous == null ? '0 : previous.value;
      version.known = previous == null ? '0 : previous.known;
      version.value[lane*32+:32] = data;
      version.known[lane] = 1'b1;
      version.from_cycle = cycle + 1;
      version.until_cycle = Forever;
      versions[word].push_back(version);
    endfunction

    // The old word can be read until the cycle before the answer
    function void write_ack(int index, longint cycle);
      int word = index / WEIGHTS_PER_WORD;
      int count = versions[word].size();
      if (count >= 2) versions[word][count-2].until_cycle = cycle - 1;
      while (versions[word].size() > 1 && versions[word][0].until_cycle < cycle - 8192) begin
        void'(versions[word].pop_front());
      end
    endfunction

    function bit read_value(int index, output bit [31:0] data);
      weight_version version = latest(index / WEIGHTS_PER_WORD);
      int lane = index % WEIGHTS_PER_WORD;
      data = '0;
      if (version == null || !version.known[lane]) return 1'b0;
      data = version.value[lane*32+:32];
      return 1'b1;
    endfunction

    function void candidates(int word, longint first, longint last, ref word_t list[$],
                             ref bit [3:0] known);
      list.delete();
      known = '1;
      foreach (versions[word][v]) begin
        if (versions[word][v].from_cycle <= last && versions[word][v].until_cycle >= first) begin
          list.push_back(versions[word][v].value);
          known &= versions[word][v].known;
        end
      end
    endfunction
  endclass

  // An acquire as the integrator holds it
  class window_model;
    bit refused;
    bit retired;
    longint retire_cycle;
    int loads;
    bit [1:0] take_epoch;
    bit [OPEN_TIME_W-1:0] take_time;
    int context_id;
    bit [SERIAL_W-1:0] serial;
    bit [31:0] deadline;
    int length;
    int base;
    bit acq_late;
    longint accept_cycle;
    int order_id;
    longint open_cycle = -1;
    longint last_cycle = -1;
    bit [OPEN_TIME_W-1:0] open_time;
    bit [1:0] epoch;
    bit taint;
    bit invalid;
    bit sync;
    bit late;
    bit due;
    bit word_wait;
    longint word_after;
    longint word_ready = -1;
    int sample_i[$];
    int sample_q[$];
  endclass

  class integrator_model;
    int channel;
    weight_store weights;
    window_model order[$];
    window_model contexts[Contexts][$];
    int next_order_id;
    bit alive;
    int failures;

    // Timestamp history for the sample tags
    bit [63:0] now_ring[8];
    bit [1:0] epoch_ring[8];
    bit load_ring[8];
    longint ring_cycle[8];

    // Expectations for the current cycle
    bit exp_ready;
    bit [Contexts-1:0] exp_busy;
    int exp_count;
    window_model exp_result;
    bit exp_error_valid;
    error_event_t exp_error;
    bit next_error_valid;
    error_event_t next_error;

    // Weight slot rotation, which starts in the first cycle after reset
    longint rotation_origin;
    bit [Contexts-1:0] retired_now;

    // Records owed to the record path and the cycle of the last result
    int owed;
    longint last_result_cycle;

    // Sums of the first word combination of the last window matched
    longint first_i;
    longint first_q;

    // Booking record for the tests
    int booked_context[$];
    int refused_count;
    int retired_count;
    int stranded_count;

    function new(int channel_index);
      channel = channel_index;
      weights = new();
      for (int s = 0; s < 8; s++) ring_cycle[s] = -100;
      clear();
    endfunction

    function void clear();
      order.delete();
      for (int c = 0; c < Contexts; c++) contexts[c].delete();
      alive = 1'b0;
      owed = 0;
      last_result_cycle = -Forever;
      next_error_valid = 1'b0;
      for (int s = 0; s < 8; s++) load_ring[s] = 1'b0;
    endfunction

    function void fail(string text);
      failures++;
      $display("FAIL model: %s", text);
    endfunction

    function bit [2:0] ring_slot(longint cycle);
      return 3'(cycle);
    endfunction

    function bit tag_known(longint cycle);
      return ring_cycle[ring_slot(cycle-OpenAfterTake)] == cycle - OpenAfterTake;
    endfunction

    function bit [63:0] tag_now(longint cycle);
      return now_ring[ring_slot(cycle-OpenAfterTake)];
    endfunction

    function bit [1:0] tag_epoch(longint cycle);
      return epoch_ring[ring_slot(cycle-OpenAfterTake)];
    endfunction

    function bit tag_jump(longint cycle);
      return tag_known(cycle) && load_ring[ring_slot(cycle-OpenAfterTake)];
    endfunction

    function int held();
      return order.size();
    endfunction

    // A window result is complete, or will be within ACQ_ORDER_DEPTH - 1 cycles
    function bit window_near();
      for (int c = 0; c < Contexts; c++) begin
        foreach (contexts[c][w]) begin
          window_model window = contexts[c][w];
          if (window.open_cycle >= 0 && (window.last_cycle >= 0 ||
              window.length - window.sample_i.size() <= PaceAhead)) begin
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    // Record the cycle's timestamp and state the outputs of the cycle
    function void begin_cycle(longint cycle, time_info_t time_info, bit in_reset, bit acq_valid,
                              int credit);
      bit [2:0] slot = ring_slot(cycle);
      bit taking;
      bit paced_go;
      if (in_reset) begin
        clear();
        rotation_origin = cycle + 1;
      end
      now_ring[slot] = time_info.now;
      epoch_ring[slot] = time_info.epoch;
      load_ring[slot] = time_info.load && !in_reset;
      ring_cycle[slot] = cycle;

      exp_ready = alive && order.size() < ACQ_ORDER_DEPTH;
      taking = acq_valid && exp_ready;
      if (time_info.load && !in_reset) begin
        foreach (order[w]) if (order[w].loads < LOAD_COUNT_MAX) order[w].loads++;
      end
      for (int c = 0; c < Contexts; c++) exp_busy[c] = contexts[c].size() != 0;
      exp_count = order.size();
      exp_error_valid = next_error_valid;
      exp_error = next_error;
      next_error_valid = 1'b0;
      exp_result = null;
      paced_go = (owed <= PaceOwed && cycle - last_result_cycle >= PaceGap) || window_near();
      if (order.size() != 0) begin
        window_model head = order[0];
        if (head.retired ? head.retire_cycle < cycle && !taking && paced_go :
            head.refused ? head.accept_cycle < cycle && paced_go :
            head.last_cycle >= 0 && head.last_cycle + ResultDelay <= cycle) begin
          exp_result = head;
        end
      end
      if (!in_reset) begin
        if (credit > owed) fail($sformatf("credit of %0d with %0d owed", credit, owed));
        owed -= credit;
        if (exp_result != null) begin
          owed++;
          last_result_cycle = cycle;
        end
      end
      if (exp_result != null && exp_result.retired) begin
        next_error_valid = 1'b1;
        next_error.valid = 1'b1;
        next_error.source = '{unit: SRC_INTEGRATOR, index: CHANNEL_W'(channel)};
        next_error.cause = ERR_ACQUIRE_RETIRED;
        next_error.detail = ERROR_DETAIL_W'({exp_result.serial, exp_result.deadline});
      end
    endfunction

    function bit [31:0] window_end(window_model window);
      bit [31:0] first = window.open_cycle >= 0 ? window.open_time[31:0] : window.deadline;
      return first + window.length;
    endfunction

    // Every window of the other context older than the newest one of this
    // context has opened and ends BookGap cycles before the deadline
    function bit older_clear(int context_id, bit [31:0] deadline);
      int other = 1 - context_id;
      int newest = contexts[context_id][contexts[context_id].size()-1].order_id;
      foreach (contexts[other][w]) begin
        window_model window = contexts[other][w];
        if (window.order_id < newest && (window.open_cycle < 0 ||
            !reached(deadline - BookGap, window_end(window)))) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // Retire the waiting windows that a load in the previous cycle left far
    // ahead. A window that takes the place of a retired run window has no
    // first weight word and reads it again.
    function void retire(longint cycle, bit [31:0] load_time);
      for (int c = 0; c < Contexts; c++) begin
        window_model kept[$];
        bit run_seen = 1'b0;
        bit run_retired = 1'b0;
        foreach (contexts[c][w]) begin
          window_model window = contexts[c][w];
          bit is_run = !run_seen && window.last_cycle < 0;
          if (window.last_cycle < 0) run_seen = 1'b1;
          if (window.open_cycle < 0 && window.accept_cycle < cycle &&
              far_ahead(window.deadline, load_time)) begin
            window.retired = 1'b1;
            window.retire_cycle = cycle;
            window.sync = 1'b1;
            window.epoch = window.take_epoch;
            window.open_time = window.take_time;
            retired_count++;
            retired_now[c] = 1'b1;
            if (is_run) run_retired = 1'b1;
          end else begin
            if (run_retired && window.last_cycle < 0) begin
              window.word_wait = 1'b1;
              window.word_after = cycle;
              window.word_ready = -1;
              run_retired = 1'b0;
            end
            kept.push_back(window);
          end
        end
        contexts[c] = kept;
      end
    endfunction

    // Context A reads first words in slot 2 of the rotation and B in slot 3
    function bit first_word_slot(longint cycle, int context_id);
      return (cycle - rotation_origin) % 4 == 64'(Contexts + context_id);
    endfunction

    function bit [31:0] newest_end(int context_id);
      return window_end(contexts[context_id][contexts[context_id].size()-1]);
    endfunction

    function int not_ended(int context_id);
      int count = 0;
      foreach (contexts[context_id][w]) if (contexts[context_id][w].last_cycle < 0) count++;
      return count;
    endfunction

    // Take an acquire: book a context or refuse it
    function void acquire(longint cycle, acq_event_t event_in, time_info_t time_info);
      window_model window = new();
      bit length_ok;
      bit [Contexts-1:0] busy;
      bit [Contexts-1:0] bookable;
      int pick = -1;

      window.serial = event_in.payload.serial;
      window.deadline = event_in.deadline;
      window.length = int'(event_in.payload.length);
      window.base = int'(event_in.payload.base);
      window.acq_late = event_in.late;
      window.accept_cycle = cycle;
      window.loads = int'(time_info.load);
      begin
        bit [63:0] now = time_info.now;
        bit [31:0] ahead = window.deadline - now[31:0];
        bit [63:0] full = now + {{32{ahead[31]}}, ahead};
        window.take_epoch = time_info.epoch;
        window.take_time = full[OPEN_TIME_W-1:0];
      end
      length_ok = window.length >= WINDOW_MIN && window.length <= WINDOW_MAX &&
          window.base * 4 + window.length <= WEIGHT_DEPTH;

      // Held at the port across a backward load: retired as it is taken
      if (!time_info.load && far_ahead(window.deadline, time_info.now[31:0])) begin
        window.retired = 1'b1;
        window.retire_cycle = cycle;
        window.sync = 1'b1;
        window.epoch = window.take_epoch;
        window.open_time = window.take_time;
        booked_context.push_back(-1);
        retired_count++;
        stranded_count++;
        order.push_back(window);
        return;
      end

      for (int c = 0; c < Contexts; c++) busy[c] = contexts[c].size() != 0;
      for (int c = 0; c < Contexts; c++) begin
        bookable[c] = 1'b0;
        if (!busy[c]) begin
          bookable[c] = 1'b1;
        end else if (not_ended(c) <= 1 && reached(window.deadline, newest_end(c))) begin
          bookable[c] = older_clear(c, window.deadline);
        end
      end
      if (!busy[0]) pick = 0;
      else if (!busy[1]) pick = 1;
      else if (bookable[0]) pick = 0;
      else if (bookable[1]) pick = 1;

      if (length_ok && pick >= 0) begin
        window.refused = 1'b0;
        window.context_id = pick;
        window.order_id = next_order_id++;
        contexts[pick].push_back(window);
        booked_context.push_back(pick);
      end else begin
        window.refused = 1'b1;
        window.epoch = window.take_epoch;
        window.open_time = window.take_time;
        booked_context.push_back(-1);
        refused_count++;
        next_error_valid = 1'b1;
        next_error.valid = 1'b1;
        next_error.source = '{unit: SRC_INTEGRATOR, index: CHANNEL_W'(channel)};
        next_error.cause = ERR_ACQUIRE_REFUSED;
        next_error.detail = ERROR_DETAIL_W'({window.serial, window.deadline});
      end
      order.push_back(window);
    endfunction

    // Open windows, integrate the sample and let the finished result go
    function void end_cycle(longint cycle, cplx_sample_t sample, bit in_reset);
      bit [63:0] tag = tag_now(cycle);
      if (in_reset) begin
        clear();
        return;
      end
      retired_now = '0;
      if (load_ring[ring_slot(cycle-1)] && ring_cycle[ring_slot(cycle-1)] == cycle - 1) begin
        bit [63:0] load_now = now_ring[ring_slot(cycle-1)];
        retire(cycle, load_now[31:0]);
      end
      for (int c = 0; c < Contexts; c++) begin
        window_model target = null;
        window_model earlier = null;

        // A deadline stays reached from the first sample that may open the
        // window and has reached it
        foreach (contexts[c][w]) begin
          window_model window = contexts[c][w];
          if (window.open_cycle < 0 && cycle >= window.accept_cycle + OpenAfterTake &&
              tag_known(cycle) && reached(tag[31:0], window.deadline)) begin
            window.due = 1'b1;
          end
        end

        foreach (contexts[c][w]) begin
          if (contexts[c][w].last_cycle < 0) begin
            target = contexts[c][w];
            break;
          end
          earlier = contexts[c][w];
        end
        // Read the first word again in a free slot
        if (target != null && target.word_wait && target.word_ready < 0 &&
            cycle > target.word_after && !retired_now[c] && first_word_slot(cycle, c)) begin
          target.word_ready = cycle + 2;
        end

        if (target != null && target.open_cycle < 0 && target.due &&
            (earlier == null || order[0] == earlier) &&
            (!target.word_wait || (target.word_ready >= 0 && cycle >= target.word_ready))) begin
          target.open_cycle = cycle;
          target.open_time = tag[OPEN_TIME_W-1:0];
          target.epoch = tag_epoch(cycle);
          target.late = target.acq_late || tag[31:0] != target.deadline;
        end
        foreach (contexts[c][w]) begin
          if (contexts[c][w].last_cycle < 0 && cycle >= contexts[c][w].accept_cycle +
              OpenAfterTake && tag_jump(cycle)) begin
            contexts[c][w].sync = 1'b1;
          end
        end
        if (target != null && target.open_cycle >= 0) begin
          target.sample_i.push_back(int'(sample.i));
          target.sample_q.push_back(int'(sample.q));
          target.taint |= sample.taint;
          target.invalid |= !sample.valid;
          if (target.sample_i.size() == target.length) target.last_cycle = cycle;
        end
      end
      if (exp_result != null) begin
        void'(order.pop_front());
        if (!exp_result.refused && !exp_result.retired) begin
          if (contexts[exp_result.context_id].size() == 0 ||
              contexts[exp_result.context_id][0] != exp_result) begin
            fail("result left ahead of its context");
          end else begin
            void'(contexts[exp_result.context_id].pop_front());
          end
        end
      end
      alive = 1'b1;
    endfunction

    // Match the accumulators against every word version the window could read
    function bit accumulators_match(window_model window, longint acc_i, longint acc_q);
      longint fixed_i = 0;
      longint fixed_q = 0;
      longint part_i[$][$];
      longint part_q[$][$];
      int combos = 1;
      int words = (window.length + 3) / 4;
      first_i = 0;
      first_q = 0;
      for (int k = 0; k < words; k++) begin
        word_t list[$];
        bit [3:0] known;
        longint sums_i[$];
        longint sums_q[$];
        weights.candidates(window.base + k, window.accept_cycle, window.open_cycle + 4 * k, list,
                           known);
        if (list.size() == 0) begin
          fail($sformatf("weight word %0d was never written", window.base + k));
          return 1'b0;
        end
        foreach (list[v]) begin
          longint sum_i = 0;
          longint sum_q = 0;
          for (int lane = 0; lane < 4 && 4 * k + lane < window.length; lane++) begin
            int n = 4 * k + lane;
            longint wi = longint'($signed(list[v][lane*32+:16]));
            longint wq = longint'($signed(list[v][lane*32+16+:16]));
            if (!known[lane]) fail($sformatf("weight %0d was never written", 4 * (window.base + k) + lane));
            sum_i += product(window.sample_i[n], wi) - product(window.sample_q[n], wq);
            sum_q += product(window.sample_i[n], wq) + product(window.sample_q[n], wi) + 1;
          end
          sums_i.push_back(sum_i);
          sums_q.push_back(sum_q);
        end
        if (list.size() == 1) begin
          fixed_i += sums_i[0];
          fixed_q += sums_q[0];
        end else begin
          part_i.push_back(sums_i);
          part_q.push_back(sums_q);
          combos *= list.size();
        end
      end
      if (combos > 4096) begin
        fail("too many weight versions in one window");
        return 1'b0;
      end
      for (int combo = 0; combo < combos; combo++) begin
        longint total_i = fixed_i;
        longint total_q = fixed_q;
        int rest = combo;
        foreach (part_i[p]) begin
          total_i += part_i[p][rest%part_i[p].size()];
          total_q += part_q[p][rest%part_q[p].size()];
          rest /= part_i[p].size();
        end
        if (total_i >= 64'sd1 <<< 47 || total_i < -(64'sd1 <<< 47) ||
            total_q >= 64'sd1 <<< 47 || total_q < -(64'sd1 <<< 47)) begin
          fail("window sum does not fit the 48-bit accumulators");
        end
        if (combo == 0) begin
          first_i = total_i;
          first_q = total_q;
        end
        if (total_i == acc_i && total_q == acc_q) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // Discriminator arithmetic in 64 bits
  function automatic longint scale(longint acc, int shift, ref bit clip);
    longint value = shift == 0 ? acc : (acc + (64'sd1 <<< (shift - 1))) >>> shift;
    if (value > 64'sd8388607) begin
      clip = 1'b1;
      return 64'sd8388607;
    end
    if (value < -64'sd8388608) begin
      clip = 1'b1;
      return -64'sd8388608;
    end
    return value;
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic result_t discriminate(window_result_t window, disc_params_t params);
    result_t result;
    bit clip = 1'b0;
    longint i = scale(longint'(window.acc_i), int'(params.shift), clip);
    longint q = scale(longint'(window.acc_q), int'(params.shift), clip);
    longint u;
    longint v;
    longint t0 = longint'(params.threshold0);
    longint t1 = longint'(params.threshold1);
    longint margin = longint'(params.margin);
    if (window.flags.refused) begin
      i = 0;
      q = 0;
      clip = 1'b0;
    end
    u = (longint'(params.m00) * i + longint'(params.m01) * q) >>> COEF_FRAC;
    v = (longint'(params.m10) * i + longint'(params.m11) * q) >>> COEF_FRAC;
    result = '0;
    result.valid = 1'b1;
    result.tag = window.tag;
    result.epoch = window.epoch;
    result.loads = window.loads;
    result.open_time = window.open_time;
    result.flags = window.flags;
    result.flags.clip = clip;
    result.state = u < t0 ? 2'd0 : v < t1 ? 2'd1 : 2'd2;
    if (magnitude(u - t0) < margin || (result.state != 0 && magnitude(v - t1) < margin)) begin
      result.flags.erasure = 1'b1;
    end
    if (window.flags.refused) begin
      result.state = 2'd0;
      result.flags.erasure = 1'b1;
    end
    result.i = IQ_W'(i);
    result.q = IQ_W'(q);
    return result;
  endfunction

endpackage
