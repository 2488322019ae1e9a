// Ingress testbench

`timescale 1ns / 1ps

module tb_bw_ingress;

  import bw_ingress_model_pkg::*;

  parameter LANES = 4;
  parameter LOG2N_MAX = 10;
  parameter LOG2N = 10;
  parameter SEED = 1;
  parameter SHORT = 0;
  parameter COARSE_ONLY = 0;

  localparam N = 1 << LOG2N;
  localparam DEPTH = 8;
  localparam real PI = 3.14159265358979323846;
  localparam longint WATCHDOG_CYCLES = 120 * N + 400000;

  logic                   clk = 1'b0;
  logic                   rst;
  logic [      LANES-1:0] s_lane_tvalid;
  logic [   LANES*32-1:0] s_lane_tdata;
  logic                   s_valid;
  logic                   s_sop;
  logic [            2:0] s_tag;
  logic [           11:0] s_index;
  logic [            3:0] cfg_log2n;
  logic [            3:0] cfg_dc_shift;
  logic [           15:0] cfg_sat_limit;
  logic [           15:0] cfg_drop_limit;
  logic [           31:0] cfg_var_floor;
  logic                   cfg_tone_enable;
  logic [            3:0] cfg_tone_gain;
  logic [           31:0] cfg_tone_release_level;
  logic [            3:0] cfg_tone_release_periods;
  logic [      LANES-1:0] cmd_unmask;
  logic [DEPTH*LANES-1:0] table_mask;
  logic                   tone_hint_valid;
  logic [           11:0] tone_hint_bin;
  logic [            2:0] tone_hint_tag;
  logic                   fft_flag_valid;
  logic [            2:0] fft_flag_tag;
  logic [      LANES-1:0] fft_flag_overflow;

  // Outputs of the unit under test and of the reference instance without a canceller
  typedef struct {
    logic                m_valid;
    logic                m_sop;
    logic [2:0]          m_tag;
    logic [11:0]         m_index;
    logic [LANES*32-1:0] m_data;
    logic                mask_post_valid;
    logic [2:0]          mask_post_tag;
    logic [LANES-1:0]    mask_post_lanes;
    logic                flag_valid;
    logic [2:0]          flag_tag;
    logic [LANES-1:0]    flag_dropout;
    logic [LANES-1:0]    flag_saturation;
    logic [LANES-1:0]    lane_mask;
    logic [LANES*32-1:0] lane_power;
    logic [LANES*32-1:0] lane_variance;
    logic [LANES*16-1:0] lane_sat_count;
    logic [LANES*16-1:0] lane_drop_count;
    logic                event_lane_masked;
    logic [1:0]          tone_state;
    logic [31:0]         tone_freq;
  } observed_t;

  observed_t dut_out;
  observed_t ref_out;

  always #1 clk = ~clk;

  bw_ingress #(
      .LANES    (LANES),
      .LOG2N_MAX(LOG2N_MAX)
  ) dut (
      .clk                     (clk),
      .rst                     (rst),
      .s_lane_tvalid           (s_lane_tvalid),
      .s_lane_tdata            (s_lane_tdata),
      .s_valid                 (s_valid),
      .s_sop                   (s_sop),
      .s_tag                   (s_tag),
      .s_index                 (s_index),
      .m_valid                 (dut_out.m_valid),
      .m_sop                   (dut_out.m_sop),
      .m_tag                   (dut_out.m_tag),
      .m_index                 (dut_out.m_index),
      .m_data                  (dut_out.m_data),
      .cfg_log2n               (cfg_log2n),
      .cfg_dc_shift            (cfg_dc_shift),
      .cfg_sat_limit           (cfg_sat_limit),
      .cfg_drop_limit          (cfg_drop_limit),
      .cfg_var_floor           (cfg_var_floor),
      .cfg_tone_enable         (cfg_tone_enable),
      .cfg_tone_gain           (cfg_tone_gain),
      .cfg_tone_release_level  (cfg_tone_release_level),
      .cfg_tone_release_periods(cfg_tone_release_periods),
      .cmd_unmask              (cmd_unmask),
      .table_mask              (table_mask),
      .mask_post_valid         (dut_out.mask_post_valid),
      .mask_post_tag           (dut_out.mask_post_tag),
      .mask_post_lanes         (dut_out.mask_post_lanes),
      .flag_valid              (dut_out.flag_valid),
      .flag_tag                (dut_out.flag_tag),
      .flag_dropout            (dut_out.flag_dropout),
      .flag_saturation         (dut_out.flag_saturation),
      .tone_hint_valid         (tone_hint_valid),
      .tone_hint_bin           (tone_hint_bin),
      .tone_hint_tag           (tone_hint_tag),
      .fft_flag_valid          (fft_flag_valid),
      .fft_flag_tag            (fft_flag_tag),
      .fft_flag_overflow       (fft_flag_overflow),
      .lane_mask               (dut_out.lane_mask),
      .lane_power              (dut_out.lane_power),
      .lane_variance           (dut_out.lane_variance),
      .lane_sat_count          (dut_out.lane_sat_count),
      .lane_drop_count         (dut_out.lane_drop_count),
      .event_lane_masked       (dut_out.event_lane_masked),
      .tone_state              (dut_out.tone_state),
      .tone_freq               (dut_out.tone_freq)
  );

  bw_ingress #(
      .LANES    (LANES),
      .LOG2N_MAX(LOG2N_MAX)
  ) ref_dut (
      .clk                     (clk),
      .rst                     (rst),
      .s_lane_tvalid           (s_lane_tvalid),
      .s_lane_tdata            (s_lane_tdata),
      .s_valid                 (s_valid),
      .s_sop                   (s_sop),
      .s_tag                   (s_tag),
      .s_index                 (s_index),
      .m_valid                 (ref_out.m_valid),
      .m_sop                   (ref_out.m_sop),
      .m_tag                   (ref_out.m_tag),
      .m_index                 (ref_out.m_index),
      .m_data                  (ref_out.m_data),
      .cfg_log2n               (cfg_log2n),
      .cfg_dc_shift            (cfg_dc_shift),
      .cfg_sat_limit           (cfg_sat_limit),
      .cfg_drop_limit          (cfg_drop_limit),
      .cfg_var_floor           (cfg_var_floor),
      .cfg_tone_enable         (1'b0),
      .cfg_tone_gain           (cfg_tone_gain),
      .cfg_tone_release_level  (cfg_tone_release_level),
      .cfg_tone_release_periods(cfg_tone_release_periods),
      .cmd_unmask              (cmd_unmask),
      .table_mask              (table_mask),
      .mask_post_valid         (ref_out.mask_post_valid),
      .mask_post_tag           (ref_out.mask_post_tag),
      .mask_post_lanes         (ref_out.mask_post_lanes),
      .flag_valid              (ref_out.flag_valid),
      .flag_tag                (ref_out.flag_tag),
      .flag_dropout            (ref_out.flag_dropout),
      .flag_saturation         (ref_out.flag_saturation),
      .tone_hint_valid         (tone_hint_valid),
      .tone_hint_bin           (tone_hint_bin),
      .tone_hint_tag           (tone_hint_tag),
      .fft_flag_valid          (fft_flag_valid),
      .fft_flag_tag            (fft_flag_tag),
      .fft_flag_overflow       (fft_flag_overflow),
      .lane_mask               (ref_out.lane_mask),
      .lane_power              (ref_out.lane_power),
      .lane_variance           (ref_out.lane_variance),
      .lane_sat_count          (ref_out.lane_sat_count),
      .lane_drop_count         (ref_out.lane_drop_count),
      .event_lane_masked       (ref_out.event_lane_masked),
      .tone_state              (ref_out.tone_state),
      .tone_freq               (ref_out.tone_freq)
  );

  ingress_model model;
  ingress_model ref_model;

  // Scenario knobs read by the sample generator
  real          noise_rms;
  int           dc_offset      [LANES];
  bit           tone_on;
  real          tone_bins;
  real          tone_amp;
  real          tone_step;
  int           stray_lane;
  real          stray_bins;
  int           masked_lanes;
  longint       burst_from;
  longint       burst_to;
  bit           chirp_on;
  int           chirp_first;
  int           chirp_length;
  real          chirp_amp;
  real          chirp_step;
  int           stuck_lane;
  int           drop_lane;
  longint       drop_from;
  longint       drop_to;
  int           clip_lane;
  longint       clip_from;
  longint       clip_to;
  bit           identity_check;

  // Stimulus and checking state
  bit           reset_request;
  bit           verbose;
  longint       cycle;
  int           errors;
  int           checks;
  bit           checking;
  bit           next_tvalid    [LANES];
  int unsigned  next_tdata     [LANES];
  bit           held_tvalid    [LANES];
  int unsigned  held_tdata     [LANES];
  int           frame_tag;
  longint       last_end;
  bit           table_bits     [DEPTH] [LANES];

  typedef struct {
    longint due;
    int     bin;
    int     tag;
  } hint_t;
  hint_t hints[$];

  // Overflow posts of the transform
  typedef struct {
    longint due;
    int     tag;
    int     lanes;
  } overflow_post_t;
  overflow_post_t overflow_posts[$];

  // Output of chosen input clocks against their raw codes
  longint      probe_clock    [2];
  int unsigned probe_words    [2] [LANES];
  int          probe_error_i  [2] [LANES];
  int          probe_error_q  [2] [LANES];
  bit          probe_seen     [2];

  typedef struct {
    longint due;
    int     lanes;
  } unmask_t;
  unmask_t       unmasks         [$];

  // Settings written at a given input clock
  localparam int SET_DC_SHIFT = 0;
  localparam int SET_SAT_LIMIT = 1;
  localparam int SET_DROP_LIMIT = 2;
  localparam int SET_VAR_FLOOR = 3;
  localparam int SET_TONE_ENABLE = 4;
  localparam int SET_TONE_GAIN = 5;
  localparam int SET_RELEASE_LEVEL = 6;
  localparam int SET_RELEASE_PERIODS = 7;

  typedef struct {
    longint due;
    int     which;
    longint value;
  } setting_t;
  setting_t setting_changes[$];

  // Frequency at which the canceller last started
  longint        start_freq_seen;
  int            starts_seen;
  logic    [1:0] previous_state;

  always @(posedge clk) begin
    if (!rst && dut_out.tone_state == 2'(STATE_ACQUIRING) && previous_state == 2'(STATE_OFF)) begin
      start_freq_seen = dut_out.tone_freq;
      starts_seen++;
    end
    previous_state = dut_out.tone_state;
  end

  // Suppression measurement
  bit  measuring;
  real corr_dut_i[LANES];
  real corr_dut_q[LANES];
  real corr_ref_i[LANES];
  real corr_ref_q[LANES];

  function automatic real gaussian();
    real total = 0.0;
    for (int k = 0; k < 12; k++) total += $urandom_range(0, 1000000) / 1000000.0;
    return total - 6.0;
  endfunction

  function automatic int clip_code(real value);
    int code = int'($floor(value + 0.5));
    if (code > 2047) code = 2047;
    if (code < -2048) code = -2048;
    return code;
  endfunction

  // Lane sample for input clock t
  function automatic void make_sample(longint t, int lane, output bit valid,
                                      output int unsigned word);
    // Halve the offset as an integer first, because Verilator takes -x / 2 as
    // unsigned inside a real expression
    int  half_offset = -dc_offset[lane] / 2;
    real value_i = dc_offset[lane] + noise_rms * gaussian();
    real value_q = half_offset + noise_rms * gaussian();
    int  code_i;
    int  code_q;
    if (tone_on && (burst_to <= burst_from || (t >= burst_from && t < burst_to))) begin
      real position = (lane == stray_lane || lane < masked_lanes) ? stray_bins : tone_bins;
      real angle = 2.0 * PI * position * t / N + tone_step * lane;
      value_i += tone_amp * $cos(angle);
      value_q += tone_amp * $sin(angle);
    end

    // Sweep the chirp over its bins once a period
    if (chirp_on) begin
      real place = real'(t % N);
      real angle = 2.0 * PI * (chirp_first * place / N + chirp_length * place * place / (2.0 * N * N)) +
          chirp_step * lane;
      value_i += chirp_amp * $cos(angle);
      value_q += chirp_amp * $sin(angle);
    end
    code_i = clip_code(value_i);
    code_q = clip_code(value_q);
    if (lane == stuck_lane) begin
      code_i = 5;
      code_q = -3;
    end
    if (lane == clip_lane && t >= clip_from && t < clip_to) code_i = 2047;
    valid = !(lane == drop_lane && t >= drop_from && t < drop_to);
    word  = {4'h0, 12'(code_q), 4'h0, 12'(code_i)};
  endfunction

  function automatic bit compare_observed(string who, observed_t seen, ingress_model wanted);
    stream_t beat = wanted.expected_beat();
    int post_tag;
    bit post = wanted.expected_mask_post(post_tag);
    bit ok = 1;
    if (seen.m_valid !== beat.valid) ok = 0;
    else if (beat.valid && (seen.m_sop !== beat.sop || seen.m_tag !== 3'(beat.tag) || seen.m_index !== 12'(beat.index)))
      ok = 0;
    for (int l = 0; l < LANES; l++) begin
      if (seen.m_data[l*32+:16] !== 16'(beat.data_i[l]) || seen.m_data[l*32+16+:16] !== 16'(beat.data_q[l])) begin
        if (ok)
          $display(
              "  %s lane %0d data %h, expected %h %h",
              who,
              l,
              seen.m_data[l*32+:32],
              16'(beat.data_q[l]),
              16'(beat.data_i[l])
          );
        ok = 0;
      end
    end
    if (seen.flag_valid !== wanted.flag_valid) ok = 0;
    if (wanted.flag_valid && seen.flag_tag !== 3'(wanted.flag_tag)) ok = 0;
    if (seen.mask_post_valid !== post) ok = 0;
    if (post && seen.mask_post_tag !== 3'(post_tag)) ok = 0;
    for (int l = 0; l < LANES; l++) begin
      if (wanted.flag_valid && (seen.flag_dropout[l] !== wanted.flag_dropout[l] ||
                                seen.flag_saturation[l] !== wanted.flag_saturation[l]))
        ok = 0;
      if (post && seen.mask_post_lanes[l] !== wanted.mask[l]) ok = 0;
      if (seen.lane_mask[l] !== wanted.mask[l]) ok = 0;
      if (seen.lane_power[l*32+:32] !== 32'(wanted.lane_power[l])) ok = 0;
      if (seen.lane_variance[l*32+:32] !== 32'(wanted.lane_variance[l])) ok = 0;
      if (seen.lane_sat_count[l*16+:16] !== 16'(wanted.lane_sat[l])) ok = 0;
      if (seen.lane_drop_count[l*16+:16] !== 16'(wanted.lane_drop[l])) ok = 0;
    end
    if (seen.event_lane_masked !== wanted.event_masked) ok = 0;
    if (seen.tone_state !== 2'(wanted.state)) ok = 0;
    if (seen.tone_freq !== 32'(wanted.freq)) ok = 0;
    if (!ok) begin
      errors++;
      if (errors <= 20) begin
        $display(
            "MISMATCH %s at cycle %0d: valid %b/%b index %0d/%0d flag %b/%b post %b/%b mask %b state %0d/%0d freq %h/%h power %h/%0d var %h/%0d",
            who, cycle, seen.m_valid, beat.valid, seen.m_index, beat.index, seen.flag_valid,
            wanted.flag_valid, seen.mask_post_valid, post, seen.lane_mask, seen.tone_state,
            wanted.state, seen.tone_freq, 32'(wanted.freq), seen.lane_power[31:0],
            wanted.lane_power[0], seen.lane_variance[31:0], wanted.lane_variance[0]);
      end
    end
    return ok;
  endfunction

  function automatic void apply_setting(int which, longint value);
    case (which)
      SET_DC_SHIFT: cfg_dc_shift = 4'(value);
      SET_SAT_LIMIT: cfg_sat_limit = 16'(value);
      SET_DROP_LIMIT: cfg_drop_limit = 16'(value);
      SET_VAR_FLOOR: cfg_var_floor = 32'(value);
      SET_TONE_ENABLE: cfg_tone_enable = 1'(value);
      SET_TONE_GAIN: cfg_tone_gain = 4'(value);
      SET_RELEASE_LEVEL: cfg_tone_release_level = 32'(value);
      default: cfg_tone_release_periods = 4'(value);
    endcase
  endfunction

  function automatic void schedule_setting(longint due, int which, longint value);
    setting_t change;
    change.due = due;
    change.which = which;
    change.value = value;
    setting_changes.push_back(change);
  endfunction

  // Random setting, other than the enable, written at input clock due
  function automatic void schedule_random_setting(longint due);
    int which = $urandom_range(0, 6);
    if (which == SET_TONE_ENABLE) which = SET_RELEASE_PERIODS;
    case (which)
      SET_DC_SHIFT: schedule_setting(due, which, $urandom_range(0, 15));
      SET_SAT_LIMIT: schedule_setting(due, which, $urandom_range(0, 2));
      SET_DROP_LIMIT: schedule_setting(due, which, $urandom_range(0, 2));
      SET_VAR_FLOOR: schedule_setting(due, which, $urandom_range(0, 400));
      SET_TONE_GAIN: schedule_setting(due, which, $urandom_range(0, 3));
      SET_RELEASE_LEVEL: schedule_setting(due, which, $urandom_range(0, 2000000));
      default: schedule_setting(due, which, $urandom_range(0, 15));
    endcase
  endfunction

  // One clock: check the outputs, then drive and model the inputs
  task automatic tick(bit valid, bit sop, int index);
    inputs_t in;
    hint_t hint;
    int commits_before = model.commits;
    @(negedge clk);
    rst = reset_request;
    if (checking) begin
      checks++;
      void'(compare_observed("unit", dut_out, model));
      void'(compare_observed("reference", ref_out, ref_model));
      if (identity_check && (dut_out.m_data !== ref_out.m_data || dut_out.m_valid !== ref_out.m_valid)) begin
        errors++;
        if (errors <= 20) $display("MISMATCH canceller changed the output at cycle %0d", cycle);
      end
    end
    if (measuring && dut_out.m_valid) begin
      longint t = cycle - 8;
      for (int l = 0; l < LANES; l++) begin
        real angle = 2.0 * PI * tone_bins * t / N + tone_step * l;
        real di = $signed(dut_out.m_data[l*32+:16]);
        real dq = $signed(dut_out.m_data[l*32+16+:16]);
        real ri = $signed(ref_out.m_data[l*32+:16]);
        real rq = $signed(ref_out.m_data[l*32+16+:16]);
        corr_dut_i[l] += di * $cos(angle) + dq * $sin(angle);
        corr_dut_q[l] += dq * $cos(angle) - di * $sin(angle);
        corr_ref_i[l] += ri * $cos(angle) + rq * $sin(angle);
        corr_ref_q[l] += rq * $cos(angle) - ri * $sin(angle);
      end
    end

    // Record probed outputs against x = code << 4
    for (int k = 0; k < 2; k++) begin
      if (probe_clock[k] >= 0 && cycle - 8 == probe_clock[k]) begin
        probe_seen[k] = dut_out.m_valid;
        for (int l = 0; l < LANES; l++) begin
          int code_i = code_of(probe_words[k][l], 0);
          int code_q = code_of(probe_words[k][l], 16);
          probe_error_i[k][l] = $signed(dut_out.m_data[l*32+:16]) - code_i * 16;
          probe_error_q[k][l] = $signed(dut_out.m_data[l*32+16+:16]) - code_q * 16;
        end
      end
    end

    // Table entries take the mask posts
    if (dut_out.mask_post_valid) begin
      for (int l = 0; l < LANES; l++)
      table_bits[dut_out.mask_post_tag][l] = dut_out.mask_post_lanes[l] || l < masked_lanes;
    end

    // Lanes carry the next sample, the sideband this one
    for (int l = 0; l < LANES; l++) begin
      held_tvalid[l] = next_tvalid[l];
      held_tdata[l]  = next_tdata[l];
      make_sample(cycle + 1, l, next_tvalid[l], next_tdata[l]);
      s_lane_tvalid[l] = next_tvalid[l];
      s_lane_tdata[l*32+:32] = next_tdata[l];
    end
    s_valid = valid;
    s_sop = valid && sop;
    s_tag = 3'(frame_tag);
    s_index = 12'(index);
    for (int k = 0; k < 2; k++) begin
      if (cycle == probe_clock[k]) begin
        for (int l = 0; l < LANES; l++) probe_words[k][l] = held_tdata[l];
      end
    end
    tone_hint_valid = 1'b0;
    tone_hint_bin = '0;
    tone_hint_tag = '0;
    if (hints.size() > 0 && hints[0].due <= cycle) begin
      hint = hints.pop_front();
      tone_hint_valid = 1'b1;
      tone_hint_bin = 12'(hint.bin);
      tone_hint_tag = 3'(hint.tag);
    end
    fft_flag_valid = 1'b0;
    fft_flag_tag = '0;
    fft_flag_overflow = '0;
    if (overflow_posts.size() > 0 && overflow_posts[0].due <= cycle) begin
      overflow_post_t post = overflow_posts.pop_front();
      fft_flag_valid = 1'b1;
      fft_flag_tag = 3'(post.tag);
      fft_flag_overflow = LANES'(post.lanes);
    end
    for (int k = setting_changes.size() - 1; k >= 0; k--) begin
      if (setting_changes[k].due <= cycle) begin
        apply_setting(setting_changes[k].which, setting_changes[k].value);
        setting_changes.delete(k);
      end
    end
    cmd_unmask = '0;
    if (unmasks.size() > 0 && unmasks[0].due <= cycle) begin
      cmd_unmask = LANES'(unmasks[0].lanes);
      void'(unmasks.pop_front());
    end
    for (int d = 0; d < DEPTH; d++) begin
      for (int l = 0; l < LANES; l++) table_mask[d*LANES+l] = table_bits[d][l];
    end

    in.rst   = rst;
    in.valid = s_valid;
    in.sop   = s_sop;
    in.tag   = s_tag;
    in.index = s_index;
    for (int l = 0; l < MAX_LANES; l++) begin
      in.tvalid[l] = (l < LANES) ? held_tvalid[l] : 1'b1;
      in.tdata[l]  = (l < LANES) ? held_tdata[l] : 0;
      in.unmask[l] = (l < LANES) ? cmd_unmask[l] : 1'b0;
      for (int d = 0; d < DEPTH; d++) in.table_mask[d][l] = (l < LANES) ? table_bits[d][l] : 1'b0;
    end
    in.hint_valid = tone_hint_valid;
    in.hint_bin = tone_hint_bin;
    in.hint_tag = tone_hint_tag;
    in.fft_valid = fft_flag_valid;
    in.fft_tag = fft_flag_tag;
    for (int l = 0; l < MAX_LANES; l++) in.fft_overflow[l] = (l < LANES) ? fft_flag_overflow[l] : 1'b0;
    in.log2n = cfg_log2n;
    in.dc_shift = cfg_dc_shift;
    in.sat_limit = cfg_sat_limit;
    in.drop_limit = cfg_drop_limit;
    in.var_floor = cfg_var_floor;
    in.tone_enable = cfg_tone_enable;
    in.tone_gain = cfg_tone_gain;
    in.release_level = cfg_tone_release_level;
    in.release_periods = cfg_tone_release_periods;
    model.step(in);
    if (model.commits != commits_before && verbose) begin
      $display("    loop update at cycle %0d: angle %0d, state %0d", cycle, model.last_angle,
               model.state);
    end
    in.tone_enable = 1'b0;
    ref_model.step(in);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  endtask

  // Keep the hint and post queues in order of their clocks
  function automatic void add_hint(longint due, int bin, int tag);
    int place = hints.size();
    while (place > 0 && hints[place-1].due > due) place--;
    hints.insert(place, '{due: due, bin: bin, tag: tag});
  endfunction

  function automatic void add_overflow_post(longint due, int tag, int lanes);
    int place = overflow_posts.size();
    while (place > 0 && overflow_posts[place-1].due > due) place--;
    overflow_posts.insert(place, '{due: due, tag: tag, lanes: lanes});
  endfunction

  // One period of the framer, possibly cut short. The transform posts the
  // overflow of a complete frame ahead of its hint.
  task automatic run_period(int length = N, int hint_bin = -1, int overflow_lanes = 0);
    for (int n = 0; n < length; n++) tick(1'b1, n == 0, n);
    if (length == N) begin
      last_end = cycle - 1;
      add_overflow_post(cycle + N + 20, frame_tag, overflow_lanes);
      if (hint_bin >= 0) add_hint(cycle + N + 40, hint_bin, frame_tag);
    end
    frame_tag = (frame_tag + 1) % DEPTH;
  endtask

  task automatic run_gap(int clocks);
    for (int n = 0; n < clocks; n++) tick(1'b0, 1'b0, 0);
  endtask

  task automatic apply_reset(int clocks);
    reset_request = 1'b1;
    for (int n = 0; n < clocks; n++) tick(1'b0, 1'b0, 0);
    reset_request = 1'b0;
    run_gap(3);
  endtask

  task automatic clear_scenario();
    noise_rms = 60.0;
    tone_on = 0;
    tone_bins = 0.0;
    tone_amp = 0.0;
    tone_step = 0.0;
    stray_lane = -1;
    stray_bins = 0.0;
    masked_lanes = 0;
    burst_from = 0;
    burst_to = 0;
    chirp_on = 0;
    stuck_lane = -1;
    drop_lane = -1;
    clip_lane = -1;
    identity_check = 0;
    for (int l = 0; l < LANES; l++) dc_offset[l] = 20 * l - 30;
  endtask

  task automatic start_measure();
    for (int l = 0; l < LANES; l++) begin
      corr_dut_i[l] = 0.0;
      corr_dut_q[l] = 0.0;
      corr_ref_i[l] = 0.0;
      corr_ref_q[l] = 0.0;
    end
    measuring = 1;
  endtask

  function automatic real stop_measure();
    real tone_in = 0.0;
    real tone_out = 0.0;
    measuring = 0;
    for (int l = 0; l < LANES; l++) begin
      tone_in += corr_ref_i[l] ** 2 + corr_ref_q[l] ** 2;
      tone_out += corr_dut_i[l] ** 2 + corr_dut_q[l] ** 2;
    end
    if (tone_out < 1.0) tone_out = 1.0;
    return 10.0 * $log10(tone_in / tone_out);
  endfunction

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("CHECK FAILED: %s", what);
    end else begin
      $display("  ok: %s", what);
    end
  endtask

  // Convert between bin positions and frequency words
  function automatic longint bin_freq(real position);
    return longint'(position * (2.0 ** (32 - LOG2N))) & 64'hffff_ffff;
  endfunction

  function automatic real freq_error_bins(logic [31:0] freq, real position);
    longint delta = longint'(freq) - bin_freq(position);
    if (delta > 64'sh7fff_ffff) delta -= 64'sh1_0000_0000;
    if (delta < -64'sh8000_0000) delta += 64'sh1_0000_0000;
    return real'(delta) / (2.0 ** (32 - LOG2N));
  endfunction

  // Tone between bins k and k+1, started from the hints
  task automatic tone_run(string name, real step, int first_bin, int second_bin, int periods,
                          output real suppression);
    int hint_bins[2] = '{first_bin, second_bin};
    tone_on   = 1;
    tone_bins = 100.5;
    tone_amp  = 300.0;
    tone_step = step;
    noise_rms = 4.0;
    for (int p = 0; p < periods; p++) run_period(N, (p < 4) ? hint_bins[p%2] : -1);
    start_measure();
    run_period();
    suppression = stop_measure();
    $display("  %s: state %0d, frequency %h, suppression %.1f dB", name, dut_out.tone_state,
             dut_out.tone_freq, suppression);
  endtask

  // Reset with empty hint and post queues
  task automatic fresh_start();
    apply_reset(3);
    clear_scenario();
    hints.delete();
    overflow_posts.delete();
    starts_seen = 0;
  endtask

  // Tone strong enough to overflow the transform, short of clipping
  task automatic strong_tone(real position, real step);
    tone_on   = 1;
    tone_bins = position;
    tone_amp  = 1500.0;
    tone_step = step;
    noise_rms = 4.0;
  endtask

  // The canceller started once, from the coarse frequency of the model
  task automatic expect_coarse_start(real position, string what);
    real error = freq_error_bins(32'(start_freq_seen), position);
    real model_error = freq_error_bins(32'(model.started_freq), position);
    $display("  start at %h, %.3f bins from the tone, model %h from the %s rule, %.3f bins",
             32'(start_freq_seen), error, 32'(model.started_freq),
             model.started_coarse ? "coarse" : "bin", model_error);
    expect_true(starts_seen == 1 && model.started_coarse &&
                start_freq_seen == model.started_freq, what);
    expect_true(error < 0.5 && error > -0.5, "coarse frequency within half a bin of the tone");
  endtask

  // Every scenario of the unit
  task automatic run_scenarios();
    real suppression;
    real loop_error;

    // Clean lanes, canceller enabled but never started
    $display("scenario: clean lanes with hints that never pair");
    identity_check = 1;
    for (int p = 0; p < 5; p++) run_period(N, 37 + 200 * p);
    expect_true(dut_out.tone_state == STATE_OFF, "canceller stays off without paired hints");
    expect_true(dut_out.lane_mask == '0, "no lane masked on clean lanes");

    // Short frames and gaps
    $display("scenario: cut periods and gaps");
    run_period(N / 2 + 3);
    run_gap(17);
    run_period(5);
    run_period(N);
    run_period(1);
    run_gap(2);
    run_period(N);
    identity_check = 0;

    if (!SHORT) begin
      // Stuck lane masked after two periods, host unmask meets the hardware mask
      $display("scenario: stuck lane, dropouts and clipping");
      stuck_lane = 1;
      run_period();
      run_period(N / 3);
      run_period();
      unmasks.push_back('{due: last_end + 29, lanes: 2});
      run_period();
      expect_true(dut_out.lane_mask[1] == 1'b1, "stuck lane masked after two complete periods");
      expect_true(dut_out.event_lane_masked == 1'b0, "masking event is a single pulse");
      unmasks.push_back('{due: cycle + 100, lanes: 2});
      run_period();
      stuck_lane = -1;
      drop_lane = 0;
      drop_from = cycle + 100;
      drop_to = cycle + 110;
      run_period();
      clip_lane = LANES - 1;
      clip_from = cycle + 10;
      clip_to   = cycle + 20;
      run_period();
      clip_from = cycle + 500;
      clip_to   = cycle + 501;
      run_period();
      run_period();
      expect_true(dut_out.lane_mask[LANES-1] == 1'b1, "clipping lane masked after two periods");
      expect_true(dut_out.lane_mask[0] == 1'b0, "one dropout period masks nothing");
      unmasks.push_back('{due: cycle + 10, lanes: (1 << LANES) - 1});
      drop_lane = -1;
      clip_lane = -1;
      run_period();
      expect_true(dut_out.lane_mask == '0, "host unmask clears every lane");

      // A variance equal to the floor is no breach
      cfg_var_floor = 0;
      stuck_lane = 2;
      for (int p = 0; p < 4; p++) run_period();
      expect_true(dut_out.lane_mask == '0, "zero variance meets a zero floor without a breach");
      stuck_lane = -1;
      cfg_var_floor = 100;
    end

    // Cut periods of a bouncing trigger would breach the variance floor if they were
    // judged, so none of them may mask a healthy lane or count as history
    $display("scenario: bouncing trigger between complete periods");
    clear_scenario();
    run_period();
    for (int bounce = 0; bounce < 6; bounce++) run_period(3 + 7 * bounce);
    run_period();
    for (int bounce = 0; bounce < 4; bounce++) run_period(2);
    run_period();
    run_period();
    expect_true(dut_out.lane_mask == '0,
                "short periods of a bouncing trigger mask no healthy lane");
    if (!SHORT) begin
      // Mask a lane that breaches in two complete periods with bounces between them
      stuck_lane = LANES - 1;
      run_period();
      run_period(5);
      run_period(9);
      stuck_lane = -1;
      run_period(17);
      stuck_lane = LANES - 1;
      run_period();
      stuck_lane = -1;
      run_period(40);
      expect_true(dut_out.lane_mask == (LANES)'(1) << (LANES - 1),
                  "bounces between two breaching periods leave the history of that lane");
      unmasks.push_back('{due: cycle + 5, lanes: (1 << LANES) - 1});
      run_period();
      expect_true(dut_out.lane_mask == '0, "host unmask after the bounce scenario");
    end

    // Tone midway between bins, started half a bin off
    $display("scenario: tone midway between two bins");
    clear_scenario();
    apply_reset(3);
    tone_run("half-bin start", 0.7, 100, 100, 16, suppression);
    expect_true(starts_seen == 1 && start_freq_seen == bin_freq(100.0),
                "repeated hint starts the canceller at the centre of bin 100");
    loop_error = freq_error_bins(dut_out.tone_freq, 100.5);
    $display("  loop moved the frequency to %.4f bins", 100.5 + loop_error);
    expect_true(loop_error < 1.0 / 32 && loop_error > -1.0 / 32,
                "drift between half-period sums moves the frequency within 1/32 bin of the tone");
    expect_true(dut_out.tone_state == STATE_LOCKED, "canceller locked on a half-bin tone");
    expect_true(suppression >= 30.0, "tone midway between bins suppressed by 30 dB");

    // Dropout while locked
    $display("scenario: dropout period during lock");
    begin
      logic [31:0] freq_before;
      logic [31:0] freq_dropout;
      freq_before = dut_out.tone_freq;
      drop_lane = 0;
      drop_from = cycle + 300;
      drop_to = cycle + 305;
      run_period();
      drop_lane = -1;
      freq_dropout = dut_out.tone_freq;
      start_measure();
      run_period();
      suppression = stop_measure();
      $display("  period after the dropout: state %0d, suppression %.1f dB, frequency %h %h %h",
               dut_out.tone_state, suppression, freq_before, freq_dropout, dut_out.tone_freq);
      // The update of the period before the dropout lands in the dropout period, and
      // the update that the dropout period would make lands in the next one
      expect_true(freq_dropout != freq_before, "loop updates the frequency in a clean period");
      expect_true(dut_out.tone_freq == freq_dropout,
                  "dropout period on an unmasked lane makes no frequency update");
      expect_true(dut_out.tone_state == STATE_LOCKED, "still locked after a dropout period");
      expect_true(suppression >= 30.0, "next period after a dropout is still suppressed by 30 dB");
      start_measure();
      run_period();
      suppression = stop_measure();
      expect_true(suppression >= 30.0, "second period after a dropout is suppressed by 30 dB");
    end

    // Release when the tone goes away, with a zero count that releases after one
    // quiet period
    $display("scenario: release");
    cfg_tone_release_periods = 0;
    tone_on = 0;
    begin
      int quiet_periods = 0;
      while (quiet_periods < 5 && dut_out.tone_state != STATE_OFF) begin
        run_period();
        quiet_periods++;
      end
      $display("  released after %0d quiet periods", quiet_periods);
      expect_true(dut_out.tone_state == STATE_OFF, "canceller released after the tone stops");
      expect_true(quiet_periods == 2, "a zero release count releases in the first quiet period");
    end
    cfg_tone_release_periods = 2;
    run_period();
    identity_check = 1;
    run_period();
    run_period();
    identity_check = 0;

    // Strongest bin alternates between two neighbours
    $display("scenario: alternating strongest bin");
    clear_scenario();
    apply_reset(3);
    starts_seen = 0;
    tone_run("alternating hints", 0.3, 101, 100, SHORT ? 8 : 10, suppression);
    expect_true(starts_seen == 1 && start_freq_seen == bin_freq(100.5),
                "alternating neighbours start the canceller midway between them");
    expect_true(dut_out.tone_state != STATE_OFF, "alternating neighbours start the canceller");
    expect_true(suppression >= 30.0, "alternating-bin tone suppressed by 30 dB");

    // Lane amplitudes that sum to zero
    $display("scenario: tone whose lane amplitudes sum to zero");
    clear_scenario();
    apply_reset(3);
    // Half-wavelength spacing turns a 30 degree arrival by pi sin(30) = pi/2 per element,
    // so the lane amplitudes sum to zero for any multiple of four lanes
    begin
      real sum_i = 0.0;
      real sum_q = 0.0;
      for (int l = 0; l < LANES; l++) begin
        sum_i += $cos(PI * $sin(PI / 6.0) * l);
        sum_q += $sin(PI * $sin(PI / 6.0) * l);
      end
      expect_true(sum_i * sum_i + sum_q * sum_q < 1.0e-12,
                  "lane amplitudes of the 30 degree tone sum to zero");
    end
    tone_run("zero-sum array", PI * $sin(PI / 6.0), 100, 100, 16, suppression);
    expect_true(dut_out.tone_state == STATE_LOCKED, "canceller locks on a zero-sum tone");
    expect_true(suppression >= 30.0, "zero-sum tone suppressed by 30 dB");

    // Silent lanes give Z1 = Z2 = 0, so the drift sum is zero: the loop keeps the
    // frequency and the state, and the release test still counts
    $display("scenario: zero drift sum");
    clear_scenario();
    apply_reset(3);
    noise_rms = 0.0;
    for (int l = 0; l < LANES; l++) dc_offset[l] = 0;
    cfg_var_floor = 0;
    cfg_tone_release_level = 32'd0;
    starts_seen = 0;
    begin
      int commits_before;
      int zero_before;
      run_period(N, 100);
      run_period(N, 100);
      for (int p = 0; p < 3; p++) run_period();
      expect_true(starts_seen == 1 && dut_out.tone_state == STATE_ACQUIRING,
                  "paired hints start the canceller on silent lanes");
      commits_before = model.commits;
      zero_before = model.zero_drifts;
      for (int p = 0; p < 4; p++) run_period();
      $display("  %0d loop updates, %0d with a zero drift sum", model.commits - commits_before,
               model.zero_drifts - zero_before);
      expect_true(model.commits - commits_before >= 3 &&
                  model.zero_drifts - zero_before == model.commits - commits_before,
                  "every loop update on silent lanes has a zero drift sum");
      expect_true(dut_out.tone_freq == 32'(start_freq_seen),
                  "zero drift sum leaves the frequency at the start value");
      expect_true(dut_out.tone_state == STATE_ACQUIRING,
                  "zero drift sum leaves the canceller acquiring");
      cfg_tone_release_level = 32'd1;
      run_period();
      run_period();
      run_period();
      expect_true(dut_out.tone_state == STATE_OFF,
                  "release counts the periods with a zero drift sum");
    end
    cfg_var_floor = 100;
    cfg_tone_release_level = 32'd50000;

    // Settings written at every point of running periods, including the start,
    // the last sample, the clock after it and the gaps
    $display("scenario: settings changed while periods run");
    clear_scenario();
    apply_reset(3);
    cfg_tone_release_level = 32'd0;
    tone_on   = 1;
    tone_bins = 100.5;
    tone_amp  = 300.0;
    tone_step = 0.7;
    noise_rms = 30.0;
    stuck_lane = 1;
    for (int p = 0; p < 14; p++) begin
      longint start = cycle;
      if (p >= 4) begin
        schedule_random_setting(start);
        schedule_random_setting(start + 1);
        schedule_random_setting(start + N - 1);
        schedule_random_setting(start + N);
        schedule_random_setting(start + N + 1);
        for (int k = 0; k < 6; k++) schedule_random_setting(start + $urandom_range(2, N - 2));
      end
      if (p == 7) begin
        drop_lane = 2;
        drop_from = start + 40;
        drop_to = start + 41;
      end else begin
        drop_lane = -1;
      end
      run_period(N, (p < 4) ? 100 : -1);
      if (p == 9) begin
        schedule_random_setting(cycle + 2);
        run_gap(5);
        run_period(N / 2);
      end
    end
    expect_true(starts_seen >= 1, "canceller ran while the settings changed");
    begin
      bit state_held;
      stuck_lane = -1;
      if (dut_out.tone_state == STATE_OFF) begin
        run_period(N, 100);
        run_period(N, 100);
        run_period(N);
      end
      expect_true(dut_out.tone_state != STATE_OFF, "canceller on before the enable is cleared");
      schedule_setting(cycle + N / 2, SET_TONE_ENABLE, 0);
      run_period();
      state_held = dut_out.tone_state != STATE_OFF;
      run_period();
      expect_true(state_held && dut_out.tone_state == STATE_OFF,
                  "enable cleared within a period turns the canceller off at the next start");
    end
    cfg_dc_shift = 6;
    cfg_sat_limit = 0;
    cfg_drop_limit = 2;
    cfg_var_floor = 100;
    cfg_tone_enable = 1;
    cfg_tone_gain = 1;
    cfg_tone_release_level = 32'd50000;
    cfg_tone_release_periods = 2;

    // Reset in mid-period, then traffic at once
    $display("scenario: reset in mid-traffic");
    run_period(N / 4);
    apply_reset(2);
    clear_scenario();
    run_period();
    run_period();

    // Overflowed hint pair far from a strong tone
    $display("scenario: start from the coarse frequency of an overflowed pair");
    fresh_start();
    strong_tone(300.3, PI / 2.0);
    run_period(N, 20, (1 << LANES) - 1);
    run_period(N, N / 2 + 200, (1 << LANES) - 1);
    for (int p = 0; p < 12; p++) run_period();
    expect_coarse_start(300.3, "overflowed hints start the canceller at the coarse frequency");
    start_measure();
    run_period();
    suppression = stop_measure();
    loop_error = freq_error_bins(dut_out.tone_freq, 300.3);
    $display("  state %0d, %.4f bins from the tone, suppression %.1f dB", dut_out.tone_state,
             loop_error, suppression);
    expect_true(dut_out.tone_state == STATE_LOCKED, "canceller locked after a coarse start");
    expect_true(loop_error < 1.0 / 32 && loop_error > -1.0 / 32,
                "loop moves a coarse start within 1/32 bin of the tone");
    expect_true(suppression >= 30.0, "tone after a coarse start suppressed by 30 dB");

    // One overflowed hint of the two is enough, in either order
    $display("scenario: clean hint after an overflowed one");
    fresh_start();
    strong_tone(160.6, 0.7);
    run_period(N, 20, (1 << LANES) - 1);
    run_period(N, N / 2 + 100);
    for (int p = 0; p < 4; p++) run_period();
    expect_coarse_start(160.6, "an overflowed previous hint starts at the coarse frequency");

    $display("scenario: overflowed hint after a clean one");
    fresh_start();
    strong_tone(230.8, 0.7);
    run_period(N, 20);
    run_period(N, N / 2 + 100, 1);
    for (int p = 0; p < 4; p++) run_period();
    expect_coarse_start(230.8, "an overflowed new hint starts at the coarse frequency");

    // An overflow on a masked lane is not an overflow of the frame. The first
    // period after the reset opens with a sample that is not yet stuck and
    // does not breach, so three stuck periods are run before the posts.
    $display("scenario: overflow on a masked lane");
    fresh_start();
    strong_tone(300.3, PI / 2.0);
    stuck_lane = 1;
    run_period();
    run_period();
    run_period();
    begin
      int first_tag;
      first_tag = frame_tag;
      run_period(N, 20, 1 << 1);
      run_period(N, N / 2 + 200, 1 << 1);
      run_period(N, 40, (1 << 1) | (1 << 2));
      run_period();
      run_period();
      expect_true(table_bits[first_tag][1] && table_bits[(first_tag + 1) % DEPTH][1],
                  "stuck lane masked in both periods whose overflow posts");
    end

    // The second hint came in the period before the last one, so a start
    // that it made would have shown at the last period start
    expect_true(starts_seen == 0 && dut_out.tone_state == STATE_OFF,
                "overflow on a masked lane alone leaves distant hints unpaired");
    run_period();
    expect_coarse_start(300.3, "overflow on an unmasked lane starts at the coarse frequency");
    stuck_lane = -1;

    // A masked lane with a large DC and no DC removal would pull the angle of
    // the coarse sum far from the tone
    $display("scenario: masked lane left out of the coarse sum");
    fresh_start();
    strong_tone(300.3, PI / 2.0);
    for (int l = 0; l < LANES; l++) dc_offset[l] = 0;
    dc_offset[1] = 400;
    schedule_setting(cycle, SET_DC_SHIFT, 0);
    drop_lane = 1;
    drop_from = cycle + N - 10;
    drop_to = cycle + N + 10;
    run_period();
    run_period();
    begin
      int first_tag;
      first_tag = frame_tag;
      run_period(N, 20, 1);
      run_period(N, N / 2 + 200, 1);
      run_period();
      run_period();
      run_period();
      expect_true(table_bits[first_tag][1] && table_bits[(first_tag + 1) % DEPTH][1],
                  "lane with dropouts masked in the hinted periods");
    end
    expect_coarse_start(300.3, "masked lane left out of the coarse sum");
    schedule_setting(cycle, SET_DC_SHIFT, 6);
    run_period();

    // Clip the tone on every lane. A pair that holds a saturated sample is
    // left out of the lane sums. Only the model's start frequency is checked,
    // because the clipped tone moves the coarse frequency by up to 19 bins at
    // N = 4,096.
    $display("scenario: pairs with a saturated sample left out");
    fresh_start();
    strong_tone(300.3, PI / 2.0);
    tone_amp = 2200.0;
    run_period(N, 20, 1);
    run_period(N, N / 2 + 200, 1);
    for (int p = 0; p < 3; p++) run_period();
    $display("  start at %h, %.3f bins from the tone, model %h", 32'(start_freq_seen),
             freq_error_bins(32'(start_freq_seen), 300.3), 32'(model.started_freq));
    expect_true(starts_seen == 1 && model.started_coarse && start_freq_seen == model.started_freq,
                "pairs with a saturated sample left out of the coarse sum");

    // A period of zero samples has a zero lag sum and a coarse frequency of 0
    $display("scenario: zero lag sum");
    fresh_start();
    noise_rms = 0.0;
    for (int l = 0; l < LANES; l++) dc_offset[l] = 0;
    run_period(N, 20, 1);
    run_period(N, N / 2 + 200, 1);
    for (int p = 0; p < 3; p++) run_period();
    $display("  start at %h, model %h", 32'(start_freq_seen), 32'(model.started_freq));
    expect_true(starts_seen == 1 && model.started_coarse && start_freq_seen == 0 &&
                model.started_freq == 0, "zero lag sum starts the canceller at frequency 0");

    // A tone on samples 1 to 9 alone, without DC removal, leaves every lag-16
    // product zero, so the coarse frequency is the lag-one angle alone. Sample
    // 3 of lane 0 saturates, which leaves its two lag-one pairs out.
    $display("scenario: zero lag-16 sum");
    fresh_start();
    strong_tone(300.3, PI / 2.0);
    noise_rms = 0.0;
    for (int l = 0; l < LANES; l++) dc_offset[l] = 0;
    schedule_setting(cycle, SET_DC_SHIFT, 0);
    run_gap(2);
    for (int p = 0; p < 2; p++) begin
      burst_from = cycle + 1;
      burst_to = cycle + 10;
      clip_lane = 0;
      clip_from = cycle + 3;
      clip_to = cycle + 4;
      run_period(N, (p == 0) ? 20 : N / 2 + 200, 1);
    end
    clip_lane = -1;
    for (int p = 0; p < 3; p++) run_period();
    $display("  start at %h, %.3f bins from the tone, model %h", 32'(start_freq_seen),
             freq_error_bins(32'(start_freq_seen), 300.3), 32'(model.started_freq));
    expect_true(starts_seen == 1 && model.started_coarse && start_freq_seen == model.started_freq,
                "burst periods start the canceller at the model's coarse frequency");
    expect_true(start_freq_seen != 0 && start_freq_seen[15:0] == 16'd0,
                "zero lag-16 sum leaves the lag-one frequency unchanged");
    schedule_setting(cycle, SET_DC_SHIFT, 6);
    run_period();

    // A cut period with the same tag keeps the coarse frequency of the complete one
    $display("scenario: cut period stores no coarse frequency");
    fresh_start();
    strong_tone(300.3, PI / 2.0);
    begin
      int  cut_tag;
      real cut_error;
      cut_tag = frame_tag;
      run_period(N, -1, (1 << LANES) - 1);
      tone_bins = 150.7;
      for (int p = 0; p < DEPTH - 1; p++) run_period();
      expect_true(frame_tag == cut_tag, "cut period takes the tag of the complete one");
      run_period(N / 2 + 5);
      add_hint(cycle + 100, 20, cut_tag);
      add_hint(cycle + 200, N / 2 + 200, cut_tag);
      run_period();
      run_period();
      run_period();
      expect_coarse_start(300.3, "hints of the tag start at the complete period's frequency");
      cut_error = freq_error_bins(32'(start_freq_seen), 150.7);
      expect_true(cut_error > 10.0 || cut_error < -10.0,
                  "cut period left the stored coarse frequency alone");
    end

    // Shift of 0 applied at a period's opening, after a fast shift built a DC estimate
    $display("scenario: DC shift of 0 at a period start");
    fresh_start();
    noise_rms = 2.0;
    for (int l = 0; l < LANES; l++) dc_offset[l] = (l % 2 == 0) ? 20 + 10 * (l % 4) : -25 - 10 * (l % 4);
    schedule_setting(cycle, SET_DC_SHIFT, 3);
    run_period();
    run_period();
    probe_clock[0] = cycle + N - 1;
    run_period();
    probe_clock[1] = cycle;
    schedule_setting(cycle, SET_DC_SHIFT, 0);
    run_period();
    run_period();
    begin
      bit estimate_built;
      bit clear_at_start;
      estimate_built = probe_seen[0];
      clear_at_start = probe_seen[1];
      for (int l = 0; l < LANES; l++) begin
        int estimate;
        estimate = -probe_error_i[0][l] / 16;
        if (estimate < 10 && estimate > -10) estimate_built = 0;
        if (probe_error_i[1][l] != 0 || probe_error_q[1][l] != 0) clear_at_start = 0;
        if (verbose)
          $display("    lane %0d: last sample off by %0d %0d, first sample off by %0d %0d", l,
                   probe_error_i[0][l], probe_error_q[0][l], probe_error_i[1][l],
                   probe_error_q[1][l]);
      end
      $display("  lane 0 DC estimate %0d codes before the clear", -probe_error_i[0][0] / 16);
      expect_true(estimate_built, "shift of 3 removes at least 10 codes of DC on every lane");
      expect_true(clear_at_start, "sample 0 of the period that opens with a shift of 0 has y = x");
    end
    cfg_dc_shift = 6;
    run_period();
  endtask

  // Turn the canceller off, then start it from the stored coarse frequency of a tag
  task automatic start_from_tag(int tag, real position, output real error);
    int starts_before = starts_seen;

    // Drive the enable inside a clock, so that the unit and the model see it together
    schedule_setting(cycle, SET_TONE_ENABLE, 0);
    run_gap(2);
    schedule_setting(cycle, SET_TONE_ENABLE, 1);
    add_hint(cycle + 3, 20, tag);
    add_hint(cycle + 6, N / 2 + 200, tag);
    run_gap(10);
    run_period(N / 2 + 5);
    run_gap(2);
    error = freq_error_bins(32'(start_freq_seen), position);
    $display("  tag %0d: start at %h, model %h, %.3f bins from the tone at %.2f", tag,
             32'(start_freq_seen), 32'(model.started_freq), error, position);
    expect_true(starts_seen == starts_before + 1 && model.started_coarse &&
                start_freq_seen == model.started_freq,
                $sformatf("overflowed hints of tag %0d start at the model's coarse frequency", tag));
  endtask

  // Wait for every overflow post of the transform
  task automatic drain_overflow_posts();
    while (overflow_posts.size() > 0) run_gap(1);
    run_gap(2);
  endtask

  task automatic run_coarse_cases();
    real position[DEPTH];
    real error;
    real cut_position;
    int  first_cut_tag;
    int  unmasked_tag;
    int  masked_tag;

    // Store a different tone under every tag
    $display("scenario: coarse frequency of every tag at N = %0d", N);
    fresh_start();
    strong_tone(0.0, PI / 2.0);
    for (int g = 0; g < DEPTH; g++) position[g] = 150.3 + 97.37 * g;
    cut_position = 950.45;
    for (int p = 0; p < DEPTH; p++) begin
      tone_bins = position[frame_tag];
      run_period(N, -1, (1 << LANES) - 1);
    end
    drain_overflow_posts();

    // Cut periods carry a distant tone, so a stored cut period would move the start
    tone_bins = cut_position;
    first_cut_tag = frame_tag;
    run_period(N / 2 + 5);
    for (int k = 0; k < DEPTH; k++) begin
      int tag = (first_cut_tag + k) % DEPTH;
      start_from_tag(tag, position[tag], error);
      expect_true(error < 0.5 && error > -0.5,
                  $sformatf("tag %0d start within half a bin of its complete period's tone", tag));
    end

    // Give the lane that is masked a tone of its own. Its offset of N/64
    // turns the lag-16 sum by a quarter turn, where an offset of N/16 would
    // leave that sum's angle alone.
    $display("scenario: masked lane left out of the coarse sum at N = %0d", N);
    fresh_start();
    strong_tone(300.3, PI / 2.0);
    stray_lane = LANES - 1;
    stray_bins = 300.3 + N / 64;
    clip_lane = stray_lane;
    unmasked_tag = frame_tag;
    clip_from = cycle + 10;
    clip_to = cycle + 11;
    run_period(N, -1, (1 << LANES) - 1);
    clip_from = cycle + 10;
    clip_to = cycle + 11;
    run_period(N, -1, (1 << LANES) - 1);
    clip_lane = -1;
    masked_tag = frame_tag;
    run_period(N, -1, (1 << LANES) - 1);
    expect_true(dut_out.lane_mask == (LANES)'(1) << stray_lane,
                "lane clipped in two periods is masked");
    drain_overflow_posts();

    start_from_tag(masked_tag, 300.3, error);
    expect_true(error < 0.5 && error > -0.5,
                "period with the lane masked starts within half a bin of the other lanes' tone");
    start_from_tag(unmasked_tag, 300.3, error);
    expect_true(error > 1.0 || error < -1.0,
                "period with the lane unmasked counts its tone in the sum");
    stray_lane = -1;
  endtask

  // Chirp lengths of the sounding cases at this N
  function automatic int sounding_length(int g);
    case (N)
      1024: return (g % 3 == 0) ? 127 : (g % 3 == 1) ? 251 : 509;
      2048: return 509;
      default: return (g % 2 == 0) ? 127 : 1021;
    endcase
  endfunction

  // Lanes masked in sounding case g, from one to all but one
  function automatic int sounding_masked(int g);
    int counts[DEPTH] = '{0, 1, LANES - 1, 0, LANES / 2, 1, LANES - 1, 0};
    return counts[g];
  endfunction

  // Tone placement of sounding case g against the chirp's centre c
  function automatic real sounding_tone(int g, real c);
    case (g)
      0: return c - N / 4 - 30.5;
      1: return c + N / 4 + 0.7;
      2: return N / 2 - 2.4;
      3: return -N / 4 - 0.6;
      4: return -N / 2 + 1.7;
      5: return c - N / 8 + 0.45;
      6: return c + 10.2;
      default: return N / 2 - 0.8;
    endcase
  endfunction

  // A chirp over part of the band with a tone 20 dB stronger, one case per
  // tag, each started from its stored coarse frequency
  task automatic run_sounding_cases();
    real position[DEPTH];
    real error;
    int  first_tag;
    int  worst_tag;
    real worst_error;

    $display("scenario: sounding chirp with a tone 20 dB stronger at N = %0d, %0d lanes", N, LANES);
    fresh_start();
    noise_rms  = 60.0;
    chirp_on   = 1;
    chirp_amp  = 85.0;
    tone_on    = 1;
    tone_amp   = 849.0;
    for (int p = 0; p < DEPTH; p++) begin
      int  g = frame_tag;
      int  length = sounding_length(g);
      int  first = (g == 0) ? N / 2 - 4 : (g * 3 * N / 8 + N / 2 - length / 2 + 60) % N;
      real centre = first + (length - 1) / 2.0;
      position[g]  = sounding_tone(g, centre);
      if (position[g] >= N / 2) position[g] -= N;
      chirp_first  = first;
      chirp_length = length;
      chirp_step   = 0.9;
      tone_bins    = position[g];
      tone_step    = (g % 2 == 0) ? 0.3 : PI / 2.0;
      masked_lanes = sounding_masked(g);
      stray_bins   = position[g] + N / 64 + 3.7;
      $display("  tag %0d: chirp of %0d bins from bin %0d, tone at %.2f, %.2f rad a lane, %0d lanes masked",
               g, length, first, position[g], tone_step, masked_lanes);
      run_period(N, -1, (1 << LANES) - 1);
    end
    masked_lanes = 0;
    drain_overflow_posts();

    first_tag = frame_tag;
    worst_tag = 0;
    worst_error = 0.0;
    for (int k = 0; k < DEPTH; k++) begin
      int tag = (first_tag + k) % DEPTH;
      start_from_tag(tag, position[tag], error);
      if ((error < 0 ? -error : error) > (worst_error < 0 ? -worst_error : worst_error)) begin
        worst_tag = tag;
        worst_error = error;
      end
      expect_true(error < 0.5 && error > -0.5,
                  $sformatf("tag %0d coarse frequency within half a bin of the tone", tag));
    end
    $display("  largest error %.3f bins, tag %0d", worst_error, worst_tag);
  endtask

  initial begin
    void'($urandom(SEED));
    model = new(LANES);
    ref_model = new(LANES);
    cycle = 0;
    errors = 0;
    checks = 0;
    checking = 0;
    starts_seen = 0;
    start_freq_seen = 0;
    measuring = 0;
    frame_tag = 0;
    for (int d = 0; d < DEPTH; d++) for (int l = 0; l < LANES; l++) table_bits[d][l] = 0;
    for (int l = 0; l < LANES; l++) begin
      next_tvalid[l] = 1;
      next_tdata[l]  = 0;
    end
    rst = 1'b1;
    reset_request = 1'b1;
    verbose = $test$plusargs("verbose");
    s_valid = 0;
    s_sop = 0;
    s_tag = 0;
    s_index = 0;
    s_lane_tvalid = '0;
    s_lane_tdata = '0;
    cmd_unmask = '0;
    table_mask = '0;
    tone_hint_valid = 0;
    tone_hint_bin = 0;
    tone_hint_tag = 0;
    fft_flag_valid = 0;
    fft_flag_tag = 0;
    fft_flag_overflow = '0;
    for (int k = 0; k < 2; k++) begin
      probe_clock[k] = -1;
      probe_seen[k] = 0;
    end
    cfg_log2n = LOG2N;
    cfg_dc_shift = 6;
    cfg_sat_limit = 0;
    cfg_drop_limit = 2;
    cfg_var_floor = 100;
    cfg_tone_enable = 1;
    cfg_tone_gain = 1;
    cfg_tone_release_level = 32'd50000;
    cfg_tone_release_periods = 2;
    clear_scenario();

    $display("tb_bw_ingress: %0d lanes, N = %0d, seed %0d", LANES, N, SEED);
    apply_reset(4);
    checking = 1;

    if (COARSE_ONLY) run_coarse_cases();
    else run_scenarios();
    if (COARSE_ONLY || LOG2N == 10) run_sounding_cases();

    @(negedge clk);
    $display("tb_bw_ingress: %0d cycles, %0d checks, %0d errors", cycle, checks, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
