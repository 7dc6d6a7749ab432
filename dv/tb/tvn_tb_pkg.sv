package tvn_tb_pkg;
  import tvn_pkg::*;
  import tvn_model_dpi_pkg::*;

  typedef byte bits_t[];
  typedef int levels_t[$];

  localparam int PageTypeCount = 7;
  localparam int MaxBits = 72 * 512;

  // tiers 5 and 6 as the interface specification numbers them
  localparam int RebuildTier = 5;
  localparam int UncorrectableTier = 6;
  localparam int StripeCount = 16;
  localparam int StripeMembersMax = 32;
  localparam int PeerReadsInFlightMax = 8;

  // the simulator passes only fixed-size arrays to open-array imports, so every model call
  // goes through these buffers
  byte dpi_in[MaxBits];
  byte dpi_out[MaxBits];
  byte dpi_info[MaxBits];
  byte dpi_header[128];
  byte dpi_program[MaxBits+128];
  byte dpi_user[2*(MaxBits/128+1)];
  byte dpi_peers[StripeMembersMax*64*512];
  localparam int ReadLevelCount = 15;

  function automatic int state_count(int page_type);
    return page_type < 3 ? 8 : 16;
  endfunction

  function automatic int page_level_count(int page_type);
    return (page_type == 1 || page_type == 6) ? 3 : (page_type < 3 ? 2 : 4);
  endfunction

  function automatic void page_levels_of(int page_type, output int levels[4], output int count);
    levels = '{0, 0, 0, 0};
    case (page_type)
      0: levels = '{3, 7, 0, 0};
      1: levels = '{2, 4, 6, 0};
      2: levels = '{1, 5, 0, 0};
      3: levels = '{1, 3, 5, 11};
      4: levels = '{2, 8, 13, 15};
      5: levels = '{4, 7, 9, 14};
      6: levels = '{6, 10, 12, 0};
      default: ;
    endcase
    count = page_level_count(page_type);
  endfunction

  function automatic levels_t page_levels(int page_type);
    int levels[4];
    int count;
    levels_t result;
    page_levels_of(page_type, levels, count);
    for (int i = 0; i < count; i++) result.push_back(levels[i]);
    return result;
  endfunction

  // gray code: a page bit is 1 in state 0 and toggles at each of its read levels
  function automatic int bit_of_state(int page_type, int state);
    int levels[$];
    int value;
    levels = page_levels(page_type);
    value  = 1;
    foreach (levels[i]) if (levels[i] <= state) value ^= 1;
    return value;
  endfunction

  function automatic int state_with_bit(int page_type, int value, int pick);
    int candidates[$];
    for (int s = 0; s < state_count(page_type); s++)
    if (bit_of_state(page_type, s) == value) candidates.push_back(s);
    return candidates[pick%candidates.size()];
  endfunction

  function automatic longint page_key(int die, int page_addr, int cw_index);
    return (longint'(die) << 32) | (longint'(page_addr) << 2) | longint'(cw_index);
  endfunction

  function automatic real q_function(real x);
    real t;
    real y;
    real erfc;
    y = x / 1.4142135623730951;
    t = 1.0 / (1.0 + 0.3275911 * (y < 0 ? -y : y));
    erfc = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027 +
        t * 1.061405429)))) * $exp(-y * y);
    return y < 0 ? 1.0 - 0.5 * erfc : 0.5 * erfc;
  endfunction

  function automatic real q_inverse(real p);
    real low;
    real high;
    real middle;
    low  = 0.0;
    high = 40.0;
    repeat (100) begin
      middle = (low + high) / 2.0;
      if (q_function(middle) > p) low = middle;
      else high = middle;
    end
    return middle;
  endfunction

  function automatic int unsigned seed_of(int die, int page_addr, int cw_index);
    return {1'b1, 24'(page_addr), 5'(die), 2'(cw_index)};
  endfunction

  function automatic void scramble(int unsigned seed, ref bits_t bits);
    bit [31:0] state;
    bit feedback;
    state = seed;
    foreach (bits[i]) begin
      bits[i] = bits[i] ^ byte'(state[31]);
      feedback = state[31] ^ state[21] ^ state[1] ^ state[0];
      state = {state[30:0], feedback};
    end
  endfunction

  function automatic bit [31:0] crc32(bits_t bits, int count);
    bit [31:0] crc;
    bit feedback;
    crc = '1;
    for (int i = 0; i < count; i++) begin
      feedback = crc[31] ^ bits[i][0];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc ^= 32'h04C1_1DB7;
    end
    return ~crc;
  endfunction

  function automatic bit crc_passes(bits_t data);
    bit [31:0] crc;
    int k;
    k   = data.size();
    crc = crc32(data, k - 32);
    for (int i = 0; i < 32; i++) if (data[k-32+i] != byte'(crc[31-i])) return 0;
    return 1;
  endfunction

  function automatic int count_zeros(bits_t bits);
    int count;
    count = 0;
    foreach (bits[i]) if (bits[i] == 0) count++;
    return count;
  endfunction

  function automatic bit same_bits(bits_t left, bits_t right);
    if (left.size() != right.size()) return 0;
    foreach (left[i]) if (left[i] != right[i]) return 0;
    return 1;
  endfunction

  function automatic void model_make_codeword(int die, int page_addr, int cw_index,
                                              int unsigned data_seed, int n, int k,
                                              output bits_t info, output bits_t codeword);
    tvn_model_make_codeword(die, page_addr, cw_index, data_seed, dpi_info, dpi_out);
    info = new[k];
    codeword = new[n];
    foreach (info[i]) info[i] = dpi_info[i];
    foreach (codeword[i]) codeword[i] = dpi_out[i];
  endfunction

  function automatic int model_zero_count(bits_t bits);
    foreach (bits[i]) dpi_in[i] = bits[i];
    return tvn_model_zero_count(dpi_in);
  endfunction

  function automatic int model_syndrome_weight(bits_t bits);
    foreach (bits[i]) dpi_in[i] = bits[i];
    return tvn_model_syndrome_weight(dpi_in);
  endfunction

  function automatic void model_encode(bits_t info, int n, output bits_t codeword);
    foreach (info[i]) dpi_info[i] = info[i];
    tvn_model_encode(dpi_info, dpi_out);
    codeword = new[n];
    foreach (codeword[i]) codeword[i] = dpi_out[i];
  endfunction

  function automatic int model_ms_decode(bits_t llr, int beta, int limit, output bits_t decision,
                                         output int iterations, output int corrected);
    int success;
    foreach (llr[i]) dpi_in[i] = llr[i];
    success  = tvn_model_ms_decode(dpi_in, beta, limit, dpi_out, iterations, corrected);
    decision = new[llr.size()];
    foreach (decision[i]) decision[i] = dpi_out[i];
    return success;
  endfunction

  function automatic int model_bf_decode(bits_t hard, int cap, output bits_t decision,
                                         output int passes, output bit solved);
    int success;
    foreach (hard[i]) dpi_in[i] = hard[i];
    success  = tvn_model_bf_decode(dpi_in, cap, dpi_out, passes);
    solved   = tvn_model_bf_solved() != 0;
    decision = new[hard.size()];
    foreach (decision[i]) decision[i] = dpi_out[i];
    return success;
  endfunction

  // the model reads at most K/128 data beats, so longer packets pass only those
  function automatic int model_write_packet(bit [127:0] header, bits_t data, int beats, int n,
                                            output bits_t program_bits, output bits_t program_user);
    int word;
    foreach (dpi_header[i]) dpi_header[i] = byte'(header[i]);
    foreach (data[i]) if (i < MaxBits) dpi_in[i] = data[i];
    word = tvn_model_write_packet(dpi_header, dpi_in, beats, dpi_program, dpi_user);
    program_bits = new[n + 128];
    program_user = new[2 * (n / 128 + 1)];
    foreach (program_bits[i]) program_bits[i] = dpi_program[i];
    foreach (program_user[i]) program_user[i] = dpi_user[i];
    return word;
  endfunction

  // XOR of the peers' information words, with the CRC of zero user data folded in for
  // an even peer count
  function automatic void model_rebuild(bits_t peers[$], int peer_count, int k,
                                        output bits_t word);
    foreach (peers[p]) foreach (peers[p][i]) dpi_peers[p*k+i] = peers[p][i];
    tvn_model_rebuild(dpi_peers, peers.size(), peer_count, dpi_info);
    word = new[k];
    foreach (word[i]) word[i] = dpi_info[i];
  endfunction

  `include "tvn_tb_rng.svh"
  `include "tvn_tb_config.svh"
  `include "tvn_tb_nand.svh"
  `include "tvn_tb_request.svh"
  `include "tvn_tb_scoreboard.svh"
  `include "tvn_tb_stripe.svh"
endpackage
