// Parity-check matrix of the (72,64) Hsiao code shared by the SECDED encoder and decoder.
package zam_secded_pkg;

  localparam int unsigned SECDED_DATA_WIDTH = 64;
  localparam int unsigned SECDED_CHECK_WIDTH = 8;
  localparam int unsigned SECDED_CODE_WIDTH = SECDED_DATA_WIDTH + SECDED_CHECK_WIDTH;

  // Data bits covered by each check bit, 64 bits a row with check bit 7 first. Data bits 0 to 55
  // take the weight-3 columns in lexicographic order, bits 56 to 63 the
  // complements of the eight cyclic triples, which leaves every row with 26
  // data bits.
  localparam logic [SECDED_CHECK_WIDTH*SECDED_DATA_WIDTH-1:0] SECDED_ROWS = {
    64'h1fed_348d_221a_4420,
    64'h8fda_aa4a_9115_2210,
    64'hc7b6_5926_488c_9108,
    64'he371_c711_c443_8884,
    64'hf10f_c0f0_3c20_7842,
    64'hf800_3ff0_03e0_07c1,
    64'h7c00_000f_ffe0_003f,
    64'h3e00_0000_001f_ffff
  };

endpackage
