// Scenario generator for the random top-level tests

#ifndef BW_RANDOM_H
#define BW_RANDOM_H

#include <cstdint>

#include "bw_scenario.h"

namespace bw {

// Draw every key of a scenario from one seed for the given build
void draw_scenario(Scenario &scenario, uint64_t seed, int lanes, int slots, int log2n_max);

}  // namespace bw

#endif
