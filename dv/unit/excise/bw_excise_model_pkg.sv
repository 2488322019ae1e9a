// Excision reference model

package bw_excise_model_pkg;

  localparam int MAX_LANES = 16;
  localparam int TABLE_DEPTH = 8;
  localparam int LATENCY = 23;
  localparam int LOOK_AHEAD = 8;
  localparam int SETTINGS_DELAY = 15;
  localparam int BUDGET = 16;

  // Inputs of one clock
  typedef struct {
    bit rst;
    bit valid;
    bit sop;
    int tag;
    int index;
    int data_i[MAX_LANES];
    int data_q[MAX_LANES];
    bit table_mask[TABLE_DEPTH][MAX_LANES];
    int table_ratio[TABLE_DEPTH];
    bit table_enable[TABLE_DEPTH];
    int log2n;
  } inputs_t;

  typedef struct {
    longint due;
    bit     valid;
    bit     sop;
    int     tag;
    int     index;
    bit     zero;
    int     data_i[MAX_LANES];
    int     data_q[MAX_LANES];
  } beat_t;

  typedef struct {
    longint due;
    int     zeroed;
    int     over;
    bit     hint;
    int     hint_bin;
    int     hint_tag;
  } stat_t;

  // One clock of the stream as it arrived
  typedef struct {
    longint clock;
    inputs_t in;
    longint power;
    int position;
    bit in_frame;
    bit final_bin;
  } arrival_t;

  typedef struct {
    int     bin;
    longint power;
  } ranked_t;

  class excise_model;
    int lanes;
    longint clock;

    // Input side
    bit in_frame;
    int position;
    bit mask[MAX_LANES];
    arrival_t history[$];

    // Settings latched at the decision point
    int ratio;
    bit enable;

    // Budget state
    int prior[$];
    int zeroed;
    int reserve;
    int over;
    ranked_t ranked[$];
    bit best_valid;
    longint best_power;
    int best_bin;
    int frame_tag;

    beat_t beats[$];
    stat_t stats[$];

    // Counters for the testbench
    int frames;
    int zeroed_total;

    function new(int lane_count);
      lanes = lane_count;
      clock = 0;
      reset();
    endfunction

    function void reset();
      in_frame = 0;
      position = 0;
      ratio = 0;
      enable = 0;
      prior.delete();
      zeroed = 0;
      reserve = 0;
      over = 0;
      ranked.delete();
      best_valid = 0;
      frame_tag = 0;
      history.delete();
      beats.delete();
      stats.delete();
      for (int l = 0; l < MAX_LANES; l++) mask[l] = 0;
    endfunction

    function longint power_at(int offset);
      if (offset < 0 || offset >= history.size()) return 0;
      return history[offset].power;
    endfunction

    // Decide the bin that arrived eight clocks ago
    function void decide(int slot);
      arrival_t bin = history[slot];
      longint ahead = 0;
      longint behind = 0;
      longint mean;
      bit candidate;
      bit prior_bin = 0;
      bit zero = 0;
      beat_t beat;
      int n = 1 << bin.in.log2n;

      for (int k = 1; k <= LOOK_AHEAD; k++) begin
        ahead += power_at(slot + k);
        behind += power_at(slot - k);
      end
      if (bin.position < LOOK_AHEAD) mean = ahead >> 3;
      else if (bin.position > n - 1 - LOOK_AHEAD) mean = behind >> 3;
      else mean = (ahead + behind) >> 4;
      candidate = enable && (bin.power * 256 > longint'(ratio) * mean);

      if (bin.in_frame) begin
        if (bin.in.valid && bin.in.sop) begin
          zeroed = 0;
          reserve = prior.size();
          over = 0;
          ranked.delete();
          best_valid = 0;
          frame_tag = bin.in.tag;
        end
        foreach (prior[p]) if (prior[p] == bin.in.index) prior_bin = 1;
        if (prior_bin) begin
          zero = candidate && zeroed < BUDGET;
          if (reserve > 0) reserve--;
        end else if (candidate) begin
          zero = zeroed + reserve < BUDGET;
          if (!zero) over++;
        end
        if (zero) begin
          zeroed++;
          if (!best_valid || bin.power > best_power) begin
            best_valid = 1;
            best_power = bin.power;
            best_bin   = bin.in.index;
          end
        end
        if (candidate) begin
          ranked_t entry;
          int place = 0;
          entry.bin   = bin.in.index;
          entry.power = bin.power;
          while (place < ranked.size() && ranked[place].power >= bin.power) place++;
          if (place < BUDGET) ranked.insert(place, entry);
          if (ranked.size() > BUDGET) void'(ranked.pop_back());
        end
        if (bin.final_bin) begin
          stat_t stat;
          stat.due = bin.clock + LATENCY;
          stat.zeroed = zeroed;
          stat.over = over;
          stat.hint = zeroed > 0;
          stat.hint_bin = best_bin;
          stat.hint_tag = frame_tag;
          stats.push_back(stat);
          prior.delete();
          foreach (ranked[r]) prior.push_back(ranked[r].bin);
          frames++;
          zeroed_total += zeroed;
        end
      end

      beat.due   = bin.clock + LATENCY;
      beat.valid = bin.in.valid;
      beat.sop   = bin.in.valid && bin.in.sop;
      beat.tag   = bin.in.tag;
      beat.index = bin.in.index;
      beat.zero  = zero;
      for (int l = 0; l < lanes; l++) begin
        beat.data_i[l] = (zero || !bin.in.valid) ? 0 : bin.in.data_i[l];
        beat.data_q[l] = (zero || !bin.in.valid) ? 0 : bin.in.data_q[l];
      end
      beats.push_back(beat);
    endfunction

    function void step(inputs_t in);
      arrival_t arrival;
      longint total = 0;
      int n = 1 << in.log2n;
      int decide_slot;

      if (in.rst) begin
        reset();
        clock++;
        return;
      end

      // Frame position and mask
      if (in.valid && in.sop) begin
        for (int l = 0; l < lanes; l++) mask[l] = in.table_mask[in.tag][l];
      end
      position = in.sop ? 0 : (position + 1) % 4096;
      arrival.clock = clock;
      arrival.in = in;
      arrival.position = position;
      arrival.in_frame = in.valid && (in.sop || in_frame);
      arrival.final_bin = arrival.in_frame && position == n - 1;
      if (in.valid) begin
        for (int l = 0; l < lanes; l++) begin
          if (!mask[l]) total += in.data_i[l] * in.data_i[l] + in.data_q[l] * in.data_q[l];
        end
      end
      arrival.power = total >> 8;
      in_frame = arrival.in_frame && !arrival.final_bin;
      history.push_back(arrival);

      // Settings of the frame whose sop reaches the decision point
      if (history.size() > SETTINGS_DELAY) begin
        arrival_t at_settings = history[history.size()-1-SETTINGS_DELAY];
        if (at_settings.clock == clock - SETTINGS_DELAY && at_settings.in.valid && at_settings.in.sop) begin
          ratio  = in.table_ratio[at_settings.in.tag];
          enable = in.table_enable[at_settings.in.tag];
        end
      end

      // Decide the bin whose settings were just latched
      decide_slot = history.size() - 1 - SETTINGS_DELAY;
      if (decide_slot >= 0) decide(decide_slot);
      while (history.size() > 2 * LOOK_AHEAD + SETTINGS_DELAY + 2) void'(history.pop_front());
      clock++;
    endfunction

    function beat_t expected_beat();
      beat_t none;
      none.valid = 0;
      none.sop   = 0;
      none.tag   = 0;
      none.index = 0;
      none.zero  = 0;
      for (int l = 0; l < MAX_LANES; l++) begin
        none.data_i[l] = 0;
        none.data_q[l] = 0;
      end
      while (beats.size() > 0 && beats[0].due < clock) void'(beats.pop_front());
      if (beats.size() > 0 && beats[0].due == clock) return beats[0];
      return none;
    endfunction

    function bit expected_stat(output stat_t stat);
      while (stats.size() > 0 && stats[0].due < clock) void'(stats.pop_front());
      if (stats.size() > 0 && stats[0].due == clock) begin
        stat = stats[0];
        return 1;
      end
      return 0;
    endfunction

  endclass

endpackage
