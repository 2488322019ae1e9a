// Detection reference model

package bw_detect_model_pkg;

  localparam int BINS = 1024;
  localparam int RANKS = 8;
  localparam int MAX_SLOTS = 16;

  typedef struct {
    int unsigned     slot;
    int unsigned     direction;
    int unsigned     rank;
    bit              paused;
    int unsigned     period;
    longint unsigned timestamp;
    int unsigned     bin;
    int unsigned     w0;
    int unsigned     power;
    int unsigned     floor;
    int unsigned     count;
    int unsigned     set;
  } path_t;

  // Settings of one period, as the period table holds them
  typedef struct {
    bit              invalid;
    bit              paused;
    bit              enable;
    int unsigned     tail;
    int unsigned     thresh;
    int unsigned     w0;
    bit              slot_enable[MAX_SLOTS];
    int unsigned     slot_hi[MAX_SLOTS];
    int unsigned     period;
    longint unsigned timestamp;
    int unsigned     set;
  } period_t;

  function automatic int unsigned power_of(int i, int q);
    longint p = longint'(i) * i + longint'(q) * q;
    return int'(p);
  endfunction

  function automatic logic [255:0] pack(path_t path);
    logic [255:0] beat = '0;
    beat[3:0]     = 4'd1;
    beat[7:4]     = 4'(path.slot);
    beat[13:8]    = 6'(path.direction);
    beat[16:14]   = 3'(path.rank);
    beat[17]      = path.paused;
    beat[31:24]   = 8'(path.set);
    beat[63:32]   = path.period;
    beat[127:64]  = path.timestamp;
    beat[137:128] = 10'(path.bin);
    beat[155:144] = 12'(path.w0);
    beat[191:160] = path.power;
    beat[223:192] = path.floor;
    beat[227:224] = 4'(path.count);
    return beat;
  endfunction

  class detect_model;
    int slots;

    function new(int slots);
      this.slots = slots;
    endfunction

    // Mean power over the last 64 << tail bins, truncated
    function automatic int unsigned floor_of(int unsigned power[BINS], int unsigned tail);
      longint unsigned sum = 0;
      int length = 64 << tail;
      for (int j = BINS - length; j < BINS; j++) sum += power[j];
      return int'(sum >> (6 + tail));
    endfunction

    // Peaks sorted by power, then by bin, at most 8
    function automatic void peaks_of(int unsigned power[BINS], ref int unsigned list_power[$],
                                     ref int unsigned list_bin[$]);
      int unsigned all_power[$];
      int unsigned all_bin  [$];
      list_power.delete();
      list_bin.delete();
      for (int j = 0; j < BINS; j++) begin
        longint left = (j == 0) ? 0 : power[j-1];
        longint right = (j == BINS - 1) ? 0 : power[j+1];
        if (power[j] > left && power[j] >= right) begin
          all_power.push_back(power[j]);
          all_bin.push_back(j);
        end
      end
      // Stable selection: strongest first, the lower bin on a tie
      for (int r = 0; r < RANKS && all_power.size() > 0; r++) begin
        int best = 0;
        for (int k = 1; k < all_power.size(); k++) begin
          if (all_power[k] > all_power[best]) best = k;
        end
        list_power.push_back(all_power[best]);
        list_bin.push_back(all_bin[best]);
        all_power.delete(best);
        all_bin.delete(best);
      end
    endfunction

    // Records of one complete window
    function automatic void records_of(period_t setup, int unsigned power[][BINS],
                                       ref path_t records[$], ref int unsigned floors[]);
      records.delete();
      floors = new[slots];
      for (int s = 0; s < slots; s++) begin
        int unsigned list_power[$];
        int unsigned list_bin[$];
        int unsigned floor_value;
        int count = 0;
        floor_value = floor_of(power[s], setup.tail);
        floors[s]   = floor_value;
        if (setup.invalid || !setup.enable || !setup.slot_enable[s]) continue;
        peaks_of(power[s], list_power, list_bin);
        foreach (list_power[r]) begin
          if (longint'(list_power[r]) * 256 > longint'(setup.thresh) * floor_value) count++;
        end
        for (int r = 0; r < count; r++) begin
          path_t path;
          path.slot      = s;
          path.direction = 16 * setup.slot_hi[s] + s;
          path.rank      = r;
          path.paused    = setup.paused;
          path.set       = setup.set;
          path.period    = setup.period;
          path.timestamp = setup.timestamp;
          path.bin       = list_bin[r];
          path.w0        = setup.w0;
          path.power     = list_power[r];
          path.floor     = floor_value;
          path.count     = count;
          records.push_back(path);
        end
      end
    endfunction
  endclass

endpackage
