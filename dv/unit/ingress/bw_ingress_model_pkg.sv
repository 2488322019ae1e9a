// Ingress reference model

package bw_ingress_model_pkg;

  localparam int MAX_LANES = 16;
  localparam int TABLE_DEPTH = 8;

  localparam int STATE_OFF = 0;
  localparam int STATE_ACQUIRING = 1;
  localparam int STATE_LOCKED = 2;

  // Inputs of one clock
  typedef struct {
    bit          rst;
    bit          valid;
    bit          sop;
    int          tag;
    int          index;
    bit          tvalid[MAX_LANES];
    int unsigned tdata[MAX_LANES];
    bit          hint_valid;
    int          hint_bin;
    int          hint_tag;
    bit          fft_valid;
    int          fft_tag;
    bit          fft_overflow[MAX_LANES];
    bit          unmask[MAX_LANES];
    bit          table_mask[TABLE_DEPTH][MAX_LANES];
    int          log2n;
    int          dc_shift;
    int          sat_limit;
    int          drop_limit;
    longint      var_floor;
    bit          tone_enable;
    int          tone_gain;
    longint      release_level;
    int          release_periods;
  } inputs_t;

  // Ingress settings as the unit holds them
  typedef struct {
    int     dc_shift;
    int     sat_limit;
    int     drop_limit;
    longint var_floor;
    bit     tone_enable;
    int     tone_gain;
    longint release_level;
    int     release_periods;
  } settings_t;

  // Registered outputs of one clock
  typedef struct {
    bit valid;
    bit sop;
    int tag;
    int index;
    int data_i[MAX_LANES];
    int data_q[MAX_LANES];
  } stream_t;

  typedef struct {
    longint  due;
    stream_t beat;
  } timed_beat_t;

  typedef struct {
    longint due;
    int     tag;
  } timed_post_t;

  // Arithmetic helpers
  function automatic longint asr(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic longint clamp(longint value, int width);
    longint top = (64'sd1 <<< (width - 1)) - 1;
    longint bottom = -(64'sd1 <<< (width - 1));
    if (value > top) return top;
    if (value < bottom) return bottom;
    return value;
  endfunction

  function automatic longint wrap_signed(longint value, int width);
    longint modulus = 64'sd1 <<< width;
    longint low = value & (modulus - 1);
    if (low >= (modulus >>> 1)) low -= modulus;
    return low;
  endfunction

  function automatic int code_of(int unsigned word, int lsb);
    int raw = (word >> lsb) & 12'hfff;
    return (raw >= 2048) ? raw - 4096 : raw;
  endfunction

  function automatic int quarter(int index);
    real exact = 32767.0 * $sin(3.14159265358979323846 * index / 512.0);
    return int'($floor(exact + 0.5));
  endfunction

  function automatic int sine_of(int address);
    int q = (address >> 8) & 3;
    int r = address & 255;
    int magnitude = (q % 2 == 1) ? quarter(256 - r) : quarter(r);
    return (q >= 2) ? -magnitude : magnitude;
  endfunction

  function automatic int highest_bit(longint unsigned value);
    int position = -1;
    for (int b = 0; b < 64; b++) begin
      if (value[b]) position = b;
    end
    return position;
  endfunction

  // Vectoring CORDIC as specified
  function automatic int cordic_angle(longint x_in, longint y_in);
    int table_k[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
    longint x = x_in;
    longint y = y_in;
    longint z = 0;
    longint x_next;
    if (x < 0) begin
      z = (y >= 0) ? 32768 : -32768;
      x = -x;
      y = -y;
    end
    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        x_next = x + asr(y, i);
        y = y - asr(x, i);
        z = z + table_k[i];
      end else begin
        x_next = x - asr(y, i);
        y = y + asr(x, i);
        z = z - table_k[i];
      end
      x = x_next;
    end
    return int'(wrap_signed(z, 16));
  endfunction

  // Normalize a 64-bit complex sum and take its angle
  function automatic int sum_angle(longint sum_i, longint sum_q);
    longint unsigned magnitude = (sum_i ^ (sum_i >>> 63)) | (sum_q ^ (sum_q >>> 63));
    int top = highest_bit(magnitude);
    int shift = (top > 21) ? top - 21 : 0;
    return cordic_angle(asr(sum_i, shift), asr(sum_q, shift));
  endfunction

  // Coarse frequency word of the lag-one sum R and the lag-16 sum P
  function automatic longint coarse_frequency(longint r_i, longint r_q, longint p_i, longint p_q);
    longint f1;
    longint e;
    if (r_i == 0 && r_q == 0) return 0;
    f1 = (longint'(sum_angle(r_i, r_q)) <<< 16) & 32'hffff_ffff;
    if (p_i == 0 && p_q == 0) return f1;
    e = wrap_signed((longint'(sum_angle(p_i, p_q)) <<< 16) - (f1 <<< 4), 32);
    return (f1 + asr(e, 4)) & 32'hffff_ffff;
  endfunction

  class ingress_model;
    int lanes;

    // Held copy, and the copy of the last complete period
    settings_t held;
    settings_t period_held;

    // Data path
    longint dc_i[MAX_LANES];
    longint dc_q[MAX_LANES];
    longint phase;
    longint freq;
    longint clock;

    // Period accumulators
    bit in_period;
    int period_tag;
    bit complete_pending;
    longint sum_i[MAX_LANES];
    longint sum_q[MAX_LANES];
    longint power[MAX_LANES];
    int sat[MAX_LANES];
    int drop[MAX_LANES];
    bit flag_drop[MAX_LANES];
    bit flag_sat[MAX_LANES];
    longint z1_i[MAX_LANES];
    longint z1_q[MAX_LANES];
    longint z2_i[MAX_LANES];
    longint z2_q[MAX_LANES];
    longint lag_i[MAX_LANES];
    longint lag_q[MAX_LANES];
    longint previous_i[MAX_LANES];
    longint previous_q[MAX_LANES];
    bit previous_bad[MAX_LANES];
    longint lag16_i[MAX_LANES];
    longint lag16_q[MAX_LANES];

    // Last 16 samples of the stream, oldest at back_next
    longint back_i[MAX_LANES][16];
    longint back_q[MAX_LANES][16];
    bit back_bad[MAX_LANES][16];
    int back_next;

    // Samples waiting for their cancel term
    typedef struct {
      longint clock;
      stream_t side;
      int y_i[MAX_LANES];
      int y_q[MAX_LANES];
      bit dropped[MAX_LANES];
      int c;
      int s;
    } sample_t;
    sample_t pending[$];

    timed_beat_t beats[$];
    timed_post_t mask_posts[$];

    // Flag post
    bit flag_valid;
    int flag_tag;
    bit flag_dropout[MAX_LANES];
    bit flag_saturation[MAX_LANES];

    // Health
    bit history[MAX_LANES];
    bit mask[MAX_LANES];
    bit newly[MAX_LANES];
    bit event_masked;
    longint lane_power[MAX_LANES];
    longint lane_variance[MAX_LANES];
    int lane_sat[MAX_LANES];
    int lane_drop[MAX_LANES];

    typedef struct {
      longint due;
      int lane;
      longint power;
      longint variance;
      int sat;
      int drop;
      bit breach;
    } health_write_t;
    health_write_t health_writes[$];
    longint mask_due[$];

    // Canceller
    int state;
    longint amp_i[MAX_LANES];
    longint amp_q[MAX_LANES];
    longint active_i[MAX_LANES];
    longint active_q[MAX_LANES];
    bit start_pending;
    longint start_freq;
    bit hint_seen;
    int hint_bin;
    longint hint_clock;
    bit hint_overflowed;
    bit start_coarse;
    int release_count;
    bit tracked;
    bit tracked_end;
    longint load_due[$];

    typedef struct {
      longint due;
      int tag;
      longint est_i[MAX_LANES];
      longint est_q[MAX_LANES];
      bit bad[MAX_LANES];
      longint n1_i[MAX_LANES];
      longint n1_q[MAX_LANES];
      longint n2_i[MAX_LANES];
      longint n2_q[MAX_LANES];
      int shift[MAX_LANES];
      longint lag_i[MAX_LANES];
      longint lag_q[MAX_LANES];
      longint lag16_i[MAX_LANES];
      longint lag16_q[MAX_LANES];
    } estimate_t;
    estimate_t estimates[$];

    typedef struct {
      bit active;
      longint due;
      bit eligible;
      bit drift_zero;
      int angle;
      longint power_sum;
    } loop_t;
    loop_t loop_run;

    // Coarse frequency and overflow bit of every period tag
    longint coarse[TABLE_DEPTH];
    bit overflow[TABLE_DEPTH];

    typedef struct {
      longint due;
      int tag;
      longint value;
    } coarse_store_t;
    coarse_store_t coarse_stores[$];

    // Counters for the testbench
    int commits;
    int zero_drifts;
    int last_angle;
    int starts;
    longint started_freq;
    bit started_coarse;

    function new(int lane_count);
      lanes = lane_count;
      reset();
    endfunction

    function void reset();
      held.dc_shift = 8;
      held.sat_limit = 16'hffff;
      held.drop_limit = 16'hffff;
      held.var_floor = 0;
      held.tone_enable = 0;
      held.tone_gain = 0;
      held.release_level = 0;
      held.release_periods = 0;
      period_held = held;
      phase = 0;
      freq = 0;
      in_period = 0;
      period_tag = 0;
      complete_pending = 0;
      flag_valid = 0;
      event_masked = 0;
      state = STATE_OFF;
      start_pending = 0;
      hint_seen = 0;
      hint_bin = 0;
      hint_clock = 0;
      hint_overflowed = 0;
      start_coarse = 0;
      release_count = 0;
      tracked = 0;
      tracked_end = 0;
      loop_run.active = 0;
      pending.delete();
      beats.delete();
      mask_posts.delete();
      health_writes.delete();
      mask_due.delete();
      load_due.delete();
      estimates.delete();
      coarse_stores.delete();
      for (int t = 0; t < TABLE_DEPTH; t++) begin
        coarse[t] = 0;
        overflow[t] = 0;
      end
      for (int l = 0; l < MAX_LANES; l++) begin
        dc_i[l] = 0;
        dc_q[l] = 0;
        flag_drop[l] = 0;
        flag_sat[l] = 0;
        flag_dropout[l] = 0;
        flag_saturation[l] = 0;
        history[l] = 0;
        mask[l] = 0;
        newly[l] = 0;
        lane_power[l] = 0;
        lane_variance[l] = 0;
        lane_sat[l] = 0;
        lane_drop[l] = 0;
        amp_i[l] = 0;
        amp_q[l] = 0;
        active_i[l] = 0;
        active_q[l] = 0;
        lag_i[l] = 0;
        lag_q[l] = 0;
        previous_i[l] = 0;
        previous_q[l] = 0;
        previous_bad[l] = 0;
        lag16_i[l] = 0;
        lag16_q[l] = 0;
        for (int k = 0; k < 16; k++) begin
          back_i[l][k] = 0;
          back_q[l][k] = 0;
          back_bad[l][k] = 1;
        end
      end
      back_next = 0;
    endfunction

    // Expected stream beat for this clock, zero when none is due
    function stream_t expected_beat();
      stream_t none;
      none.valid = 0;
      none.sop   = 0;
      none.tag   = 0;
      none.index = 0;
      for (int l = 0; l < MAX_LANES; l++) begin
        none.data_i[l] = 0;
        none.data_q[l] = 0;
      end
      while (beats.size() > 0 && beats[0].due < clock) void'(beats.pop_front());
      if (beats.size() > 0 && beats[0].due == clock) return beats[0].beat;
      return none;
    endfunction

    function bit expected_mask_post(output int tag);
      while (mask_posts.size() > 0 && mask_posts[0].due < clock) void'(mask_posts.pop_front());
      tag = 0;
      if (mask_posts.size() > 0 && mask_posts[0].due == clock) begin
        tag = mask_posts[0].tag;
        return 1;
      end
      return 0;
    endfunction

    // One clock: decide every register's next value from this clock's state
    function void step(inputs_t in);
      int n = 1 << in.log2n;
      bit in_p = in.sop || in_period;
      bit last = in.valid && in_p && in.index == n - 1;
      bit stat_enable = in.valid && in_p;
      bit first = in.valid && in.sop;
      bit cut = in_period && (!in.valid || in.sop);
      bit period_end = complete_pending || cut;
      bit start_apply;
      bit release_now = 0;
      bit amp_clear;
      bit estimate_now = 0;
      estimate_t est;
      int c;
      int s;
      sample_t sample;
      bit next_flag_valid;
      int next_flag_tag;
      bit next_flag_drop[MAX_LANES];
      bit next_flag_sat[MAX_LANES];
      bit next_mask[MAX_LANES];
      bit next_event;
      int next_state;
      longint next_freq;
      int next_release_count;
      bit next_start_pending;
      longint next_start_freq;
      bit next_start_coarse;
      bit hint_ok;
      bit hint_overflow_now;
      bit next_overflow_bit;

      if (in.rst) begin
        reset();
        clock++;
        return;
      end

      // Take the settings at a period start or while no sample arrives
      if (!in.valid || in.sop) begin
        held.dc_shift = in.dc_shift;
        held.sat_limit = in.sat_limit;
        held.drop_limit = in.drop_limit;
        held.var_floor = in.var_floor;
        held.tone_enable = in.tone_enable;
        held.tone_gain = in.tone_gain;
        held.release_level = in.release_level;
        held.release_periods = in.release_periods;
      end
      if (last) period_held = held;

      c = sine_of(((phase >> 22) + 256) & 1023);
      s = sine_of((phase >> 22) & 1023);

      // Flag post of a period that ended
      next_flag_valid = period_end;
      next_flag_tag = period_tag;
      for (int l = 0; l < lanes; l++) begin
        next_flag_drop[l] = period_end ? flag_drop[l] : flag_dropout[l];
        next_flag_sat[l]  = period_end ? flag_sat[l] : flag_saturation[l];
      end
      if (!period_end) next_flag_tag = flag_tag;

      // Lane samples
      sample.clock = clock;
      sample.side.valid = in.valid;
      sample.side.sop = in.valid && in.sop;
      sample.side.tag = in.tag;
      sample.side.index = in.index;
      sample.c = c;
      sample.s = s;
      for (int l = 0; l < lanes; l++) begin
        int ci = code_of(in.tdata[l], 0);
        int cq = code_of(in.tdata[l], 16);
        bit dropped = !in.tvalid[l];
        bit saturated = in.tvalid[l] && (ci == -2048 || ci == 2047 || cq == -2048 || cq == 2047);
        longint xi = ci * 16;
        longint xq = cq * 16;
        longint yi;
        longint yq;
        int si = dropped ? 0 : ci;
        int sq = dropped ? 0 : cq;
        longint ri;
        longint rq;
        longint ai;
        longint aq;

        // A zero shift clears the registers before this clock's sample uses them
        if (held.dc_shift == 0) begin
          dc_i[l] = 0;
          dc_q[l] = 0;
        end
        yi = clamp(xi - asr(dc_i[l] + 32768, 16), 16);
        yq = clamp(xq - asr(dc_q[l] + 32768, 16), 16);
        if (dropped) begin
          yi = 0;
          yq = 0;
        end
        sample.y_i[l] = int'(yi);
        sample.y_q[l] = int'(yq);
        sample.dropped[l] = dropped;

        // Track DC
        if (held.dc_shift != 0 && in.valid && !dropped && !saturated) begin
          dc_i[l] =
              wrap_signed(dc_i[l] - asr(dc_i[l], held.dc_shift) + (xi <<< (16 - held.dc_shift)), 32);
          dc_q[l] =
              wrap_signed(dc_q[l] - asr(dc_q[l], held.dc_shift) + (xq <<< (16 - held.dc_shift)), 32);
        end

        // Statistics and correlation
        ri = asr(yi * c + yq * s + 16384, 15);
        rq = asr(yq * c - yi * s + 16384, 15);
        if (first) begin
          sum_i[l] = si;
          sum_q[l] = sq;
          power[l] = si * si + sq * sq;
          sat[l] = saturated;
          drop[l] = dropped;
          flag_drop[l] = dropped;
          flag_sat[l] = saturated;
          z1_i[l] = 0;
          z1_q[l] = 0;
          z2_i[l] = 0;
          z2_q[l] = 0;
        end else if (stat_enable) begin
          sum_i[l] += si;
          sum_q[l] += sq;
          power[l] += si * si + sq * sq;
          sat[l] += saturated;
          drop[l] += dropped;
          flag_drop[l] |= dropped;
          flag_sat[l] |= saturated;
        end
        // Sum the lag-one products of clean pairs
        ai = asr(yi, 4);
        aq = asr(yq, 4);
        if (first) begin
          lag_i[l] = 0;
          lag_q[l] = 0;
        end else if (stat_enable && !dropped && !saturated && !previous_bad[l]) begin
          lag_i[l] = wrap_signed(lag_i[l] + ai * previous_i[l] + aq * previous_q[l], 37);
          lag_q[l] = wrap_signed(lag_q[l] + aq * previous_i[l] - ai * previous_q[l], 37);
        end
        if (stat_enable) begin
          previous_i[l] = ai;
          previous_q[l] = aq;
          previous_bad[l] = dropped || saturated;
        end

        // Sum the lag-16 products of clean pairs from s_index 16 on
        if (first) begin
          lag16_i[l] = 0;
          lag16_q[l] = 0;
        end else if (stat_enable && in.index >= 16 && !dropped && !saturated &&
                     !back_bad[l][back_next]) begin
          lag16_i[l] = wrap_signed(
              lag16_i[l] + ai * back_i[l][back_next] + aq * back_q[l][back_next], 37);
          lag16_q[l] = wrap_signed(
              lag16_q[l] + aq * back_i[l][back_next] - ai * back_q[l][back_next], 37);
        end
        if (stat_enable) begin
          back_i[l][back_next] = ai;
          back_q[l][back_next] = aq;
          back_bad[l][back_next] = dropped || saturated;
        end

        if (stat_enable) begin
          if (in.index >= n / 2) begin
            z2_i[l] += ri;
            z2_q[l] += rq;
          end else begin
            z1_i[l] += ri;
            z1_q[l] += rq;
          end
        end
      end
      if (stat_enable) back_next = (back_next + 1) % 16;
      pending.push_back(sample);

      // A complete period schedules its results
      if (last) begin
        for (int l = 0; l < lanes; l++) begin
          longint mean_square = (sum_i[l] * sum_i[l] + sum_q[l] * sum_q[l]) >> in.log2n;
          longint variance = (power[l] - mean_square) >> in.log2n;
          health_write_t write;
          longint total_i = z1_i[l] + z2_i[l];
          longint total_q = z1_q[l] + z2_q[l];
          longint magnitude;
          int top;
          write.due = clock + 10 + l;
          write.lane = l;
          write.power = power[l] >> in.log2n;
          write.variance = variance;
          write.sat = sat[l];
          write.drop = drop[l];
          write.breach = sat[l] > held.sat_limit || drop[l] > held.drop_limit || variance < held.var_floor;
          health_writes.push_back(write);
          est.est_i[l] = clamp(asr(total_i + (64'sd1 <<< (in.log2n - 1)), in.log2n), 17);
          est.est_q[l] = clamp(asr(total_q + (64'sd1 <<< (in.log2n - 1)), in.log2n), 17);
          est.bad[l] = sat[l] != 0 || drop[l] != 0;
          magnitude = (z1_i[l] ^ (z1_i[l] >>> 63)) | (z1_q[l] ^ (z1_q[l] >>> 63)) |
              (z2_i[l] ^ (z2_i[l] >>> 63)) | (z2_q[l] ^ (z2_q[l] >>> 63));
          top = highest_bit(magnitude);
          est.shift[l] = (top > 14) ? top - 14 : 0;
          est.n1_i[l] = asr(z1_i[l], est.shift[l]);
          est.n1_q[l] = asr(z1_q[l], est.shift[l]);
          est.n2_i[l] = asr(z2_i[l], est.shift[l]);
          est.n2_q[l] = asr(z2_q[l], est.shift[l]);
          est.lag_i[l] = lag_i[l];
          est.lag_q[l] = lag_q[l];
          est.lag16_i[l] = lag16_i[l];
          est.lag16_q[l] = lag16_q[l];
        end
        est.due = clock + 4;
        est.tag = period_tag;
        estimates.push_back(est);
        mask_due.push_back(clock + 29);
      end

      // Sop opens the amplitude load and the mask post
      if (first) begin
        timed_post_t post;
        load_due.push_back(clock + 4);
        post.due = clock + 40;
        post.tag = in.tag;
        mask_posts.push_back(post);
      end

      // Overflow post of a frame, over the lanes unmasked in its period
      next_overflow_bit = 0;
      if (in.fft_valid) begin
        for (int l = 0; l < lanes; l++) begin
          if (in.fft_overflow[l] && !in.table_mask[in.fft_tag][l]) next_overflow_bit = 1;
        end
      end

      // Hints and start
      hint_overflow_now = in.hint_valid && overflow[in.hint_tag];
      hint_ok = in.hint_valid && hint_seen && (clock - hint_clock) <= (n + n / 2) &&
          state == STATE_OFF && held.tone_enable;
      next_start_pending = start_pending;
      next_start_freq = start_freq;
      next_start_coarse = start_coarse;
      if (hint_ok && (hint_overflow_now || hint_overflowed)) begin
        next_start_pending = 1;
        next_start_freq = coarse[in.hint_tag];
        next_start_coarse = 1;
      end else if (hint_ok) begin
        int step_bin = (in.hint_bin - hint_bin) & (n - 1);
        if (step_bin == 0 || step_bin == 1 || step_bin == n - 1) next_start_coarse = 0;
        if (step_bin == 0) begin
          next_start_pending = 1;
          next_start_freq = (longint'(hint_bin) << (32 - in.log2n)) & 32'hffff_ffff;
        end else if (step_bin == 1) begin
          next_start_pending = 1;
          next_start_freq = (longint'(2 * hint_bin + 1) << (31 - in.log2n)) & 32'hffff_ffff;
        end else if (step_bin == n - 1) begin
          next_start_pending = 1;
          next_start_freq = (longint'(2 * in.hint_bin + 1) << (31 - in.log2n)) & 32'hffff_ffff;
        end
      end
      if (in.hint_valid) begin
        hint_seen  = 1;
        hint_bin   = in.hint_bin;
        hint_clock = clock;
        hint_overflowed = hint_overflow_now;
      end
      start_apply = first && start_pending && held.tone_enable && state == STATE_OFF;
      if (start_apply) begin
        starts++;
        started_freq = start_freq;
        started_coarse = start_coarse;
      end
      if (!held.tone_enable || start_apply) next_start_pending = 0;

      // Estimate of a complete period
      if (estimates.size() > 0 && estimates[0].due == clock) begin
        est = estimates.pop_front();
        estimate_now = 1;
      end

      // Coarse frequency of a complete period, over the lanes unmasked in it
      if (estimate_now) begin
        coarse_store_t store;
        longint sum_i = 0;
        longint sum_q = 0;
        longint sum16_i = 0;
        longint sum16_q = 0;
        for (int l = 0; l < lanes; l++) begin
          if (!in.table_mask[est.tag][l]) begin
            sum_i += est.lag_i[l];
            sum_q += est.lag_q[l];
            sum16_i += est.lag16_i[l];
            sum16_q += est.lag16_q[l];
          end
        end
        store.due = clock + 67;
        store.tag = est.tag;
        store.value = coarse_frequency(wrap_signed(sum_i, 48), wrap_signed(sum_q, 48),
                                       wrap_signed(sum16_i, 48), wrap_signed(sum16_q, 48));
        coarse_stores.push_back(store);
      end

      // Frequency loop and release commit
      next_state = state;
      next_freq = freq;
      next_release_count = release_count;
      if (loop_run.active && loop_run.due == clock) begin
        loop_run.active = 0;
        if (loop_run.eligible && state != STATE_OFF && held.tone_enable) begin
          bit low = ((loop_run.power_sum > 64'hffff_ffff) ? 64'hffff_ffff : loop_run.power_sum) <
              period_held.release_level;
          int target = (period_held.release_periods == 0) ? 1 : period_held.release_periods;
          longint step_value;
          int size = (loop_run.angle < 0) ? -loop_run.angle : loop_run.angle;
          next_release_count = low ? ((release_count == 15) ? 15 : release_count + 1) : 0;
          release_now = next_release_count >= target;
          commits++;
          if (loop_run.drift_zero) zero_drifts++;
          last_angle = loop_run.angle;
          if (!loop_run.drift_zero) begin
            step_value = asr(longint'(loop_run.angle) <<< (17 - in.log2n), period_held.tone_gain);
            next_freq  = (freq + step_value) & 32'hffff_ffff;
          end
          if (release_now) next_state = STATE_OFF;
          else if (!loop_run.drift_zero && size < 1024) next_state = STATE_LOCKED;
          else if (!loop_run.drift_zero && size >= 4096) next_state = STATE_ACQUIRING;
        end
      end

      amp_clear = !held.tone_enable || start_apply || release_now;

      // Output of the sample five clocks back
      while (pending.size() > 0 && pending[0].clock <= clock - 5) begin
        sample_t old = pending.pop_front();
        timed_beat_t beat;
        beat.due  = old.clock + 8;
        beat.beat = old.side;
        for (int l = 0; l < lanes; l++) begin
          longint cancel_i = asr(active_i[l] * old.c - active_q[l] * old.s + 16384, 15);
          longint cancel_q = asr(active_i[l] * old.s + active_q[l] * old.c + 16384, 15);
          if (!old.side.valid || old.dropped[l]) begin
            beat.beat.data_i[l] = 0;
            beat.beat.data_q[l] = 0;
          end else begin
            beat.beat.data_i[l] = int'(clamp(old.y_i[l] - cancel_i, 16));
            beat.beat.data_q[l] = int'(clamp(old.y_q[l] - cancel_q, 16));
          end
        end
        beats.push_back(beat);
      end


      // Amplitude registers
      if (load_due.size() > 0 && load_due[0] == clock) begin
        void'(load_due.pop_front());
        for (int l = 0; l < lanes; l++) begin
          active_i[l] = amp_i[l];
          active_q[l] = amp_q[l];
        end
      end
      if (amp_clear) begin
        for (int l = 0; l < lanes; l++) begin
          amp_i[l] = 0;
          amp_q[l] = 0;
        end
      end else if (estimate_now && state != STATE_OFF && tracked_end) begin
        for (int l = 0; l < lanes; l++) begin
          if (!est.bad[l]) begin
            amp_i[l] = est.est_i[l];
            amp_q[l] = est.est_q[l];
          end
        end
      end

      // The sequence reads the drift and the new amplitudes
      if (estimate_now && state != STATE_OFF && tracked_end && held.tone_enable && !start_apply) begin
        longint drift_i = 0;
        longint drift_q = 0;
        longint power_sum = 0;
        bit eligible = 1;
        for (int l = 0; l < lanes; l++) begin
          bit masked = in.table_mask[est.tag][l];
          if (!masked && est.bad[l]) eligible = 0;
          if (!masked) begin
            drift_i += (est.n2_i[l] * est.n1_i[l] + est.n2_q[l] * est.n1_q[l]) <<< (2 * est.shift[l]);
            drift_q += (est.n2_q[l] * est.n1_i[l] - est.n2_i[l] * est.n1_q[l]) <<< (2 * est.shift[l]);
            power_sum += amp_i[l] * amp_i[l] + amp_q[l] * amp_q[l];
          end
        end
        loop_run.active = 1;
        loop_run.due = clock + 59;
        loop_run.eligible = eligible;
        loop_run.power_sum = power_sum;
        loop_run.drift_zero = drift_i == 0 && drift_q == 0;
        if (!loop_run.drift_zero) begin
          longint unsigned magnitude = (drift_i ^ (drift_i >>> 63)) | (drift_q ^ (drift_q >>> 63));
          int top = highest_bit(magnitude);
          int shift = (top > 21) ? top - 21 : 0;
          loop_run.angle = cordic_angle(asr(drift_i, shift), asr(drift_q, shift));
        end
      end
      if (!held.tone_enable || start_apply) loop_run.active = 0;

      // Canceller state
      if (!held.tone_enable) begin
        next_state = STATE_OFF;
      end else if (start_apply) begin
        next_state = STATE_ACQUIRING;
        next_freq = start_freq;
        next_release_count = 0;
      end

      // Lane health writes and the mask
      next_event = 0;
      while (health_writes.size() > 0 && health_writes[0].due == clock) begin
        health_write_t write = health_writes.pop_front();
        lane_power[write.lane] = write.power;
        lane_variance[write.lane] = write.variance;
        lane_sat[write.lane] = write.sat;
        lane_drop[write.lane] = write.drop;
        newly[write.lane] = write.breach && history[write.lane];
        history[write.lane] = write.breach;
      end
      for (int l = 0; l < lanes; l++) next_mask[l] = mask[l] && !in.unmask[l];
      if (mask_due.size() > 0 && mask_due[0] == clock) begin
        void'(mask_due.pop_front());
        for (int l = 0; l < lanes; l++) begin
          if (newly[l]) begin
            if (!mask[l]) next_event = 1;
            next_mask[l] = 1;
          end
        end
      end
      if (last) begin
        for (int l = 0; l < lanes; l++) newly[l] = 0;
      end

      // Periods that opened with the canceller on
      if (complete_pending) tracked_end = tracked && !amp_clear;
      else if (amp_clear) tracked_end = 0;
      if (first) tracked = (state != STATE_OFF && held.tone_enable && !release_now) || start_apply;
      else if (amp_clear) tracked = 0;

      // Commit
      if (first) period_tag = in.tag;
      in_period = in.valid && in_p && !last;
      complete_pending = last;
      flag_valid = next_flag_valid;
      flag_tag = next_flag_tag;
      for (int l = 0; l < lanes; l++) begin
        flag_dropout[l] = next_flag_drop[l];
        flag_saturation[l] = next_flag_sat[l];
        mask[l] = next_mask[l];
      end
      event_masked = next_event;
      phase = (phase + freq) & 32'hffff_ffff;
      state = next_state;
      freq = next_freq;
      release_count = next_release_count;
      start_pending = next_start_pending;
      start_freq = next_start_freq;
      start_coarse = next_start_coarse;
      if (in.fft_valid) overflow[in.fft_tag] = next_overflow_bit;
      if (coarse_stores.size() > 0 && coarse_stores[0].due == clock) begin
        coarse[coarse_stores[0].tag] = coarse_stores[0].value;
        void'(coarse_stores.pop_front());
      end
      clock++;
    endfunction

  endclass

endpackage
