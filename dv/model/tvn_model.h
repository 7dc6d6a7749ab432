#ifndef TVN_MODEL_H
#define TVN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

enum {
  TVN_ROWS = 8,
  TVN_COLS = 72,
  TVN_INFO_COLS = 64,
  TVN_MAX_Z = 512,
  TVN_CRC_BITS = 32,
  TVN_LLR_MAX = 7,
  TVN_APP_BITS = 8,
  TVN_MSG_BITS = 5,
  TVN_LLR_SHIFT = 2,
  TVN_BETA_BITS = 2,
  TVN_APP_MAX = (1 << (TVN_APP_BITS - 1)) - 1,
  TVN_MSG_MAX = (1 << TVN_MSG_BITS) - 1,
  TVN_ITER_CAP = 20,
  TVN_BF_PASS_CAP = 8,
  TVN_BF_DELAY = 4,
  TVN_BF_SOLVE_WEIGHT = 8,
  TVN_BEAT_BITS = 128,
  TVN_REBUILD_WORDS_MAX = 32
};

/* write completion status */
enum { TVN_WRITE_SENT = 0, TVN_WRITE_LENGTH_ERROR = 1 };

/* program data tuser bits, two a beat */
enum { TVN_PROGRAM_START = 0, TVN_PROGRAM_ABORT = 1, TVN_PROGRAM_USER_BITS = 2 };

/* code geometry */
int tvn_init(int z);
int tvn_z(void);
int tvn_n(void);
int tvn_k(void);

/* information layout */
uint32_t tvn_seed(uint32_t die, uint32_t page_addr, uint32_t cw_index);
uint32_t tvn_crc32(const uint8_t *bits, int count);
void tvn_scramble(uint32_t seed, uint8_t *bits, int count);
void tvn_user_bits(uint32_t data_seed, uint8_t *bits, int count);
void tvn_encode(const uint8_t *info, uint8_t *codeword);
void tvn_make_codeword(uint32_t die, uint32_t page_addr, uint32_t cw_index, uint32_t data_seed,
                       uint8_t *info, uint8_t *codeword);

/*
 * Write path. beats counts the data beats up to the one with wr_tlast, 0 when
 * wr_tlast came on the header beat. Only the first K/128 of them are read.
 * program_bits takes 128 (1 + N/128) bits, program_user two bits a beat, and
 * the write completion word is returned, -1 on bad arguments.
 */
int tvn_write_packet(const uint8_t *header_bits, const uint8_t *data_bits, int beats,
                     uint8_t *program_bits, uint8_t *program_user);

/*
 * Parity rebuild. word is the XOR of count information words of K bits placed
 * one after another in peers, with the CRC-32 of K - 32 zero user bits XORed
 * into its last 32 bits when peer_count, the stripe's number of peers, is even.
 */
void tvn_rebuild(const uint8_t *peers, int count, int peer_count, uint8_t *word);

/* hard-read figures */
int tvn_syndrome(const uint8_t *codeword, uint8_t *syndrome);
int tvn_zero_count(const uint8_t *codeword);

/* channel values */
int tvn_llr_map(uint32_t table, int value);

/* decoders */
int tvn_ms_decode(const int8_t *llr, int beta, int limit, uint8_t *decision, int *iterations,
                  int *corrected);
/* floating-point layered offset min-sum with the same order and stop rule */
int tvn_ms_decode_float(const float *llr, float offset, int limit, uint8_t *decision,
                        int *iterations);

/* arithmetic of the min-sum decode, the RTL's by default, others for width sweeps */
int tvn_ms_arith(int app_bits, int msg_bits, int llr_shift, int beta_bits);
int tvn_bf_decode(const uint8_t *hard, int limit, uint8_t *decision, int *passes);
int tvn_bf_last_solved(void);

#ifdef __cplusplus
}
#endif

#endif
