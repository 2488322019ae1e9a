// PDAP reference model

package bw_pdap_model_pkg;

  localparam int BINS = 1024;
  localparam int DIRECTIONS = 64;
  localparam int BODY_BEATS = 128;

  typedef struct {
    logic [255:0] data;
    bit           first;
    bit           last;
  } beat_t;

  class pdap_model;
    int              slots;
    longint unsigned acc         [DIRECTIONS] [BINS];
    bit              empty       [DIRECTIONS];
    int unsigned     periods     [DIRECTIONS];
    int unsigned     last_period [DIRECTIONS];
    longint unsigned timestamp   [DIRECTIONS];
    int unsigned     valid_count;
    int unsigned     epoch;
    longint unsigned saturations;
    beat_t           drain       [         $];

    function new(int slots);
      this.slots = slots;
      reset();
    endfunction

    function void reset();
      for (int d = 0; d < DIRECTIONS; d++) begin
        empty[d] = 1;
        periods[d] = 0;
        last_period[d] = 0;
        timestamp[d] = 0;
      end
      valid_count = 0;
      epoch = 0;
      saturations = 0;
      drain.delete();
    endfunction

    // Add one window to the directions of its enabled slots
    function void add_window(int unsigned power[][BINS], bit slot_enable[], int slot_hi[],
                             int unsigned period, longint unsigned stamp);
      for (int s = 0; s < slots; s++) begin
        int d = 16 * slot_hi[s] + s;
        if (!slot_enable[s]) continue;
        for (int j = 0; j < BINS; j++) begin
          longint unsigned sum = (empty[d] ? 0 : acc[d][j]) + power[s][j];
          if (sum > 64'hffff_ffff) begin
            sum = 64'hffff_ffff;
            saturations++;
          end
          acc[d][j] = sum;
        end
        periods[d] = empty[d] ? 1 : periods[d] + 1;
        last_period[d] = period;
        timestamp[d] = stamp;
        empty[d] = 0;
      end
    endfunction

    // Count an added period; returns 1 when it ends the epoch
    function bit count_period(int unsigned epoch_len);
      valid_count = (valid_count == 16'hffff) ? valid_count : valid_count + 1;
      return epoch_len != 0 && valid_count >= epoch_len;
    endfunction

    // End the epoch: queue the drain of every direction that holds data
    function void end_epoch();
      valid_count = 0;
      for (int d = 0; d < DIRECTIONS; d++) begin
        beat_t beat;
        if (empty[d]) continue;
        beat.data = '0;
        beat.data[3:0] = 4'd2;
        beat.data[7:4] = 4'(d % 16);
        beat.data[13:8] = 6'(d);
        beat.data[63:32] = epoch;
        beat.data[95:64] = periods[d];
        beat.data[127:96] = last_period[d];
        beat.data[191:128] = timestamp[d];
        beat.first = 1;
        beat.last = 0;
        drain.push_back(beat);
        for (int i = 0; i < BODY_BEATS; i++) begin
          for (int b = 0; b < 8; b++) beat.data[32*b+:32] = 32'(acc[d][8*i+b]);
          beat.first = 0;
          beat.last  = (i == BODY_BEATS - 1);
          drain.push_back(beat);
        end
        empty[d] = 1;
      end
      epoch++;
    endfunction
  endclass

endpackage
