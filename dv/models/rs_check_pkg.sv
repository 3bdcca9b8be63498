// RS(34,32) over GF(2^8) with reedsolo's defaults (primitive 0x11d,
// generator 2, first root 0), written apart from the RTL codec
package rs_check_pkg;

  import chw_pkg::*;

  localparam int CHECK_SYMBOLS = RS_SYMBOLS - DQ_BITS;

  class rs_check;

    typedef enum int {
      RS_CLEAN,
      RS_CORRECTABLE,
      RS_UNCORRECTABLE
    } rs_result_e;

    static byte unsigned gf_exp[512];
    static int gf_log[256];
    static byte unsigned generator[CHECK_SYMBOLS+1];
    static bit ready;

    static function void build();
      int x;
      if (ready) return;
      x = 1;
      for (int i = 0; i < 255; i++) begin
        gf_exp[i] = 8'(x);
        gf_log[x] = i;
        x = x << 1;
        if (x & 'h100) x ^= 'h11d;
      end
      for (int i = 255; i < 512; i++) gf_exp[i] = gf_exp[i-255];

      // g(x) = (x - 2^0)(x - 2^1), highest power first
      generator[0] = 1;
      for (int i = 1; i <= CHECK_SYMBOLS; i++) generator[i] = 0;
      for (int root = 0; root < CHECK_SYMBOLS; root++)
      for (int i = root + 1; i > 0; i--)
      generator[i] ^= mul_raw(generator[i-1], gf_exp[root]);
      ready = 1;
    endfunction

    static function byte unsigned mul_raw(byte unsigned a, byte unsigned b);
      if (a == 0 || b == 0) return 0;
      return gf_exp[gf_log[a]+gf_log[b]];
    endfunction

    static function byte unsigned mul(byte unsigned a, byte unsigned b);
      build();
      return mul_raw(a, b);
    endfunction

    // Symbol of pin j is the byte whose bit u is that pin in UI u
    static function void symbols(input logic [BURST_UI-1:0][DQ_BITS-1:0] dq,
                                 input logic [BURST_UI-1:0][ECC_BITS-1:0] ecc,
                                 output byte unsigned sym[RS_SYMBOLS]);
      for (int j = 0; j < RS_SYMBOLS; j++) begin
        for (int u = 0; u < BURST_UI; u++) sym[j][u] = (j < DQ_BITS) ? dq[u][j] : ecc[u][j-DQ_BITS];
      end
    endfunction

    // Remainder of message(x) x^2 by g(x), pin 0 as the highest power, as
    // reedsolo encodes. Check symbol k goes on ECCk.
    static function logic [BURST_UI-1:0][ECC_BITS-1:0] encode(
        input logic [BURST_UI-1:0][DQ_BITS-1:0] dq);
      byte unsigned sym[RS_SYMBOLS];
      byte unsigned remainder[CHECK_SYMBOLS];
      byte unsigned feedback;
      logic [BURST_UI-1:0][ECC_BITS-1:0] ecc;
      build();
      symbols(dq, '0, sym);
      foreach (remainder[k]) remainder[k] = 0;
      for (int j = 0; j < DQ_BITS; j++) begin
        feedback = sym[j] ^ remainder[0];
        for (int k = 0; k < CHECK_SYMBOLS - 1; k++)
        remainder[k] = remainder[k+1] ^ mul_raw(feedback, generator[k+1]);
        remainder[CHECK_SYMBOLS-1] = mul_raw(feedback, generator[CHECK_SYMBOLS]);
      end
      for (int u = 0; u < BURST_UI; u++)
      for (int k = 0; k < CHECK_SYMBOLS; k++) ecc[u][k] = remainder[k][u];
      return ecc;
    endfunction

    // Syndromes at 2^0 and 2^1, with pin 0 as the highest power
    static function rs_result_e classify(input logic [BURST_UI-1:0][DQ_BITS-1:0] dq,
                                         input logic [BURST_UI-1:0][ECC_BITS-1:0] ecc,
                                         output int position);
      byte unsigned sym[RS_SYMBOLS];
      byte unsigned s0;
      byte unsigned s1;
      int k;
      build();
      symbols(dq, ecc, sym);
      s0 = 0;
      s1 = 0;
      for (int i = 0; i < RS_SYMBOLS; i++) begin
        s0 ^= sym[i];
        s1 ^= mul(sym[i], gf_exp[RS_SYMBOLS-1-i]);
      end
      position = -1;
      if (s0 == 0 && s1 == 0) return RS_CLEAN;
      if (s0 == 0 || s1 == 0) return RS_UNCORRECTABLE;
      k = (gf_log[s1] - gf_log[s0] + 255) % 255;
      if (k > RS_SYMBOLS - 1) return RS_UNCORRECTABLE;
      position = RS_SYMBOLS - 1 - k;
      return RS_CORRECTABLE;
    endfunction

  endclass

endpackage
