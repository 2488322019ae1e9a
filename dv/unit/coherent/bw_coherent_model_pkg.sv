// Coherent averaging reference model

package bw_coherent_model_pkg;

  localparam int BINS = 1024;
  localparam int DIRECTIONS = 64;
  localparam int TABLE_SLOTS = 16;
  localparam int BODY_BEATS = 128;
  localparam int K_MAX = 8;
  localparam int CORDIC_STEPS = 16;
  localparam int REF_ENTRIES = 4;
  localparam int REF_FRACTION = 8;

  localparam int EMPTY = 0;
  localparam int ACCUMULATING = 1;
  localparam int READY = 2;

  localparam int MODE_OFF = 0;
  localparam int MODE_FIXED = 1;
  localparam int MODE_TRACK = 2;

  typedef struct {
    logic [255:0] data;
    bit           first;
    bit           last;
  } beat_t;

  // Fields of a period entry that the unit reads at a window start
  typedef struct {
    bit              enable;
    int              k_field;
    int              mode;
    int              kp;
    int              ki;
    bit [31:0]       seed;
    int              gate;
    bit              locked_enable;
    int              locked_kp;
    int              locked_ki;
    bit              ref_enable;
    int              ref_shift;
    bit              slot_enable[TABLE_SLOTS];
    int              slot_hi[TABLE_SLOTS];
    bit              invalid;
    bit              brk;
    bit [15:0]       mask;
    int unsigned     period;
    longint unsigned timestamp;
  } entry_t;

  // Lock detector
  typedef struct {
    bit locked;
    int below_run;
    int above_run;
  } lock_t;

  // Arithmetic shift of a signed value
  function automatic longint shift_right(longint value, int amount);
    return value >>> amount;
  endfunction

  // Sign extension of the low bits of a value
  function automatic longint signed_bits(longint value, int width);
    longint mask = (longint'(1) << width) - 1;
    longint low = value & mask;
    return (low >= (longint'(1) << (width - 1))) ? low - (longint'(1) << width) : low;
  endfunction

  // Both values in the signed range of the given width
  function automatic bit both_fit(longint value_i, longint value_q, int width);
    longint limit = longint'(1) << (width - 1);
    return value_i >= -limit && value_i < limit && value_q >= -limit && value_q < limit;
  endfunction

  // Gate estimate of a reference's magnitude, max + min / 2
  function automatic longint gate_estimate(longint b_i, longint b_q);
    longint magnitude_i = (b_i < 0) ? -b_i : b_i;
    longint magnitude_q = (b_q < 0) ? -b_q : b_q;
    longint estimate_i = magnitude_i + (magnitude_q >> 1);
    longint estimate_q = magnitude_q + (magnitude_i >> 1);
    return (estimate_i > estimate_q) ? estimate_i : estimate_q;
  endfunction

  // Angle of a 48-bit sum in units of 2^-16 turn
  function automatic int cordic_angle(longint sum_i, longint sum_q);
    int     table_t[CORDIC_STEPS];
    int     n = 0;
    int     up = 0;
    longint x;
    longint y;
    longint z = 0;
    for (int i = 0; i < CORDIC_STEPS; i++) begin
      table_t[i] = int'(65536.0 * $atan(2.0 ** (-i)) / (2.0 * 3.14159265358979323846));
    end

    // Normalize to 23 bits, down for large sums and up for small ones
    while (!both_fit(shift_right(sum_i, n), shift_right(sum_q, n), 23)) n++;
    if (n == 0) begin
      while (up < 22 && both_fit(sum_i <<< up, sum_q <<< up, 22)) up++;
    end
    x = shift_right(sum_i, n) <<< up;
    y = shift_right(sum_q, n) <<< up;

    // Fold the left half plane
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 32768;
    end

    // Vectoring steps
    for (int i = 0; i < CORDIC_STEPS; i++) begin
      longint next_x;
      longint next_y;
      if (y >= 0) begin
        next_x = x + shift_right(y, i);
        next_y = y - shift_right(x, i);
        z = z + table_t[i];
      end else begin
        next_x = x - shift_right(y, i);
        next_y = y + shift_right(x, i);
        z = z - table_t[i];
      end
      x = next_x;
      y = next_y;
    end
    return int'(signed_bits(z, 16));
  endfunction

  class coherent_model;
    int                     slots;
    int                     cos_table           [      BINS];
    int                     sin_table           [      BINS];

    // Directions
    int                     state               [DIRECTIONS];
    int                     count               [DIRECTIONS];
    int                     k                   [DIRECTIONS];
    int                     previous_k          [DIRECTIONS];
    bit                     reference           [DIRECTIONS];
    int unsigned            first_period        [DIRECTIONS];
    int unsigned            last_period         [DIRECTIONS];
    longint unsigned        first_timestamp     [DIRECTIONS];
    longint unsigned        last_timestamp      [DIRECTIONS];
    bit              [31:0] last_frequency      [DIRECTIONS];
    int                     last_mode           [DIRECTIONS];
    bit                     last_locked         [DIRECTIONS];
    int                     accumulator_i       [DIRECTIONS] [       BINS];
    int                     accumulator_q       [DIRECTIONS] [       BINS];

    // Long-term reference entries
    bit                     ref_valid           [DIRECTIONS] [REF_ENTRIES];
    int                     ref_bin             [DIRECTIONS] [REF_ENTRIES];
    longint                 ref_value_i         [DIRECTIONS] [REF_ENTRIES];
    longint                 ref_value_q         [DIRECTIONS] [REF_ENTRIES];
    int                     ref_count           [DIRECTIONS] [REF_ENTRIES];

    // Tracker
    bit              [31:0] theta;
    bit              [31:0] frequency;
    bit                     tracking_before;
    bit                     scheduled_valid     [         2];
    int                     scheduled_error     [         2];
    lock_t                  lock;
    int                     last_error;
    bit              [15:0] previous_mask;
    int                     phase_index;

    // Counters
    int unsigned            blocks;
    int unsigned            observed;
    int unsigned            skipped;
    int unsigned            aborted;
    int unsigned            errors_applied;
    int unsigned            errors_narrow;
    int unsigned            contributions;
    longint unsigned        gate_compared;
    longint unsigned        gate_passed;
    int unsigned            small_sums;
    longint unsigned        ref_compared;
    int unsigned            ref_taken;
    int unsigned            ref_freed;

    // Results of the latest window start
    bit                     window_has_error;
    longint                 window_sum_i;
    longint                 window_sum_q;
    int                     window_error;
    int                     added_directions    [         $];
    int                     completed_directions[         $];

    function new(int slots);
      this.slots = slots;
      for (int r = 0; r < BINS; r++) begin
        real angle = 2.0 * 3.14159265358979323846 * r / 4096.0;
        cos_table[r] = int'(32767.0 * $cos(angle));
        sin_table[r] = int'(32767.0 * $sin(angle));
      end
      for (int d = 0; d < DIRECTIONS; d++) begin
        for (int j = 0; j < BINS; j++) begin
          accumulator_i[d][j] = 0;
          accumulator_q[d][j] = 0;
        end
      end
      reset();
    endfunction

    function void reset();
      for (int d = 0; d < DIRECTIONS; d++) begin
        state[d] = EMPTY;
        count[d] = 0;
        k[d] = 0;
        previous_k[d] = 0;
        reference[d] = 0;
      end
      clear_entries();
      theta = 0;
      frequency = 0;
      tracking_before = 0;
      scheduled_valid[0] = 0;
      scheduled_valid[1] = 0;
      lock = '{0, 0, 0};
      last_error = 0;
      previous_mask = 0;
      blocks = 0;
      observed = 0;
      skipped = 0;
      aborted = 0;
    endfunction

    function void clear_entries();
      for (int d = 0; d < DIRECTIONS; d++) begin
        for (int e = 0; e < REF_ENTRIES; e++) ref_valid[d][e] = 0;
      end
    endfunction

    // Entry of a direction that holds a bin, or -1
    function int find_entry(int d, int j);
      for (int e = 0; e < REF_ENTRIES; e++) begin
        if (ref_valid[d][e] && ref_bin[d][e] == j) return e;
      end
      return -1;
    endfunction

    // Lowest free entry of a direction, or -1
    function int free_entry(int d);
      for (int e = 0; e < REF_ENTRIES; e++) begin
        if (!ref_valid[d][e]) return e;
      end
      return -1;
    endfunction

    // Cosine and sine of a phase index, from the quarter table
    function void phasor(int index, output int c, output int sn);
      int r = index % 1024;
      case (index / 1024)
        0: begin
          c  = cos_table[r];
          sn = sin_table[r];
        end
        1: begin
          c  = -sin_table[r];
          sn = cos_table[r];
        end
        2: begin
          c  = -cos_table[r];
          sn = -sin_table[r];
        end
        default: begin
          c  = sin_table[r];
          sn = -cos_table[r];
        end
      endcase
    endfunction

    // Lock state after one final error
    function automatic lock_t lock_after(lock_t current, int error, bit tracking, int threshold,
                                         int count_setting);
      lock_t after = current;
      int    needed = (count_setting == 0) ? 1 : count_setting;
      int    magnitude = (error < 0) ? -error : error;
      if (!tracking) return after;
      if (magnitude < threshold) begin
        after.below_run++;
        after.above_run = 0;
        if (after.below_run >= needed) after.locked = 1;
      end else begin
        after.above_run++;
        after.below_run = 0;
        if (after.above_run >= needed) after.locked = 0;
      end
      return after;
    endfunction

    // An error becomes final; returns 1 when the tracker loses lock
    function bit finalize_error(int error, bit tracking, int threshold, int count_setting);
      lock_t after = lock_after(lock, error, tracking, threshold, count_setting);
      bit    unlock = lock.locked && !after.locked;
      lock = after;
      last_error = error;
      return unlock;
    endfunction

    // One window start with the window that follows it
    function void window_start(entry_t entry, int data_i[][BINS], int data_q[][BINS]);
      int     mode = (entry.mode == 3) ? MODE_OFF : entry.mode;
      bit     apply_valid;
      int     apply_error;
      int     c;
      int     sn;
      longint sum_i = 0;
      longint sum_q = 0;
      bit     passed = 0;
      bit     narrow = entry.locked_enable && lock.locked;
      int     kp = narrow ? entry.locked_kp : entry.kp;
      int     ki = narrow ? entry.locked_ki : entry.ki;

      added_directions.delete();
      completed_directions.delete();

      // Abort on a break or a lane mask change
      if (entry.brk || entry.mask != previous_mask) begin
        for (int d = 0; d < DIRECTIONS; d++) begin
          if (state[d] == ACCUMULATING) begin
            state[d] = EMPTY;
            aborted++;
          end
          reference[d] = 0;
        end
        clear_entries();
      end
      previous_mask = entry.mask;

      // Errors not yet applied are dropped at a break
      if (entry.brk) begin
        scheduled_valid[0] = 0;
        scheduled_valid[1] = 0;
      end
      apply_valid = scheduled_valid[0];
      apply_error = scheduled_error[0];
      scheduled_valid[0] = scheduled_valid[1];
      scheduled_error[0] = scheduled_error[1];
      scheduled_valid[1] = 0;

      // Advance the tracker
      case (mode)
        MODE_OFF: theta = 0;
        MODE_FIXED: begin
          frequency = entry.seed;
          theta = theta + frequency;
        end
        default: begin
          if (!tracking_before) begin
            frequency = entry.seed;
            theta = theta + frequency;
          end else if (apply_valid) begin
            bit [31:0] scaled = {apply_error[15:0], 16'd0};
            frequency = frequency + 32'($signed(scaled) >>> ki);
            theta = theta + frequency + 32'($signed(scaled) >>> kp);
            errors_applied++;
            errors_narrow += narrow;
          end else begin
            theta = theta + frequency;
          end
        end
      endcase
      tracking_before = (mode == MODE_TRACK);
      if (mode != MODE_TRACK) lock = '{0, 0, 0};

      // Phasor of the window
      phase_index = ((theta + 32'h0008_0000) >> 20) % 4096;
      phasor(phase_index, c, sn);

      // Observations in slot order
      for (int s = 0; s < slots; s++) begin
        int d;
        bit first;
        bit contributes;
        int shift;
        if (!entry.enable || entry.invalid || !entry.slot_enable[s]) continue;
        d = 16 * entry.slot_hi[s] + s;
        if (state[d] == READY) begin
          skipped++;
          continue;
        end
        first = (state[d] == EMPTY);
        if (first) begin
          state[d] = ACCUMULATING;
          count[d] = 0;
          k[d] = (entry.k_field > K_MAX) ? K_MAX : entry.k_field;
          first_period[d] = entry.period;
          first_timestamp[d] = entry.timestamp;
          blocks++;
        end

        // Phase detector scale of the stored sum
        contributes = reference[d];
        if (contributes) begin
          int m = first ? (1 << previous_k[d]) : count[d];
          int q = 0;
          while ((2 << q) <= m) q++;
          shift = q + 2;
        end

        // De-rotate, compare and add every bin
        for (int j = 0; j < BINS; j++) begin
          longint x_i = data_i[s][j];
          longint x_q = data_q[s][j];
          int r_i = int'((x_i * c + x_q * sn + 16384) >>> 15);
          int r_q = int'((x_q * c - x_i * sn + 16384) >>> 15);
          if (contributes && entry.ref_enable) begin
            longint a_i = r_i >>> 1;
            longint a_q = r_q >>> 1;
            int e = find_entry(d, j);
            if (e >= 0) begin
              // Compare with the entry, then move it towards this bin
              longint c_i = ref_value_i[d][e] >>> REF_FRACTION;
              longint c_q = ref_value_q[d][e] >>> REF_FRACTION;
              int step_shift = (ref_count[d][e] + 1 < entry.ref_shift) ?
                  ref_count[d][e] + 1 : entry.ref_shift;
              sum_i += a_i * c_i + a_q * c_q;
              sum_q += a_q * c_i - a_i * c_q;
              passed = 1;
              ref_compared++;
              ref_value_i[d][e] += ((a_i <<< REF_FRACTION) - ref_value_i[d][e]) >>> step_shift;
              ref_value_q[d][e] += ((a_q <<< REF_FRACTION) - ref_value_q[d][e]) >>> step_shift;
              if (ref_count[d][e] < 7) ref_count[d][e]++;
              if (gate_estimate(
                      ref_value_i[d][e] >>> REF_FRACTION, ref_value_q[d][e] >>> REF_FRACTION
                  ) < entry.gate) begin
                ref_valid[d][e] = 0;
                ref_freed++;
              end
            end else begin
              longint b_i = accumulator_i[d][j] >>> shift;
              longint b_q = accumulator_q[d][j] >>> shift;
              e = free_entry(d);
              if (e >= 0 && gate_estimate(b_i, b_q) >= entry.gate) begin
                ref_valid[d][e] = 1;
                ref_bin[d][e] = j;
                ref_value_i[d][e] = a_i <<< REF_FRACTION;
                ref_value_q[d][e] = a_q <<< REF_FRACTION;
                ref_count[d][e] = 0;
                ref_taken++;
              end
            end
          end else if (contributes) begin
            longint a_i = r_i >>> 1;
            longint a_q = r_q >>> 1;
            longint b_i = accumulator_i[d][j] >>> shift;
            longint b_q = accumulator_q[d][j] >>> shift;
            if (gate_estimate(b_i, b_q) >= entry.gate) begin
              sum_i += a_i * b_i + a_q * b_q;
              sum_q += a_q * b_i - a_i * b_q;
              passed = 1;
              gate_passed++;
            end
            gate_compared++;
          end
          if (first) begin
            accumulator_i[d][j] = r_i;
            accumulator_q[d][j] = r_q;
          end else begin
            accumulator_i[d][j] += r_i;
            accumulator_q[d][j] += r_q;
          end
        end
        count[d]++;
        observed++;
        reference[d] = 1;
        added_directions.push_back(d);

        // Block end
        if (count[d] == (1 << k[d])) begin
          state[d] = READY;
          previous_k[d] = k[d];
          last_period[d] = entry.period;
          last_timestamp[d] = entry.timestamp;
          last_frequency[d] = frequency;
          last_mode[d] = mode;
          last_locked[d] = lock.locked;
          completed_directions.push_back(d);
        end
      end

      // Phase error of the window, applied two window starts later, when a bin
      // passed the gate
      window_has_error = passed;
      window_sum_i = sum_i;
      window_sum_q = sum_q;
      if (passed) begin
        window_error = cordic_angle(sum_i, sum_q);
        small_sums += both_fit(sum_i, sum_q, 22);
        scheduled_valid[1] = 1;
        scheduled_error[1] = window_error;
        contributions++;
      end
    endfunction

    // Record of a ready direction
    function void record(int d, ref beat_t beats[$]);
      beat_t beat;
      int    saturated = 0;
      int    shift = k[d];
      beats.delete();
      beat.first = 0;
      beat.last  = 0;
      for (int i = 0; i < BODY_BEATS; i++) begin
        beat.data = '0;
        beat.last = (i == BODY_BEATS - 1);
        for (int b = 0; b < 8; b++) begin
          int j = 8 * i + b;
          longint y_i = (shift == 0) ? accumulator_i[d][j] : (longint'(accumulator_i[d][j]) + (longint'(1) << (shift - 1))) >>> shift;
          longint y_q = (shift == 0) ? accumulator_q[d][j] : (longint'(accumulator_q[d][j]) + (longint'(1) << (shift - 1))) >>> shift;
          bit limited = 0;
          if (y_i > 32767) begin
            y_i = 32767;
            limited = 1;
          end else if (y_i < -32768) begin
            y_i = -32768;
            limited = 1;
          end
          if (y_q > 32767) begin
            y_q = 32767;
            limited = 1;
          end else if (y_q < -32768) begin
            y_q = -32768;
            limited = 1;
          end
          if (limited) saturated++;
          beat.data[32*b+:32] = {16'(y_q), 16'(y_i)};
        end
        beats.push_back(beat);
      end

      // Header
      beat.data = '0;
      beat.first = 1;
      beat.last = 0;
      beat.data[3:0] = 4'd4;
      beat.data[7:4] = 4'(d % 16);
      beat.data[13:8] = 6'(d);
      beat.data[15:14] = 2'(last_mode[d]);
      beat.data[19:16] = 4'(k[d]);
      beat.data[20] = last_locked[d];
      beat.data[31:21] = 11'(saturated);
      beat.data[63:32] = first_period[d];
      beat.data[95:64] = last_period[d];
      beat.data[159:96] = first_timestamp[d];
      beat.data[223:160] = last_timestamp[d];
      beat.data[255:224] = last_frequency[d];
      beats.push_front(beat);
    endfunction

    // The record's last beat was accepted
    function void handover(int d);
      state[d] = EMPTY;
    endfunction

    function int open_ready();
      int ready = 0;
      for (int d = 0; d < DIRECTIONS; d++) ready += (state[d] == READY);
      return ready;
    endfunction

    function int open_blocks();
      int open = 0;
      for (int d = 0; d < DIRECTIONS; d++) open += (state[d] != EMPTY);
      return open;
    endfunction
  endclass

endpackage
