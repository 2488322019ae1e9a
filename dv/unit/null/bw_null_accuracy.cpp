// Solver reference against float64

#include <cstdio>

extern "C" {
void null_case(int seed, int kind, int loading, int lane_mask, int interferers, int snapshots, int extra_shift,
               int elements_built);
void null_observe_expected();
int null_float_check(int print);
int null_expected_fallbacks();
double null_worst_error_db();
double null_total_error_db();
double null_mean_depth_db();
double null_shallowest_depth_db();
int null_vectors();
int null_depths();
int null_identity_words();
int null_identity_inexact();
}

namespace {

struct Round {
  const char *name;
  int kind;
  int loading;
  int mask;
  int interferers;
  int snapshots;
  int fallbacks;
};

// Kinds as numbered in the stimulus. A fallback count of -1 is not checked.
const Round kRounds[] = {
    {"well, one interferer, L = 4", 0, 4, 0x0000, 1, 256, 0},
    {"well, two interferers, L = 6", 0, 6, 0x0000, 2, 512, 0},
    {"well, three interferers, L = 8", 0, 8, 0x0000, 3, 256, 0},
    {"well, two interferers, L = 10", 0, 10, 0x0000, 2, 512, 0},
    {"noise only, one lane masked, L = 12", 0, 12, 0x0001, 0, 1024, 0},
    {"noise only, four lanes masked, L = 15", 0, 15, 0x8421, 0, 1024, 0},
    {"well, one lane masked, L = 10", 0, 10, 0x0001, 2, 256, 0},
    {"rank 2, L = 0", 1, 0, 0x0000, 2, 8, 0},
    {"rank 2, L = 10", 1, 10, 0x0000, 2, 8, 0},
    {"rank 2, L = 14", 1, 14, 0x0000, 2, 8, 0},
    {"rank 2, L = 15", 1, 15, 0x0000, 2, 8, 0},
    {"three subbands zero", 2, 6, 0x0000, 1, 256, 3},
    {"identity, L = 0", 3, 0, 0x0000, 0, 0, 0},
    {"identity, L = 15, lanes masked", 3, 15, 0x8001, 0, 0, 0},
    {"tiny estimate, L = 8", 5, 8, 0x0000, 1, 16, 0},
    {"full-scale estimate, L = 6", 6, 6, 0x0000, 1, 512, 0},
};

}  // namespace

int main() {
  int failures = 0;
  for (const Round &round : kRounds) {
    std::printf("bw_null_accuracy: %s\n", round.name);
    null_case(11, round.kind, round.loading, round.mask, round.interferers, round.snapshots, 0, 16);
    null_observe_expected();
    failures += null_float_check(1);
    if (round.fallbacks >= 0 && null_expected_fallbacks() != round.fallbacks) {
      std::printf("FAIL %s: %d fallbacks, expected %d\n", round.name, null_expected_fallbacks(), round.fallbacks);
      ++failures;
    }
  }
  std::printf("bw_null_accuracy: %d vectors, worst %.1f dB, all %.1f dB; interferer response mean %.1f dB, "
              "shallowest %.1f dB; identity %d weights, %d not equal to w\n",
              null_vectors(), null_worst_error_db(), null_total_error_db(), null_mean_depth_db(),
              null_shallowest_depth_db(), null_identity_words(), null_identity_inexact());
  if (failures) {
    std::printf("bw_null_accuracy: FAIL, %d checks\n", failures);
    return 1;
  }
  std::printf("bw_null_accuracy: PASS\n");
  return 0;
}
