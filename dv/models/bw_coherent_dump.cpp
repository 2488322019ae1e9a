// Coherent records for the float chain

#include <cstdio>
#include <fstream>

#include "bw_world.h"
#include "svdpi.h"

using namespace bw;

namespace {

constexpr uint32_t kCoherentRing = 0x280;
constexpr uint32_t kCoherentBytes = 4128;
constexpr uint32_t kCoherentBeats = 129;
constexpr uint32_t kCoherentChannel = 3;

struct CoherentRing {
  uint64_t base = 0;
  uint32_t size = 0;
};

CoherentRing coherent_ring() {
  CoherentRing ring;
  for (const auto &access : world().accesses) {
    if (!access.write || access.response != 0) continue;
    if (access.address == kCoherentRing) ring.base = (ring.base & ~0xffffffffull) | access.data;
    if (access.address == kCoherentRing + 4)
      ring.base = (ring.base & 0xffffffffull) | (uint64_t(access.data) << 32);
    if (access.address == kCoherentRing + 8) ring.size = access.data;
  }
  ring.base &= ~0x1full;
  return ring;
}

}  // namespace

extern "C" {

// Write the records that ring 3 holds, oldest first, and the clock at which each record's last
// burst was answered. Returns the number of records written to the file.
int bw_coherent_dump(int write_pointer) {
  const World &w = world();
  const CoherentRing ring = coherent_ring();
  if (ring.size < kCoherentBytes) {
    std::printf("[coherent] ring 3 is not set up, nothing to dump\n");
    return 0;
  }

  // Take the records of the last lap
  const uint32_t pointer = uint32_t(write_pointer);
  const uint32_t per_lap = ring.size / kCoherentBytes;
  const int written = int((pointer & 0x7fffffffu) / kCoherentBytes + ((pointer >> 31) ? per_lap : 0));
  const int first = written > int(per_lap) ? written - int(per_lap) : 0;
  std::ofstream records(w.output_dir + "/coh_records.bin", std::ios::binary);
  for (int i = first; i < written; ++i) {
    const uint64_t address = ring.base + uint64_t(i % int(per_lap)) * kCoherentBytes;
    for (uint32_t beat = 0; beat < kCoherentBeats; ++beat) {
      uint8_t bytes[32];
      w.dram.read(address + 32ull * beat, bytes, 32);
      records.write(reinterpret_cast<const char *>(bytes), 32);
    }
  }

  // Follow the OKAY responses of channel 3 as the write pointer does, without errors or restarts
  std::ofstream arrivals(w.output_dir + "/coh_arrivals.txt");
  uint32_t beats = 0;
  uint64_t record_address = 0;
  bool clean = true;
  for (const auto &burst : w.dram.bursts()) {
    if (burst.id != kCoherentChannel || burst.address_cycle <= w.reset_cycle) continue;
    if (burst.response_cycle < 0) break;
    if (burst.response >= 2) {
      clean = false;
      break;
    }
    if (beats == 0) record_address = burst.address;
    beats += burst.beats;
    if (beats < kCoherentBeats) continue;
    uint8_t bytes[12];
    w.dram.read(record_address, bytes, 12);
    const uint32_t header = uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 | uint32_t(bytes[2]) << 16 |
                            uint32_t(bytes[3]) << 24;
    const uint32_t last_period = uint32_t(bytes[8]) | uint32_t(bytes[9]) << 8 | uint32_t(bytes[10]) << 16 |
                                 uint32_t(bytes[11]) << 24;
    arrivals << burst.response_cycle << " " << ((header >> 8) & 63) << " " << last_period << "\n";
    beats = 0;
  }
  if (!clean) arrivals << "error\n";
  std::printf("[coherent] %d records of ring 3 written for the float chain\n", written - first);
  return written - first;
}

}  // extern "C"
