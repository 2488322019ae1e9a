// Forward transform checker

`include "bw_defs.vh"

module bw_fft_checker #(
    parameter LOG2N_MAX = 12
) (
    input logic                   clk,
    input logic                   rst,
    input logic [`BW_LOG2N_W-1:0] cfg_log2n,
    input logic                   s_valid,
    input logic                   s_sop,
    input logic [  `BW_TAG_W-1:0] s_tag,
    input logic                   m_valid,
    input logic                   m_sop,
    input logic [  `BW_TAG_W-1:0] m_tag,
    input logic [`BW_INDEX_W-1:0] m_index,
    input logic                   flag_valid,
    input logic [  `BW_TAG_W-1:0] flag_tag
);

  localparam TAG_W = `BW_TAG_W;
  localparam COUNT_W = 16;
  localparam STAMPS = 8;
  localparam STAMP_W = 3;

  localparam logic [`BW_LOG2N_W-1:0] LOG2N_TOP = $unsigned(LOG2N_MAX[`BW_LOG2N_W-1:0]);

  function automatic logic [COUNT_W-1:0] latency(input logic [`BW_LOG2N_W-1:0] log2n);
    logic [COUNT_W-1:0] n;
    n = {{(COUNT_W - `BW_LOG2N_W) {1'b0}}, log2n};
    return (16'd1 << log2n) + (n << 1) + 16'd3 * ((n - 16'd1) >> 1) + 16'd1;
  endfunction

  // Count frames inside, from the input start to the flag post
  logic [COUNT_W-1:0] clock_count;
  logic [COUNT_W-1:0] stamp         [STAMPS];
  logic [  TAG_W-1:0] stamp_tag     [STAMPS];
  logic [STAMP_W-1:0] stamp_write;
  logic [STAMP_W-1:0] stamp_read;
  logic [        3:0] frames_inside;
  logic               open_frame;
  logic               last_bin;
  logic [COUNT_W-1:0] frame_bins;
  logic               input_start;
  logic               output_start;
  logic               frame_end;

  assign input_start  = s_valid && s_sop;
  assign output_start = m_valid && m_sop;

  always_ff @(posedge clk) begin
    if (rst) begin
      clock_count   <= '0;
      stamp_write   <= '0;
      stamp_read    <= '0;
      frames_inside <= '0;
      open_frame    <= 1'b0;
      last_bin      <= 1'b0;
      frame_bins    <= '0;
    end else begin
      clock_count <= clock_count + 1'b1;
      if (input_start) begin
        stamp[stamp_write]     <= clock_count;
        stamp_tag[stamp_write] <= s_tag;
        stamp_write            <= stamp_write + 1'b1;
      end
      if (output_start) begin
        stamp_read <= stamp_read + 1'b1;
      end
      frames_inside <= frames_inside + 4'(input_start) - 4'(flag_valid);

      // Follow the output frame to its last bin
      if (output_start) begin
        open_frame <= 1'b1;
        frame_bins <= 1;
        last_bin   <= 1'b0;
      end else if (frame_end) begin
        open_frame <= 1'b0;
        last_bin   <= 1'b0;
      end else if (open_frame && m_valid) begin
        frame_bins <= frame_bins + 1'b1;
        last_bin   <= (frame_bins + 16'd1 == (16'd1 << cfg_log2n));
      end
    end
  end

  assign frame_end = open_frame && (last_bin || !m_valid || m_sop);

  // Nothing leaves in reset
  reset_quiet :
  assert property (@(posedge clk) rst |=> !m_valid && !flag_valid);

  // Sideband
  start_is_valid :
  assert property (@(posedge clk) disable iff (rst) m_sop |-> m_valid);

  start_is_bin_zero :
  assert property (@(posedge clk) disable iff (rst) output_start |-> m_index == '0);

  // Every start leaves exactly the latency after it entered, with its tag
  start_latency :
  assert property (@(posedge clk) disable iff (rst) output_start && frames_inside != '0 |->
      (clock_count - stamp[stamp_read]) == latency(
      cfg_log2n
  ) && m_tag == stamp_tag[stamp_read]);

  // One post per frame, in the clock after its last bin
  post_after_last_bin :
  assert property (@(posedge clk) disable iff (rst) flag_valid == frame_end);

  post_tag :
  assert property (@(posedge clk) disable iff (rst) flag_valid |-> flag_tag == $past(m_tag));

  frames_in_table :
  assert property (@(posedge clk) disable iff (rst) frames_inside <= 4'd8);

  // The size is static while a frame is inside
  size_static :
  assert property (@(posedge clk) disable iff (rst) frames_inside != '0 |-> $stable(cfg_log2n));

  size_legal :
  assert property (@(posedge clk) disable iff (rst) frames_inside != '0 |->
      cfg_log2n >= `BW_LOG2N_1K && cfg_log2n <= LOG2N_TOP);

  // Coverage
  back_to_back :
  cover property (@(posedge clk) disable iff (rst) flag_valid && output_start);

  short_frame :
  cover property (@(posedge clk) disable iff (rst) flag_valid && !last_bin);

endmodule

bind bw_fft bw_fft_checker #(
    .LOG2N_MAX(LOG2N_MAX)
) u_fft_checker (
    .clk       (clk),
    .rst       (rst),
    .cfg_log2n (cfg_log2n),
    .s_valid   (s_valid),
    .s_sop     (s_sop),
    .s_tag     (s_tag),
    .m_valid   (m_valid),
    .m_sop     (m_sop),
    .m_tag     (m_tag),
    .m_index   (m_index),
    .flag_valid(flag_valid),
    .flag_tag  (flag_tag)
);
