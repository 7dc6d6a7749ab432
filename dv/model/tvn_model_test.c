#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tvn_model.h"

enum {
  MAX_N = TVN_COLS * TVN_MAX_Z,
  BEAT = TVN_BEAT_BITS,
  MAX_PROGRAM = BEAT + MAX_N,
  MAX_DATA = MAX_N + 8 * BEAT,
  STRIPE_MAX = 32,
  MAX_K = TVN_INFO_COLS * TVN_MAX_Z
};

static int checks;
static int errors;

static uint8_t info[MAX_N];
static uint8_t codeword[MAX_N];
static uint8_t received[MAX_N];
static uint8_t decision[MAX_N];
static int8_t llr[MAX_N];
static uint8_t header[BEAT];
static uint8_t data[MAX_DATA];
static uint8_t padded[MAX_DATA];
static uint8_t program[MAX_PROGRAM];
static uint8_t reference[MAX_PROGRAM];
static uint8_t program_user[TVN_PROGRAM_USER_BITS * (1 + MAX_N / BEAT)];
static uint8_t members[STRIPE_MAX][MAX_K];
static uint8_t peers[(STRIPE_MAX + 1) * MAX_K];
static uint8_t rebuilt[MAX_K];

/* write header fields */
enum { FIELDS = 5 };
static const int field_low[FIELDS] = {8, 16, 24, 32, 64};
static const int field_width[FIELDS] = {5, 5, 3, 24, 2};
static uint32_t field_value[FIELDS];
enum { FIELD_TAG, FIELD_DIE, FIELD_PAGE_TYPE, FIELD_PAGE_ADDR, FIELD_CW_INDEX };

static void expect(int condition, const char *what, int z) {
  checks++;
  if (condition) return;
  errors++;
  printf("FAIL %s (Z = %d)\n", what, z);
}

static uint64_t rng_state = 0x5EED0001u;

static uint32_t rng_next(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

static int hard_llr(uint8_t bit, int magnitude) { return bit ? -magnitude : magnitude; }

static void strong_llr(const uint8_t *bits, int magnitude) {
  for (int n = 0; n < tvn_n(); n++) llr[n] = (int8_t)hard_llr(bits[n], magnitude);
}

/* distinct random positions within [first, first + span) */
static void pick_positions(int *positions, int count, int first, int span) {
  for (int e = 0; e < count; e++) {
    int again;
    do {
      positions[e] = first + (int)(rng_next() % (uint32_t)span);
      again = 0;
      for (int f = 0; f < e; f++) again |= positions[f] == positions[e];
    } while (again);
  }
}

static void test_crc(void) {
  const char *text = "123456789";
  uint8_t bits[72];
  for (int i = 0; i < 72; i++) bits[i] = (uint8_t)(text[i / 8] >> (7 - i % 8) & 1);
  expect(tvn_crc32(bits, 72) == 0xFC891918u, "crc check value 0xFC891918", 0);
}

static void test_llr_map(void) {
  static const int expected[8] = {6, 3, 2, 1, -1, -2, -3, -6};
  for (int v = 0; v < 8; v++) expect(tvn_llr_map(0xADEF1236u, v) == expected[v], "3-bit soft table", 0);
  expect(tvn_llr_map(0x000000C4u, 0) == 4 && tvn_llr_map(0x000000C4u, 1) == -4, "hard table", 0);
  expect(tvn_llr_map(0x00000008u, 0) == -7, "table value -8 used as -7", 0);
}

static void test_encoding(int z) {
  int k;
  int n;
  int zero = 1;
  int crc_ok = 1;

  tvn_init(z);
  k = tvn_k();
  n = tvn_n();

  for (int trial = 0; trial < 20; trial++) {
    for (int i = 0; i < k; i++) info[i] = (uint8_t)(rng_next() & 1);
    tvn_encode(info, codeword);
    zero &= tvn_syndrome(codeword, NULL) == 0 && memcmp(info, codeword, (size_t)k) == 0;
  }
  expect(zero, "systematic encoding has zero syndrome", z);

  for (int trial = 0; trial < 8; trial++) {
    uint32_t crc;
    tvn_make_codeword((uint32_t)trial, 0xABCDE0u + (uint32_t)trial, (uint32_t)trial & 3u, 1000u + (uint32_t)trial,
                      info, codeword);
    zero &= tvn_syndrome(codeword, NULL) == 0;
    crc = tvn_crc32(info, k - 32);
    for (int i = 0; i < 32; i++) crc_ok &= info[k - 32 + i] == (crc >> (31 - i) & 1u);
    tvn_scramble(tvn_seed((uint32_t)trial, 0xABCDE0u + (uint32_t)trial, (uint32_t)trial & 3u), codeword, k);
    crc_ok &= memcmp(info, codeword, (size_t)k) == 0;
  }
  expect(zero, "make_codeword has zero syndrome", z);
  expect(crc_ok, "descrambled columns carry user bits and CRC", z);

  /* one flipped bit is seen by exactly its column weight of checks */
  tvn_make_codeword(1, 2, 3, 4, info, codeword);
  codeword[5] ^= 1u;
  expect(tvn_syndrome(codeword, NULL) == 4, "weight-4 information column", z);
  codeword[5] ^= 1u;
  codeword[64 * z + 3] ^= 1u;
  expect(tvn_syndrome(codeword, NULL) == 3, "weight-3 parity column", z);
  codeword[64 * z + 3] ^= 1u;

  /* the all-zero word is a codeword */
  memset(info, 0, (size_t)k);
  tvn_encode(info, codeword);
  expect(tvn_zero_count(codeword) == n, "zero count of the all-zero codeword", z);
  for (int i = 0; i < 5; i++) codeword[i * 7] = 1;
  expect(tvn_zero_count(codeword) == n - 5, "zero count with five ones", z);
}

static void test_min_sum_random(int z, int error_count, int trials) {
  int all_ok = 1;
  int iteration_sum = 0;
  int positions[256];

  tvn_init(z);
  for (int trial = 0; trial < trials; trial++) {
    int iterations;
    int corrected;
    int ok;
    tvn_make_codeword(1, (uint32_t)trial, 0, rng_next(), info, codeword);
    strong_llr(codeword, 3);
    pick_positions(positions, error_count, 0, tvn_n());
    for (int e = 0; e < error_count; e++) llr[positions[e]] = (int8_t)-llr[positions[e]];
    ok = tvn_ms_decode(llr, 1, 20, decision, &iterations, &corrected);
    all_ok &= ok && memcmp(decision, codeword, (size_t)tvn_n()) == 0 && corrected == error_count &&
              iterations >= 1 && iterations <= 20;
    iteration_sum += iterations;
  }
  expect(all_ok, "min-sum corrects random errors", z);
  printf("min-sum, Z = %d: %d codewords with %d errors each, mean %.2f iterations\n", z, trials,
         error_count, (double)iteration_sum / trials);
}

/*
 * One weak wrong bit among saturated correct ones. The first layer holding the
 * bit fixes it and is unstable, so eight clean layers end in iteration 2.
 */
static void test_stop_rule(int z) {
  int iterations;
  int corrected;
  int ok;
  int target = 7 * z + 11;

  tvn_init(z);
  tvn_make_codeword(2, 77, 1, 5, info, codeword);

  strong_llr(codeword, 7);
  ok = tvn_ms_decode(llr, 1, 20, decision, &iterations, &corrected);
  expect(ok && iterations == 1 && corrected == 0, "clean codeword stops in iteration 1", z);

  llr[target] = (int8_t)hard_llr(!codeword[target], 1);
  ok = tvn_ms_decode(llr, 1, 20, decision, &iterations, &corrected);
  expect(ok && iterations == 2 && corrected == 1 && memcmp(decision, codeword, (size_t)tvn_n()) == 0,
         "weak error stops in iteration 2", z);

  ok = tvn_ms_decode(llr, 1, 1, decision, &iterations, &corrected);
  expect(!ok && iterations == 1, "limit 1 fails although the decisions form a codeword", z);

  ok = tvn_ms_decode(llr, 1, 0, decision, &iterations, &corrected);
  expect(!ok && iterations == 1, "limit clamped up to 1", z);

  ok = tvn_ms_decode(llr, 1, 63, decision, &iterations, &corrected);
  expect(ok && iterations == 2, "limit clamped down to 20", z);
}

/*
 * A strong wrong bit needs two layers: the first leaves it at -1, the second
 * fixes it. Values beyond the channel range are limited to +-7.
 */
static void test_saturation(int z) {
  int iterations;
  int corrected;
  int iterations_wide;
  int corrected_wide;
  int ok;
  int ok_wide;
  int positions[8];
  uint8_t first[MAX_N];

  tvn_init(z);
  tvn_make_codeword(3, 4242, 3, 99, info, codeword);
  strong_llr(codeword, 7);
  pick_positions(positions, 8, 0, tvn_k());
  for (int e = 0; e < 8; e++) llr[positions[e]] = (int8_t)-llr[positions[e]];
  ok = tvn_ms_decode(llr, 1, 20, decision, &iterations, &corrected);
  expect(ok && corrected == 8 && memcmp(decision, codeword, (size_t)tvn_n()) == 0,
         "saturated wrong values corrected", z);
  memcpy(first, decision, (size_t)tvn_n());

  for (int n = 0; n < tvn_n(); n++) llr[n] = (int8_t)(llr[n] * 18);
  ok_wide = tvn_ms_decode(llr, 1, 20, decision, &iterations_wide, &corrected_wide);
  expect(ok_wide == ok && iterations_wide == iterations && corrected_wide == corrected &&
             memcmp(decision, first, (size_t)tvn_n()) == 0,
         "channel values beyond 7 limited", z);

  /* every value strongly wrong is beyond the decoder */
  strong_llr(codeword, 7);
  for (int n = 0; n < tvn_n(); n++) llr[n] = (int8_t)-llr[n];
  ok = tvn_ms_decode(llr, 1, 3, decision, &iterations, &corrected);
  expect(iterations == 3 && (!ok || tvn_syndrome(decision, NULL) == 0), "all values wrong", z);
}

static void test_bit_flip(int z) {
  int passes;
  int ok;
  int lane = 9 % z;
  int positions[64];
  int clean = 1;
  int converged = 0;
  int trials = 200;

  tvn_init(z);
  tvn_make_codeword(4, 1234, 2, 8, info, codeword);

  ok = tvn_bf_decode(codeword, TVN_BF_PASS_CAP, decision, &passes);
  expect(ok && passes == 0, "clean word needs no pass", z);

  memcpy(received, codeword, (size_t)tvn_n());
  received[17 * z + lane] ^= 1u;
  ok = tvn_bf_decode(received, TVN_BF_PASS_CAP, decision, &passes);
  expect(ok && passes == 1 && !tvn_bf_last_solved() && memcmp(decision, codeword, (size_t)tvn_n()) == 0,
         "single information error in one pass", z);

  /* adjacent dual-diagonal errors leave each bit one unsatisfied check */
  memcpy(received, codeword, (size_t)tvn_n());
  received[67 * z + lane] ^= 1u;
  received[68 * z + lane] ^= 1u;
  expect(tvn_syndrome(received, NULL) == 2, "adjacent parity errors leave two checks", z);
  ok = tvn_bf_decode(received, TVN_BF_PASS_CAP, decision, &passes);
  expect(ok && tvn_bf_last_solved() && memcmp(decision, codeword, (size_t)tvn_n()) == 0,
         "parity solve clears adjacent parity errors", z);

  /* random errors: success means a zero syndrome, never over the cap */
  for (int trial = 0; trial < trials; trial++) {
    int count = 1 + (int)(rng_next() % (uint32_t)(z / 8 + 1));
    tvn_make_codeword(4, (uint32_t)trial, 0, rng_next(), info, codeword);
    memcpy(received, codeword, (size_t)tvn_n());
    pick_positions(positions, count, 0, tvn_n());
    for (int e = 0; e < count; e++) received[positions[e]] ^= 1u;
    ok = tvn_bf_decode(received, TVN_BF_PASS_CAP, decision, &passes);
    clean &= passes >= 1 && passes <= TVN_BF_PASS_CAP;
    if (ok) clean &= tvn_syndrome(decision, NULL) == 0;
    converged += ok && memcmp(decision, codeword, (size_t)tvn_n()) == 0;
  }
  expect(clean, "bit flipping within the pass cap, success has zero syndrome", z);
  expect(converged >= trials * 95 / 100, "bit flipping corrects sparse random errors", z);
  printf("bit flipping, Z = %d: %d of %d sparse error patterns corrected\n", z, converged, trials);
}

/* random reserved bits around the given fields */
static void make_header(uint32_t tag, uint32_t die, uint32_t page_type, uint32_t page_addr,
                        uint32_t cw_index) {
  field_value[FIELD_TAG] = tag;
  field_value[FIELD_DIE] = die;
  field_value[FIELD_PAGE_TYPE] = page_type;
  field_value[FIELD_PAGE_ADDR] = page_addr;
  field_value[FIELD_CW_INDEX] = cw_index;
  for (int i = 0; i < BEAT; i++) header[i] = (uint8_t)(rng_next() & 1);
  for (int f = 0; f < FIELDS; f++)
    for (int i = 0; i < field_width[f]; i++) header[field_low[f] + i] = (uint8_t)(field_value[f] >> i & 1u);
}

static void random_header(void) {
  make_header(rng_next() & 0x1Fu, rng_next() & 0x1Fu, rng_next() & 7u, rng_next() & 0xFFFFFFu,
              rng_next() & 3u);
}

/* fields in place, every other bit zero */
static int program_header_ok(void) {
  uint8_t expected[BEAT];
  memset(expected, 0, sizeof expected);
  for (int f = 0; f < FIELDS; f++)
    for (int i = 0; i < field_width[f]; i++) expected[field_low[f] + i] = (uint8_t)(field_value[f] >> i & 1u);
  return memcmp(expected, program, BEAT) == 0;
}

/* start on the header beat only, abort on the last beat of a bad packet only */
static int program_flags_ok(int length_error) {
  int beats = 1 + tvn_n() / BEAT;
  int ok = 1;
  for (int b = 0; b < beats; b++) {
    ok &= program_user[b * TVN_PROGRAM_USER_BITS + TVN_PROGRAM_START] == (b == 0);
    ok &= program_user[b * TVN_PROGRAM_USER_BITS + TVN_PROGRAM_ABORT] == (length_error && b == beats - 1);
  }
  return ok;
}

/*
 * The codeword has zero syndrome and descrambles to the first valid data bits,
 * zeros up to K - 32 and the CRC-32 of those K - 32 bits.
 */
static int program_codeword_ok(int valid) {
  int k = tvn_k();
  int ok;
  uint32_t crc;
  uint8_t *word = program + BEAT;

  ok = tvn_syndrome(word, NULL) == 0;
  memcpy(info, word, (size_t)k);
  tvn_scramble(tvn_seed(field_value[FIELD_DIE], field_value[FIELD_PAGE_ADDR], field_value[FIELD_CW_INDEX]),
               info, k);
  for (int i = 0; i < k - 32; i++) ok &= info[i] == (i < valid ? data[i] : 0);
  crc = tvn_crc32(info, k - 32);
  for (int i = 0; i < 32; i++) ok &= info[k - 32 + i] == (crc >> (31 - i) & 1u);
  return ok;
}

static void test_write_packet(int z) {
  int k;
  int data_beats;
  int program_bits;
  int word;
  int short_beats[4];
  int long_beats[2];
  int same;

  tvn_init(z);
  k = tvn_k();
  data_beats = k / BEAT;
  program_bits = BEAT + tvn_n();

  /* whole packet of random user data */
  for (int trial = 0; trial < 4; trial++) {
    random_header();
    for (int i = 0; i < data_beats * BEAT; i++) data[i] = (uint8_t)(rng_next() & 1);
    word = tvn_write_packet(header, data, data_beats, program, program_user);
    expect(word == (int)field_value[FIELD_TAG], "whole packet completes sent with its tag", z);
    expect(program_header_ok(), "program header keeps the fields only", z);
    expect(program_flags_ok(0), "whole packet flags", z);
    expect(program_codeword_ok(k - 32), "whole packet codeword carries user bits and CRC", z);
  }

  /* the CRC takes the place of the last 32 bits of the last data beat */
  memcpy(reference, program, (size_t)program_bits);
  for (int i = k - 32; i < k; i++) data[i] ^= 1u;
  tvn_write_packet(header, data, data_beats, program, program_user);
  expect(memcmp(reference, program, (size_t)program_bits) == 0, "last 32 data bits ignored", z);

  /* short packets, the missing beats taken as zero */
  short_beats[0] = 0;
  short_beats[1] = 1;
  short_beats[2] = data_beats / 2;
  short_beats[3] = data_beats - 1;
  for (int c = 0; c < 4; c++) {
    int beats = short_beats[c];
    random_header();
    for (int i = 0; i < data_beats * BEAT; i++) data[i] = (uint8_t)(rng_next() & 1);
    word = tvn_write_packet(header, data, beats, program, program_user);
    expect(word == (int)(field_value[FIELD_TAG] | 1u << 8), "short packet completes with a length error", z);
    expect(program_header_ok(), "short packet header", z);
    expect(program_flags_ok(1), "short packet ends with abort", z);
    expect(program_codeword_ok(beats * BEAT), "short packet codeword zero-filled", z);

    memset(padded, 0, (size_t)data_beats * BEAT);
    memcpy(padded, data, (size_t)beats * BEAT);
    memcpy(reference, program, (size_t)program_bits);
    word = tvn_write_packet(header, padded, data_beats, program, program_user);
    expect(word == (int)field_value[FIELD_TAG] && memcmp(reference, program, (size_t)program_bits) == 0,
           "short packet encodes as the zero-padded whole packet", z);
  }

  /* long packets, the beats past K/128 dropped */
  long_beats[0] = data_beats + 1;
  long_beats[1] = data_beats + 5;
  for (int c = 0; c < 2; c++) {
    int beats = long_beats[c];
    random_header();
    for (int i = 0; i < beats * BEAT; i++) data[i] = (uint8_t)(rng_next() & 1);
    word = tvn_write_packet(header, data, beats, program, program_user);
    expect(word == (int)(field_value[FIELD_TAG] | 1u << 8), "long packet completes with a length error", z);
    expect(program_header_ok(), "long packet header", z);
    expect(program_flags_ok(1), "long packet ends with abort", z);
    expect(program_codeword_ok(k - 32), "long packet codeword from the first K/128 beats", z);
  }

  /* the user data of make_codeword gives its codeword */
  same = 1;
  for (int trial = 0; trial < 4; trial++) {
    uint32_t die = rng_next() & 0x1Fu;
    uint32_t page_addr = rng_next() & 0xFFFFFFu;
    uint32_t cw_index = (uint32_t)trial;
    make_header(rng_next() & 0x1Fu, die, rng_next() & 7u, page_addr, cw_index);
    tvn_make_codeword(die, page_addr, cw_index, rng_next(), info, codeword);
    memcpy(data, info, (size_t)(k - 32));
    for (int i = k - 32; i < k; i++) data[i] = (uint8_t)(rng_next() & 1);
    tvn_write_packet(header, data, data_beats, program, program_user);
    same &= memcmp(program + BEAT, codeword, (size_t)tvn_n()) == 0;
  }
  expect(same, "write packet codeword equals make_codeword", z);
}

static int crc_holds(const uint8_t *word, int k) {
  uint32_t crc = tvn_crc32(word, k - 32);
  for (int i = 0; i < 32; i++)
    if (word[k - 32 + i] != (crc >> (31 - i) & 1u)) return 0;
  return 1;
}

/* peers of the lost member in member order, with one left out or one given twice */
static int gather_peers(int count, int lost, int dropped, int doubled) {
  int k = tvn_k();
  int words = 0;
  for (int m = 0; m < count; m++) {
    if (m == lost || m == dropped) continue;
    memcpy(peers + (size_t)words++ * (size_t)k, members[m], (size_t)k);
    if (m == doubled) memcpy(peers + (size_t)words++ * (size_t)k, members[m], (size_t)k);
  }
  return words;
}

static void test_rebuild(int z, int trials_per_count) {
  int k;
  int exact = 1;
  int crc_ok = 1;
  int dropped_fails = 1;
  int doubled_fails = 1;
  int stripes = 0;

  tvn_init(z);
  k = tvn_k();
  for (int count = 2; count <= STRIPE_MAX; count++)
    for (int trial = 0; trial < trials_per_count; trial++) {
      int parity = (int)(rng_next() % (uint32_t)count);
      int lost = (int)(rng_next() % (uint32_t)count);
      int other;
      int words;
      uint32_t crc;

      /* user bits of every member but the parity member, which holds their XOR */
      memset(members[parity], 0, (size_t)k);
      for (int m = 0; m < count; m++) {
        if (m == parity) continue;
        for (int i = 0; i < k - 32; i++) {
          members[m][i] = (uint8_t)(rng_next() & 1);
          members[parity][i] ^= members[m][i];
        }
      }
      for (int m = 0; m < count; m++) {
        crc = tvn_crc32(members[m], k - 32);
        for (int i = 0; i < 32; i++) members[m][k - 32 + i] = (uint8_t)(crc >> (31 - i) & 1u);
      }

      words = gather_peers(count, lost, -1, -1);
      tvn_rebuild(peers, words, count - 1, rebuilt);
      exact &= memcmp(rebuilt, members[lost], (size_t)k) == 0;
      crc_ok &= crc_holds(rebuilt, k);

      other = (int)(rng_next() % (uint32_t)count);
      if (other == lost) other = (other + 1) % count;
      words = gather_peers(count, lost, other, -1);
      tvn_rebuild(peers, words, count - 1, rebuilt);
      dropped_fails &= !crc_holds(rebuilt, k);
      words = gather_peers(count, lost, -1, other);
      tvn_rebuild(peers, words, count - 1, rebuilt);
      doubled_fails &= !crc_holds(rebuilt, k);
      stripes++;
    }
  expect(stripes == (STRIPE_MAX - 1) * trials_per_count, "stripes of 2 to 32 members", z);
  expect(exact, "rebuilt word equals the lost member's information word", z);
  expect(crc_ok, "rebuilt word passes its CRC", z);
  expect(dropped_fails, "rebuild without one peer fails its CRC", z);
  expect(doubled_fails, "rebuild with one peer twice fails its CRC", z);
}

int main(void) {
  test_crc();
  test_llr_map();
  for (int pass = 0; pass < 2; pass++) {
    int z = pass == 0 ? 64 : 512;
    test_encoding(z);
    test_write_packet(z);
    test_stop_rule(z);
    test_saturation(z);
    test_min_sum_random(z, z == 64 ? 12 : 60, z == 64 ? 40 : 10);
    test_bit_flip(z);
    test_rebuild(z, z == 64 ? 8 : 2);
  }
  printf("model checks: %d, failures: %d\n", checks, errors);
  printf("%s model_unit\n", errors == 0 ? "PASS" : "FAIL");
  return errors != 0;
}
