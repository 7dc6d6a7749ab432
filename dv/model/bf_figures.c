#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tvn_model.h"

enum { MAX_N = TVN_COLS * TVN_MAX_Z };

static uint8_t info[MAX_N];
static uint8_t codeword[MAX_N];
static uint8_t received[MAX_N];
static uint8_t decision[MAX_N];

static uint64_t rng_state = 0x9E3779B97F4A7C15ull;

static double uniform(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (double)(rng_state >> 11) * (1.0 / 9007199254740992.0);
}

static int crc_passes(const uint8_t *bits, uint32_t seed) {
  int k = tvn_k();
  uint32_t crc;
  memcpy(info, bits, (size_t)k);
  tvn_scramble(seed, info, k);
  crc = tvn_crc32(info, k - 32);
  for (int i = 0; i < 32; i++)
    if (info[k - 32 + i] != (crc >> (31 - i) & 1u)) return 0;
  return 1;
}

int main(int argc, char **argv) {
  int z = argc > 1 ? atoi(argv[1]) : 512;
  int count = argc > 2 ? atoi(argv[2]) : 20000;
  double raw_ber = argc > 3 ? atof(argv[3]) : 1e-3;
  long histogram[TVN_BF_PASS_CAP + 2] = {0};
  long errors_total = 0;
  int unconverged = 0;
  int crc_failures = 0;
  int solved = 0;
  int solved_good = 0;
  int percentile = -1;
  long running = 0;

  tvn_init(z);
  for (int trial = 0; trial < count; trial++) {
    uint32_t seed = tvn_seed((uint32_t)trial & 31u, (uint32_t)trial, 0);
    int passes;
    int ok;
    tvn_make_codeword((uint32_t)trial & 31u, (uint32_t)trial, 0, (uint32_t)trial * 2654435761u, info, codeword);
    for (int n = 0; n < tvn_n(); n++) {
      received[n] = codeword[n] ^ (uniform() < raw_ber);
      errors_total += received[n] != codeword[n];
    }

    ok = tvn_bf_decode(received, TVN_BF_PASS_CAP, decision, &passes);
    if (!ok) {
      unconverged++;
      histogram[TVN_BF_PASS_CAP + 1]++;
      continue;
    }
    if (tvn_bf_last_solved()) solved++;
    if (!crc_passes(decision, seed)) {
      crc_failures++;
      histogram[TVN_BF_PASS_CAP + 1]++;
      continue;
    }
    if (tvn_bf_last_solved()) solved_good++;
    if (memcmp(decision, codeword, (size_t)tvn_n()) != 0) printf("undetected miscorrection in codeword %d\n", trial);
    histogram[passes]++;
  }

  for (int p = 0; p <= TVN_BF_PASS_CAP + 1 && percentile < 0; p++) {
    running += histogram[p];
    if (running * 1000 >= (long)count * 999) percentile = p;
  }

  printf("Z = %d, %d codewords, raw BER %.2e (measured %.3e), pass cap %d, delay %d\n", z, count, raw_ber,
         (double)errors_total / ((double)count * tvn_n()), TVN_BF_PASS_CAP, TVN_BF_DELAY);
  printf("%-8s %8s\n", "passes", "count");
  for (int p = 0; p <= TVN_BF_PASS_CAP; p++) printf("%-8d %8ld\n", p, histogram[p]);
  printf("%-8s %8ld\n", "left", histogram[TVN_BF_PASS_CAP + 1]);
  printf("unconverged %d, CRC failures %d, parity solves %d (%d with a passing CRC)\n", unconverged,
         crc_failures, solved, solved_good);
  printf("fraction leaving the bit-flipping decoder %.2e\n", (double)(unconverged + crc_failures) / count);
  if (percentile > TVN_BF_PASS_CAP)
    printf("99.9th percentile: beyond the pass cap\n");
  else
    printf("99.9th percentile: %d passes\n", percentile);
  return 0;
}
