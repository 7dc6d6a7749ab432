#include <stdio.h>
#include <stdlib.h>

#include "svdpi.h"
#include "tvn_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static uint8_t bits_in[TVN_COLS * TVN_MAX_Z];
static uint8_t bits_out[TVN_COLS * TVN_MAX_Z];
static int8_t llr_in[TVN_COLS * TVN_MAX_Z];
static uint8_t header_in[TVN_BEAT_BITS];
static uint8_t program_out[TVN_BEAT_BITS + TVN_COLS * TVN_MAX_Z];
static uint8_t user_out[TVN_PROGRAM_USER_BITS * (1 + TVN_COLS * TVN_MAX_Z / TVN_BEAT_BITS)];
static uint8_t peers_in[TVN_REBUILD_WORDS_MAX * TVN_INFO_COLS * TVN_MAX_Z];

static void require(int ready, const char *what) {
  if (ready) return;
  fprintf(stderr, "tvn_model: %s\n", what);
  exit(1);
}

static void initialized(void) { require(tvn_z() > 0, "tvn_model_init not called"); }

static int length(const svOpenArrayHandle h) { return svSize(h, 1); }

static int8_t *element(const svOpenArrayHandle h, int i) {
  return (int8_t *)svGetArrElemPtr1(h, svLow(h, 1) + i);
}

/* inputs must cover count bits, outputs are filled up to their own length */
static void read_array(const svOpenArrayHandle h, int8_t *dst, int count, const char *name) {
  if (length(h) < count) {
    fprintf(stderr, "tvn_model: %s holds %d entries, %d needed\n", name, length(h), count);
    exit(1);
  }
  for (int i = 0; i < count; i++) dst[i] = *element(h, i);
}

static void write_array(const svOpenArrayHandle h, const uint8_t *src, int count) {
  int size = length(h) < count ? length(h) : count;
  for (int i = 0; i < size; i++) *element(h, i) = (int8_t)src[i];
}

void tvn_model_init(int z) { require(tvn_init(z) == 0, "tvn_model_init failed"); }

int tvn_model_n(void) { return tvn_n(); }

int tvn_model_k(void) { return tvn_k(); }

void tvn_model_make_codeword(int die, int page_addr, int cw_index, unsigned data_seed,
                             const svOpenArrayHandle info, const svOpenArrayHandle codeword) {
  initialized();
  tvn_make_codeword((uint32_t)die, (uint32_t)page_addr, (uint32_t)cw_index, data_seed, bits_in,
                    bits_out);
  write_array(info, bits_in, tvn_k());
  write_array(codeword, bits_out, tvn_n());
}

void tvn_model_encode(const svOpenArrayHandle info, const svOpenArrayHandle codeword) {
  initialized();
  read_array(info, (int8_t *)bits_in, tvn_k(), "info");
  tvn_encode(bits_in, bits_out);
  write_array(codeword, bits_out, tvn_n());
}

int tvn_model_ms_decode(const svOpenArrayHandle llr, int beta, int limit,
                        const svOpenArrayHandle decision, int *iterations, int *corrected) {
  int success;
  initialized();
  read_array(llr, llr_in, tvn_n(), "llr");
  success = tvn_ms_decode(llr_in, beta, limit, bits_out, iterations, corrected);
  write_array(decision, bits_out, tvn_n());
  return success;
}

int tvn_model_bf_decode(const svOpenArrayHandle hard, int limit, const svOpenArrayHandle decision,
                        int *passes) {
  int success;
  initialized();
  read_array(hard, (int8_t *)bits_in, tvn_n(), "hard");
  success = tvn_bf_decode(bits_in, limit, bits_out, passes);
  write_array(decision, bits_out, tvn_n());
  return success;
}

int tvn_model_bf_solved(void) { return tvn_bf_last_solved(); }

unsigned tvn_model_seed(int die, int page_addr, int cw_index) {
  return tvn_seed((uint32_t)die, (uint32_t)page_addr, (uint32_t)cw_index);
}

unsigned tvn_model_crc32(const svOpenArrayHandle bits) {
  int count = length(bits);
  read_array(bits, (int8_t *)bits_in, count, "bits");
  return tvn_crc32(bits_in, count);
}

void tvn_model_scramble(unsigned seed, const svOpenArrayHandle bits) {
  int count = length(bits);
  read_array(bits, (int8_t *)bits_in, count, "bits");
  tvn_scramble(seed, bits_in, count);
  write_array(bits, bits_in, count);
}

/* data needs only the beats that the model reads, at most K/128 of them */
int tvn_model_write_packet(const svOpenArrayHandle header, const svOpenArrayHandle data, int beats,
                           const svOpenArrayHandle program_bits,
                           const svOpenArrayHandle program_user) {
  int data_beats;
  int program_beats;
  int taken;
  int word;
  initialized();
  require(beats >= 0, "tvn_model_write_packet: negative beat count");
  data_beats = tvn_k() / TVN_BEAT_BITS;
  program_beats = 1 + tvn_n() / TVN_BEAT_BITS;
  taken = beats < data_beats ? beats : data_beats;
  read_array(header, (int8_t *)header_in, TVN_BEAT_BITS, "header");
  read_array(data, (int8_t *)bits_in, taken * TVN_BEAT_BITS, "data");
  word = tvn_write_packet(header_in, bits_in, beats, program_out, user_out);
  write_array(program_bits, program_out, program_beats * TVN_BEAT_BITS);
  write_array(program_user, user_out, program_beats * TVN_PROGRAM_USER_BITS);
  return word;
}

/* peers holds count information words one after another */
void tvn_model_rebuild(const svOpenArrayHandle peers, int count, int peer_count,
                       const svOpenArrayHandle word) {
  initialized();
  require(count >= 0 && count <= TVN_REBUILD_WORDS_MAX, "tvn_model_rebuild: word count out of range");
  read_array(peers, (int8_t *)peers_in, count * tvn_k(), "peers");
  tvn_rebuild(peers_in, count, peer_count, bits_out);
  write_array(word, bits_out, tvn_k());
}

int tvn_model_syndrome_weight(const svOpenArrayHandle codeword) {
  initialized();
  read_array(codeword, (int8_t *)bits_in, tvn_n(), "codeword");
  return tvn_syndrome(bits_in, NULL);
}

int tvn_model_zero_count(const svOpenArrayHandle codeword) {
  initialized();
  read_array(codeword, (int8_t *)bits_in, tvn_n(), "codeword");
  return tvn_zero_count(bits_in);
}

int tvn_model_llr_map(unsigned table, int value) { return tvn_llr_map(table, value); }

#ifdef __cplusplus
}
#endif
