#include "tvn_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tvn_code.h"

enum { MAX_BLOCKS = TVN_ROWS * TVN_COLS, MAX_N = TVN_COLS * TVN_MAX_Z };

static int z_size;
static int block_count;
static int row_first[TVN_ROWS + 1];
static int block_row[MAX_BLOCKS];
static int block_col[MAX_BLOCKS];
static int block_shift[MAX_BLOCKS];
static int col_weight[TVN_COLS];
static int col_block[TVN_COLS][TVN_ROWS];
static int edge_bit[MAX_BLOCKS * TVN_MAX_Z];

static int16_t app[MAX_N];
static int16_t message[MAX_BLOCKS * TVN_MAX_Z];
static int app_max = TVN_APP_MAX;
static int msg_max = TVN_MSG_MAX;
static int llr_shift = TVN_LLR_SHIFT;
static int beta_mask = (1 << TVN_BETA_BITS) - 1;
static uint8_t channel_hard[MAX_N];
static uint8_t work_syndrome[TVN_ROWS * TVN_MAX_Z];
static int bf_solved;

static int bit_of(int block, int lane) {
  return block_col[block] * z_size + (lane + block_shift[block]) % z_size;
}

static int check_of(int block, int lane) {
  return block_row[block] * z_size + (lane - block_shift[block] + z_size) % z_size;
}

static int saturate(int value, int limit) {
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
}

int tvn_init(int z) {
  if (z < 1 || z > TVN_MAX_Z) {
    fprintf(stderr, "tvn_model: circulant size %d out of range\n", z);
    return -1;
  }
  z_size = z;
  block_count = 0;
  memset(col_weight, 0, sizeof col_weight);
  for (int r = 0; r < TVN_ROWS; r++) {
    row_first[r] = block_count;
    for (int c = 0; c < TVN_COLS; c++) {
      if (tvn_base_shift[r][c] < 0) continue;
      block_row[block_count] = r;
      block_col[block_count] = c;
      block_shift[block_count] = tvn_base_shift[r][c] % z;
      col_block[c][col_weight[c]++] = block_count;
      block_count++;
    }
  }
  row_first[TVN_ROWS] = block_count;
  for (int b = 0; b < block_count; b++)
    for (int i = 0; i < z; i++) edge_bit[b * z + i] = bit_of(b, i);
  return 0;
}

int tvn_z(void) { return z_size; }
int tvn_n(void) { return TVN_COLS * z_size; }
int tvn_k(void) { return TVN_INFO_COLS * z_size; }

uint32_t tvn_seed(uint32_t die, uint32_t page_addr, uint32_t cw_index) {
  return 0x80000000u | (page_addr & 0xFFFFFFu) << 7 | (die & 0x1Fu) << 2 | (cw_index & 0x3u);
}

uint32_t tvn_crc32(const uint8_t *bits, int count) {
  uint32_t c = 0xFFFFFFFFu;
  for (int n = 0; n < count; n++) {
    uint32_t feedback = (c >> 31) ^ (bits[n] & 1u);
    c <<= 1;
    if (feedback) c ^= 0x04C11DB7u;
  }
  return c ^ 0xFFFFFFFFu;
}

void tvn_scramble(uint32_t seed, uint8_t *bits, int count) {
  uint32_t s = seed;
  for (int n = 0; n < count; n++) {
    uint32_t out = s >> 31;
    bits[n] ^= (uint8_t)out;
    s = s << 1 | (((s >> 31) ^ (s >> 21) ^ (s >> 1) ^ s) & 1u);
  }
}

/* splitmix64, one bit per output bit from the least significant end */
void tvn_user_bits(uint32_t data_seed, uint8_t *bits, int count) {
  uint64_t state = data_seed;
  uint64_t word = 0;
  for (int n = 0; n < count; n++) {
    if (n % 64 == 0) {
      state += 0x9E3779B97F4A7C15ull;
      word = state;
      word = (word ^ (word >> 30)) * 0xBF58476D1CE4E5B9ull;
      word = (word ^ (word >> 27)) * 0x94D049BB133111EBull;
      word ^= word >> 31;
    }
    bits[n] = (uint8_t)(word >> (n % 64) & 1u);
  }
}

int tvn_syndrome(const uint8_t *codeword, uint8_t *syndrome) {
  uint8_t *s = syndrome ? syndrome : work_syndrome;
  int weight = 0;
  memset(s, 0, (size_t)TVN_ROWS * z_size);
  for (int b = 0; b < block_count; b++)
    for (int i = 0; i < z_size; i++) s[block_row[b] * z_size + i] ^= codeword[bit_of(b, i)] & 1u;
  for (int i = 0; i < TVN_ROWS * z_size; i++) weight += s[i];
  return weight;
}

int tvn_zero_count(const uint8_t *codeword) {
  int zeros = 0;
  for (int n = 0; n < tvn_n(); n++) zeros += (codeword[n] & 1u) == 0;
  return zeros;
}

/*
 * Parity bits (columns 64 to 71) whose checks equal target. Column 64 is the
 * sum of all rows, then row r gives column 65 + r by substitution.
 */
static void parity_solve(const uint8_t *target, uint8_t *parity) {
  int z = z_size;
  memset(parity, 0, (size_t)TVN_ROWS * z);
  for (int r = 0; r < TVN_ROWS; r++)
    for (int i = 0; i < z; i++) parity[i] ^= target[r * z + i];

  for (int r = 0; r < TVN_ROWS - 1; r++) {
    int unknown = -1;
    for (int b = row_first[r]; b < row_first[r + 1]; b++)
      if (block_col[b] == TVN_INFO_COLS + 1 + r) unknown = b;
    for (int i = 0; i < z; i++) {
      uint8_t acc = target[r * z + i];
      for (int b = row_first[r]; b < row_first[r + 1]; b++) {
        if (block_col[b] < TVN_INFO_COLS || b == unknown) continue;
        acc ^= parity[bit_of(b, i) - TVN_INFO_COLS * z];
      }
      parity[bit_of(unknown, i) - TVN_INFO_COLS * z] = acc;
    }
  }
}

void tvn_encode(const uint8_t *info, uint8_t *codeword) {
  int k = tvn_k();
  memcpy(codeword, info, (size_t)k);
  memset(codeword + k, 0, (size_t)(tvn_n() - k));
  tvn_syndrome(codeword, work_syndrome);
  parity_solve(work_syndrome, codeword + k);
}

void tvn_make_codeword(uint32_t die, uint32_t page_addr, uint32_t cw_index, uint32_t data_seed,
                       uint8_t *info, uint8_t *codeword) {
  int k = tvn_k();
  uint8_t *scrambled = (uint8_t *)malloc((size_t)k);
  uint32_t crc;

  tvn_user_bits(data_seed, info, k - TVN_CRC_BITS);
  crc = tvn_crc32(info, k - TVN_CRC_BITS);
  for (int i = 0; i < TVN_CRC_BITS; i++) info[k - TVN_CRC_BITS + i] = (uint8_t)(crc >> (31 - i) & 1u);

  memcpy(scrambled, info, (size_t)k);
  tvn_scramble(tvn_seed(die, page_addr, cw_index), scrambled, k);
  tvn_encode(scrambled, codeword);
  free(scrambled);
}

/* header fields kept on the program header: tag, die, page type, page address, codeword index */
static const int header_field_low[] = {8, 16, 24, 32, 64};
static const int header_field_width[] = {5, 5, 3, 24, 2};

static uint32_t header_field(const uint8_t *header, int low, int width) {
  uint32_t value = 0;
  for (int i = width - 1; i >= 0; i--) value = value << 1 | (header[low + i] & 1u);
  return value;
}

int tvn_write_packet(const uint8_t *header_bits, const uint8_t *data_bits, int beats,
                     uint8_t *program_bits, uint8_t *program_user) {
  static uint8_t info[TVN_INFO_COLS * TVN_MAX_Z];
  int k = tvn_k();
  int data_beats = k / TVN_BEAT_BITS;
  int program_beats = 1 + tvn_n() / TVN_BEAT_BITS;
  int taken = beats < data_beats ? beats : data_beats;
  int length_error = beats != data_beats;
  uint32_t tag = header_field(header_bits, 8, 5);
  uint32_t crc;
  uint32_t seed;

  if (z_size == 0 || beats < 0) return -1;

  /* missing beats read as zero */
  memset(info, 0, (size_t)k);
  for (int i = 0; i < taken * TVN_BEAT_BITS; i++) info[i] = data_bits[i] & 1u;

  /* crc over the user bits replaces the last 32 bits of the last beat */
  crc = tvn_crc32(info, k - TVN_CRC_BITS);
  for (int i = 0; i < TVN_CRC_BITS; i++)
    info[k - TVN_CRC_BITS + i] = (uint8_t)(crc >> (31 - i) & 1u);
  seed = tvn_seed(header_field(header_bits, 16, 5), header_field(header_bits, 32, 24),
                  header_field(header_bits, 64, 2));
  tvn_scramble(seed, info, k);
  tvn_encode(info, program_bits + TVN_BEAT_BITS);

  memset(program_bits, 0, TVN_BEAT_BITS);
  for (int f = 0; f < (int)(sizeof header_field_low / sizeof header_field_low[0]); f++)
    for (int i = 0; i < header_field_width[f]; i++)
      program_bits[header_field_low[f] + i] = header_bits[header_field_low[f] + i] & 1u;

  memset(program_user, 0, (size_t)program_beats * TVN_PROGRAM_USER_BITS);
  program_user[TVN_PROGRAM_START] = 1;
  program_user[(program_beats - 1) * TVN_PROGRAM_USER_BITS + TVN_PROGRAM_ABORT] =
      (uint8_t)length_error;

  return (int)(tag | (uint32_t)(length_error ? TVN_WRITE_LENGTH_ERROR : TVN_WRITE_SENT) << 8);
}

void tvn_rebuild(const uint8_t *peers, int count, int peer_count, uint8_t *word) {
  int k = tvn_k();
  uint8_t *zero = (uint8_t *)calloc((size_t)k, 1);
  uint32_t zero_crc;

  memset(word, 0, (size_t)k);
  for (int p = 0; p < count; p++)
    for (int i = 0; i < k; i++) word[i] ^= peers[(size_t)p * (size_t)k + (size_t)i] & 1u;

  /* an even number of CRCs leaves out the constant term of the CRC */
  zero_crc = tvn_crc32(zero, k - TVN_CRC_BITS);
  if (peer_count % 2 == 0)
    for (int i = 0; i < TVN_CRC_BITS; i++)
      word[k - TVN_CRC_BITS + i] ^= (uint8_t)(zero_crc >> (31 - i) & 1u);
  free(zero);
}

int tvn_llr_map(uint32_t table, int value) {
  int nibble = (int)(table >> (4 * (value & 7)) & 0xFu);
  int llr = nibble >= 8 ? nibble - 16 : nibble;
  return llr < -TVN_LLR_MAX ? -TVN_LLR_MAX : llr;
}

int tvn_ms_arith(int app_bits, int msg_bits, int shift, int beta_bits) {
  if (app_bits < 4 || app_bits > 12 || msg_bits < 2 || msg_bits >= app_bits || shift < 0 ||
      TVN_LLR_MAX << shift > (1 << (app_bits - 1)) - 1 || beta_bits < 1 || beta_bits > 6) {
    fprintf(stderr, "tvn_model: arithmetic %d/%d/%d/%d out of range\n", app_bits, msg_bits, shift,
            beta_bits);
    return -1;
  }
  app_max = (1 << (app_bits - 1)) - 1;
  msg_max = (1 << msg_bits) - 1;
  llr_shift = shift;
  beta_mask = (1 << beta_bits) - 1;
  return 0;
}

int tvn_ms_decode(const int8_t *llr, int beta, int limit, uint8_t *decision, int *iterations,
                  int *corrected) {
  int n_bits = tvn_n();
  int z = z_size;
  int run = 0;
  int success = 0;
  int used = 0;
  int q[TVN_COLS];
  int bit[TVN_COLS];

  if (limit < 1) limit = 1;
  if (limit > TVN_ITER_CAP) limit = TVN_ITER_CAP;
  beta &= beta_mask;

  /* channel values enter the app domain scaled up, so the offset has finer steps */
  for (int n = 0; n < n_bits; n++) {
    app[n] = (int16_t)(saturate(llr[n], TVN_LLR_MAX) * (1 << llr_shift));
    channel_hard[n] = app[n] < 0;
  }
  memset(message, 0, sizeof message[0] * (size_t)block_count * z);

  for (int iter = 1; iter <= limit && !success; iter++) {
    used = iter;
    for (int r = 0; r < TVN_ROWS && !success; r++) {
      int first = row_first[r];
      int degree = row_first[r + 1] - first;
      int satisfied = 1;
      int stable = 1;

      for (int i = 0; i < z; i++) {
        int parity = 0;
        int sign = 0;
        int m1 = 1 << 15;
        int m2 = 1 << 15;
        int k1 = 0;
        int mag1;
        int mag2;

        /* check-node minimum */
        for (int k = 0; k < degree; k++) {
          int a;
          int mag;
          bit[k] = edge_bit[(first + k) * z + i];
          a = app[bit[k]];
          parity ^= a < 0;
          q[k] = saturate(a - message[(first + k) * z + i], app_max);
          sign ^= q[k] < 0;
          mag = q[k] < 0 ? -q[k] : q[k];
          if (mag < m1) {
            m2 = m1;
            m1 = mag;
            k1 = k;
          } else if (mag < m2) {
            m2 = mag;
          }
        }
        if (parity) satisfied = 0;

        mag1 = m1 - beta < 0 ? 0 : (m1 - beta > msg_max ? msg_max : m1 - beta);
        mag2 = m2 - beta < 0 ? 0 : (m2 - beta > msg_max ? msg_max : m2 - beta);

        /* messages and app update */
        for (int k = 0; k < degree; k++) {
          int mag = k == k1 ? mag2 : mag1;
          int negative = sign ^ (q[k] < 0);
          int r_new = negative ? -mag : mag;
          int a_new = saturate(q[k] + r_new, app_max);
          if ((a_new < 0) != (app[bit[k]] < 0)) stable = 0;
          app[bit[k]] = (int16_t)a_new;
          message[(first + k) * z + i] = (int16_t)r_new;
        }
      }

      run = satisfied && stable ? run + 1 : 0;
      if (run >= TVN_ROWS) success = 1;
    }
  }

  *iterations = success ? used : limit;
  *corrected = 0;
  for (int n = 0; n < n_bits; n++) {
    uint8_t hard = app[n] < 0;
    if (decision) decision[n] = hard;
    *corrected += hard != channel_hard[n];
  }
  return success;
}

/*
 * Single precision with the operations in the order of the NumPy model, so
 * the two agree bit for bit when built without FMA contraction.
 */
static float app_float[MAX_N];
static float message_float[MAX_BLOCKS * TVN_MAX_Z];

int tvn_ms_decode_float(const float *llr, float offset, int limit, uint8_t *decision,
                        int *iterations) {
  int n_bits = tvn_n();
  int z = z_size;
  int run = 0;
  int success = 0;
  int used = 0;
  float q[TVN_COLS];
  int bit[TVN_COLS];

  if (limit < 1) limit = 1;
  if (limit > TVN_ITER_CAP) limit = TVN_ITER_CAP;
  memcpy(app_float, llr, sizeof app_float[0] * (size_t)n_bits);
  memset(message_float, 0, sizeof message_float[0] * (size_t)block_count * z);

  for (int iter = 1; iter <= limit && !success; iter++) {
    used = iter;
    for (int r = 0; r < TVN_ROWS && !success; r++) {
      int first = row_first[r];
      int degree = row_first[r + 1] - first;
      int satisfied = 1;
      int stable = 1;

      for (int i = 0; i < z; i++) {
        int parity = 0;
        int sign = 0;
        float m1 = 1e30f;
        float m2 = 1e30f;
        int k1 = 0;

        for (int k = 0; k < degree; k++) {
          float magnitude;
          bit[k] = edge_bit[(first + k) * z + i];
          parity ^= app_float[bit[k]] < 0.0f;
          q[k] = app_float[bit[k]] - message_float[(first + k) * z + i];
          sign ^= q[k] < 0.0f;
          magnitude = q[k] < 0.0f ? -q[k] : q[k];
          if (magnitude < m1) {
            m2 = m1;
            m1 = magnitude;
            k1 = k;
          } else if (magnitude < m2) {
            m2 = magnitude;
          }
        }
        if (parity) satisfied = 0;

        for (int k = 0; k < degree; k++) {
          float magnitude = (k == k1 ? m2 : m1) - offset;
          float r_new;
          float a_new;
          if (magnitude < 0.0f) magnitude = 0.0f;
          r_new = sign ^ (q[k] < 0.0f) ? -magnitude : magnitude;
          a_new = q[k] + r_new;
          if ((a_new < 0.0f) != (app_float[bit[k]] < 0.0f)) stable = 0;
          app_float[bit[k]] = a_new;
          message_float[(first + k) * z + i] = r_new;
        }
      }

      run = satisfied && stable ? run + 1 : 0;
      if (run >= TVN_ROWS) success = 1;
    }
  }

  *iterations = success ? used : limit;
  for (int n = 0; n < n_bits; n++) decision[n] = app_float[n] < 0.0f;
  return success;
}

/*
 * Weighted bit flipping. Column j of pass p is decided in cycle 72 (p - 1) + j
 * and its flips reach the syndrome TVN_BF_DELAY cycles later, so the columns
 * decided in between still see the old syndrome.
 */
enum { BF_FIRST_THRESHOLD = 3, BF_THRESHOLD = 1, BF_ESCAPE_THRESHOLD = -1 };

static int bf_flips_in_flight;
static int bf_pending_col[TVN_BF_DELAY];
static uint8_t bf_pending[TVN_BF_DELAY][TVN_MAX_Z];

int tvn_bf_last_solved(void) { return bf_solved; }

static int bf_land(int slot, int weight) {
  int c = bf_pending_col[slot];
  if (c < 0) return weight;
  for (int l = 0; l < z_size; l++) {
    if (!bf_pending[slot][l]) continue;
    for (int w = 0; w < col_weight[c]; w++) {
      int check = check_of(col_block[c][w], l);
      weight += work_syndrome[check] ? -1 : 1;
      work_syndrome[check] ^= 1u;
    }
  }
  bf_pending_col[slot] = -1;
  bf_flips_in_flight--;
  return weight;
}

static int bf_column(int j, int threshold, int slot, const uint8_t *hard, uint8_t *decision) {
  int flips = 0;
  for (int l = 0; l < z_size; l++) {
    int n = j * z_size + l;
    int unsatisfied = 0;
    int score;
    for (int w = 0; w < col_weight[j]; w++) unsatisfied += work_syndrome[check_of(col_block[j][w], l)];
    score = 2 * unsatisfied - col_weight[j] + (decision[n] != (hard[n] & 1u) ? 1 : -1);
    bf_pending[slot][l] = score >= threshold;
    if (score >= threshold) {
      decision[n] ^= 1u;
      flips++;
    }
  }
  if (flips) {
    bf_pending_col[slot] = j;
    bf_flips_in_flight++;
  }
  return flips;
}

int tvn_bf_decode(const uint8_t *hard, int limit, uint8_t *decision, int *passes) {
  int weight;
  int previous_weight = -1;
  int cycle = 0;
  int escape_used = 0;
  int escape_next = 0;
  int pass = 0;
  uint8_t parity[TVN_ROWS * TVN_MAX_Z];

  if (limit < 1) limit = 1;
  if (limit > TVN_BF_PASS_CAP) limit = TVN_BF_PASS_CAP;
  bf_solved = 0;
  bf_flips_in_flight = 0;
  for (int d = 0; d < TVN_BF_DELAY; d++) bf_pending_col[d] = -1;

  for (int n = 0; n < tvn_n(); n++) decision[n] = hard[n] & 1u;
  weight = tvn_syndrome(decision, work_syndrome);
  if (weight == 0) {
    *passes = 0;
    return 1;
  }

  while (pass < limit) {
    int escape = escape_next;
    int flips = 0;
    int stalled;

    pass++;
    escape_next = 0;
    for (int j = 0; j < TVN_COLS; j++, cycle++) {
      int slot = cycle % TVN_BF_DELAY;
      int threshold = pass == 1 ? BF_FIRST_THRESHOLD : BF_THRESHOLD;

      weight = bf_land(slot, weight);
      if (weight == 0 && bf_flips_in_flight == 0) {
        *passes = j == 0 ? pass - 1 : pass;
        return 1;
      }

      if (escape && j < TVN_INFO_COLS) threshold = BF_ESCAPE_THRESHOLD;
      flips += bf_column(j, threshold, slot, hard, decision);
    }

    /* stall: no flip, or a small weight that stopped falling */
    stalled = pass > 1 && (flips == 0 || (weight <= TVN_BF_SOLVE_WEIGHT && weight >= previous_weight));
    previous_weight = weight;
    if (stalled && escape_used && !escape) break;
    if (stalled && !escape) {
      escape_used = 1;
      escape_next = 1;
    }
  }

  /* drain, then settle by weight */
  for (int d = 0; d < TVN_BF_DELAY; d++, cycle++) weight = bf_land(cycle % TVN_BF_DELAY, weight);
  *passes = pass;
  if (weight == 0) return 1;
  if (weight > TVN_BF_SOLVE_WEIGHT) return 0;

  /* parity solve, information bits untouched */
  parity_solve(work_syndrome, parity);
  for (int i = 0; i < TVN_ROWS * z_size; i++) decision[tvn_k() + i] ^= parity[i];
  bf_solved = 1;
  return 1;
}
