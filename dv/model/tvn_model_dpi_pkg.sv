// Bits travel as bytes holding 0 or 1, and element n is bit n of the word.
// Open-array arguments take fixed-size arrays only (byte codeword[72 * Z]),
// because this Verilator rejects dynamic ones. Outputs are written up to their
// own length.
package tvn_model_dpi_pkg;

  // code geometry
  import "DPI-C" function void tvn_model_init(input int z);
  import "DPI-C" function int tvn_model_n();
  import "DPI-C" function int tvn_model_k();

  // information layout
  import "DPI-C" function int unsigned tvn_model_seed(
    input int die,
    input int page_addr,
    input int cw_index
  );
  import "DPI-C" function int unsigned tvn_model_crc32(input byte bits[]);
  import "DPI-C" function void tvn_model_scramble(
    input int unsigned seed,
    inout byte bits[]
  );
  import "DPI-C" function void tvn_model_encode(
    input byte info[],
    output byte codeword[]
  );
  // info comes back descrambled, with the CRC in its last 32 bits
  import "DPI-C" function void tvn_model_make_codeword(
    input int die,
    input int page_addr,
    input int cw_index,
    input int unsigned data_seed,
    output byte info[],
    output byte codeword[]
  );

  // write path, returns the write completion word
  // data must hold the first min(beats, K/128) data beats. program_bits and
  // program_user take 1 + N/128 beats of 128 and of 2 bits.
  import "DPI-C" function int tvn_model_write_packet(
    input byte header[],
    input byte data[],
    input int beats,
    output byte program_bits[],
    output byte program_user[]
  );

  // parity rebuild: the XOR of count information words placed one after another
  // in peers (at most 32), with the CRC of K - 32 zero user bits XORed into the
  // last 32 bits when peer_count is even
  import "DPI-C" function void tvn_model_rebuild(
    input byte peers[],
    input int count,
    input int peer_count,
    output byte word[]
  );

  // hard-read figures
  import "DPI-C" function int tvn_model_syndrome_weight(input byte codeword[]);
  import "DPI-C" function int tvn_model_zero_count(input byte codeword[]);
  import "DPI-C" function int tvn_model_llr_map(
    input int unsigned table_word,
    input int value
  );

  // decoders, 1 on success, bit flipping capped at 8 passes
  import "DPI-C" function int tvn_model_ms_decode(
    input byte llr[],
    input int beta,
    input int limit,
    output byte decision[],
    output int iterations,
    output int corrected
  );
  import "DPI-C" function int tvn_model_bf_decode(
    input byte hard[],
    input int limit,
    output byte decision[],
    output int passes
  );
  import "DPI-C" function int tvn_model_bf_solved();

endpackage
