module tvn_model_dpi_tb;
  import tvn_model_dpi_pkg::*;

  int errors = 0;
  int checks = 0;

  function automatic void expect_equal(input string what, input int actual, input int expected);
    checks++;
    if (actual != expected) begin
      errors++;
      $display("FAIL %s: got %0d, expected %0d", what, actual, expected);
    end
  endfunction

  class size_check #(
      int unsigned Z = 64
  );
    localparam int unsigned N = 72 * Z;
    localparam int unsigned K = 64 * Z;

    static byte info[K];
    static byte user[K-32];
    static byte codeword[N];
    static byte scrambled[K];
    static byte llr[N];
    static byte decision[N];
    static byte hard[N];
    static byte members[3][K];
    static byte peers[2*K];
    static byte rebuilt[K];

    static function automatic int differences(input byte left[N], input byte right[N]);
      int count = 0;
      for (int i = 0; i < N; i++) count += int'(left[i] != right[i]);
      return count;
    endfunction

    static task run();
      int iterations;
      int corrected;
      int passes;
      int ok;
      int zeros;
      int unsigned seed;
      int unsigned crc;
      int mismatches;

      tvn_model_init(Z);
      expect_equal("N", tvn_model_n(), N);
      expect_equal("K", tvn_model_k(), K);

      // seed layout and a fresh codeword
      seed = tvn_model_seed(5, 'h123456, 2);
      expect_equal("seed", seed, {1'b1, 24'h123456, 5'd5, 2'd2});
      tvn_model_make_codeword(5, 'h123456, 2, 32'd77, info, codeword);
      expect_equal("syndrome weight", tvn_model_syndrome_weight(codeword), 0);

      // crc in the last 32 information bits
      foreach (user[i]) user[i] = info[i];
      crc = tvn_model_crc32(user);
      for (int i = 0; i < 32; i++) expect_equal("crc bit", int'(info[K-32+i]), int'(crc[31-i]));

      // scrambled information columns
      foreach (info[i]) scrambled[i] = info[i];
      tvn_model_scramble(seed, scrambled);
      mismatches = 0;
      foreach (scrambled[i]) mismatches += int'(scrambled[i] != codeword[i]);
      expect_equal("scrambled columns", mismatches, 0);
      tvn_model_scramble(seed, scrambled);
      mismatches = 0;
      foreach (info[i]) mismatches += int'(scrambled[i] != info[i]);
      expect_equal("descramble", mismatches, 0);

      // zero count
      zeros = 0;
      foreach (codeword[i]) zeros += int'(codeword[i] == 0);
      expect_equal("zero count", tvn_model_zero_count(codeword), zeros);

      // min-sum on a few strong errors
      foreach (codeword[i]) llr[i] = codeword[i] != 0 ? -8'sd4 : 8'sd4;
      for (int e = 0; e < 6; e++) llr[e*997%N] = -llr[e*997%N];
      ok = tvn_model_ms_decode(llr, 1, 20, decision, iterations, corrected);
      expect_equal("ms success", ok, 1);
      expect_equal("ms decision", differences(decision, codeword), 0);
      expect_equal("ms corrected", corrected, 6);
      expect_equal("ms iterations in range", int'(iterations >= 1 && iterations <= 20), 1);

      // bit flipping on the same errors
      foreach (codeword[i]) hard[i] = codeword[i];
      for (int e = 0; e < 6; e++) hard[e*997%N] ^= 8'd1;
      ok = tvn_model_bf_decode(hard, 8, decision, passes);
      expect_equal("bf success", ok, 1);
      expect_equal("bf decision", differences(decision, codeword), 0);

      // three members, the third holding the XOR of the others' user bits, and the
      // first rebuilt from the other two
      tvn_model_make_codeword(1, 'h100, 0, 32'd11, members[0], codeword);
      tvn_model_make_codeword(2, 'h100, 0, 32'd12, members[1], codeword);
      for (int i = 0; i < K - 32; i++) begin
        members[2][i] = members[0][i] ^ members[1][i];
        user[i] = members[2][i];
      end
      crc = tvn_model_crc32(user);
      for (int i = 0; i < 32; i++) members[2][K-32+i] = byte'(crc[31-i]);
      for (int i = 0; i < K; i++) begin
        peers[i] = members[1][i];
        peers[K+i] = members[2][i];
      end
      tvn_model_rebuild(peers, 2, 2, rebuilt);
      mismatches = 0;
      foreach (rebuilt[i]) mismatches += int'(rebuilt[i] != members[0][i]);
      expect_equal("rebuilt word", mismatches, 0);
      tvn_model_rebuild(peers, 1, 2, rebuilt);
      foreach (user[i]) user[i] = rebuilt[i];
      crc = tvn_model_crc32(user);
      mismatches = 0;
      for (int i = 0; i < 32; i++) mismatches += int'(rebuilt[K-32+i] != byte'(crc[31-i]));
      expect_equal("rebuild without a peer fails its crc", int'(mismatches > 0), 1);

      $display("Z = %0d: min-sum %0d iterations, bit flipping %0d passes", Z, iterations, passes);
    endtask
  endclass

  initial begin
    static string text = "123456789";
    byte check_bits[72];

    // crc check value of the bzip2 variant
    foreach (check_bits[i]) check_bits[i] = byte'(text[i/8][7-i%8]);
    expect_equal("crc check value", tvn_model_crc32(check_bits), 32'hFC891918);

    size_check#(64)::run();
    size_check#(512)::run();

    $display("dpi checks: %0d, errors: %0d", checks, errors);
    if (errors == 0) $display("PASS tvn_model_dpi_tb");
    else $fatal(1, "FAIL tvn_model_dpi_tb");
    $finish;
  end

endmodule
