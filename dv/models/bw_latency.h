// Unit latencies and event offsets

#ifndef BW_LATENCY_H
#define BW_LATENCY_H

namespace bw {
namespace latency {

// Stream delays of the units, in clocks from input to output
constexpr long kFramer = 1;
constexpr long kIngress = 8;
constexpr long kExcise = 23;
constexpr long kZc = 4;

// Forward and inverse transforms, L(N) = N + 2n + 3 floor((n - 1) / 2) + 1
inline long fft(int log2n) {
  const long n = log2n;
  return (1l << log2n) + 2 * n + 3 * ((n - 1) / 2) + 1;
}

inline long ifft(int log2n) {
  const long n = log2n;
  return (1l << log2n) + 2 * n + 3 * ((n - 1) / 2) + 1;
}

// Beamformer, 7 clocks in every build
inline long beam(int) { return 7; }

// Clock in which sample position p of a period opened in clock t enters each unit
inline long fft_input(long open) { return open + kFramer + kIngress; }
inline long excise_input(long open, int log2n) { return fft_input(open) + fft(log2n); }
inline long ifft_input(long open, int log2n, int lanes) {
  return excise_input(open, log2n) + kExcise + beam(lanes) + kZc;
}

// Window bin j leaves bw_ifft in ifft_input + L(N) + w0 + j
inline long window_bin(long open, int log2n, int lanes, long position) {
  return ifft_input(open, log2n, lanes) + ifft(log2n) + position;
}

// bw_fft posts a frame in the clock after its last bin leaves
inline long fft_post(long open, int log2n, long samples) { return fft_input(open) + samples + fft(log2n); }

// bw_excise hints the tone canceller with its counts, as bw_ingress counts the clock
inline long tone_hint(long open, int log2n) {
  return excise_input(open, log2n) + (1l << log2n) - 1 + kExcise - 1;
}

// bw_ingress events, from the input clock S of the sop or the last input clock E of a period
constexpr long kMaskPost = 40;    // S + 40
constexpr long kMaskSet = 30;     // E + 30
constexpr long kToneLoop = 64;    // E + 64
constexpr long kCoarse = 72;      // E + 72

// The last release of a table entry comes this many clocks after its done event leaves bw_ifft.
// bw_pdap releases in the clock after the event reaches it over the power stream, bw_dma in the
// clock after the event, and bw_detect within 200 clocks of the event reaching it.
constexpr long kPowerStream = 3;

// bw_pdap takes a window bin over the power stream, 3 clocks after it leaves bw_ifft. An epoch command
// is compared with that clock directly.
constexpr long kPdap = kPowerStream;
constexpr long kReleaseFirst = kPowerStream + 1;
constexpr long kReleaseLast = kPowerStream + 200 + 1;

// bw_cov completes a block and hands a round over this many clocks after the period's last bin leaves
// bw_excise, and bw_null reports a set this many clocks after the handover
constexpr long kCovDone = 384;
constexpr long kSolve = 7000;

// An interrupt whose cause is seen at the ports sets its bit at the end of a fixed clock after the cause
// in clock t: SLIP, CANCEL and TABLE_FULL at the end of t + 1, DMA_ERROR at the end of t + 2 after the
// error response's handshake, COMMIT_APPLIED and WINDOW_REFUSED at the end of t itself
constexpr long kIrqFramer = 1;
constexpr long kIrqDmaError = 2;

// LANE_MASKED, IFFT_SATURATION, EPOCH_DRAINED, EXCISE_OVER and COH_UNLOCK have no clock in the
// specification, so their events may reach IRQ_STATUS at the end of their own clock or of one of
// the next kIrqSlack clocks
constexpr long kIrqSlack = 3;

}  // namespace latency
}  // namespace bw

#endif
