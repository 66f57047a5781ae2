// SECDED decoder for one 72-bit codeword, (72,64) Hsiao code.
module zam_secded_dec
  import zam_secded_pkg::*;
(
    input  logic [ SECDED_CODE_WIDTH-1:0] code_i,
    output logic [ SECDED_DATA_WIDTH-1:0] data_o,
    output logic                          single_o,
    output logic                          double_o,
    output logic [SECDED_CHECK_WIDTH-1:0] syndrome_o
);

  logic [SECDED_CHECK_WIDTH-1:0] syndrome;
  logic [ SECDED_DATA_WIDTH-1:0] data_hit;
  logic [SECDED_CHECK_WIDTH-1:0] check_hit;

  // SYNDROME
  for (genvar row = 0; row < SECDED_CHECK_WIDTH; row++) begin : g_syndrome
    localparam logic [SECDED_DATA_WIDTH-1:0] MASK =
        SECDED_ROWS[row*SECDED_DATA_WIDTH+:SECDED_DATA_WIDTH];
    logic [SECDED_DATA_WIDTH-1:0] covered;
    assign covered = code_i[SECDED_DATA_WIDTH-1:0] & MASK;
    assign syndrome[row] = code_i[SECDED_DATA_WIDTH+row] ^ (^covered);
  end

  // COLUMN MATCH
  for (genvar bit_index = 0; bit_index < SECDED_DATA_WIDTH; bit_index++) begin : g_data_hit
    logic [SECDED_CHECK_WIDTH-1:0] column;
    for (genvar row = 0; row < SECDED_CHECK_WIDTH; row++) begin : g_column
      assign column[row] = SECDED_ROWS[row*SECDED_DATA_WIDTH+bit_index];
    end
    assign data_hit[bit_index] = syndrome == column;
  end

  for (genvar row = 0; row < SECDED_CHECK_WIDTH; row++) begin : g_check_hit
    assign check_hit[row] = syndrome == SECDED_CHECK_WIDTH'(1 << row);
  end

  // CORRECTION
  assign data_o = code_i[SECDED_DATA_WIDTH-1:0] ^ data_hit;
  assign single_o = (|data_hit) | (|check_hit);
  // A nonzero syndrome that matches no column is reported as uncorrectable,
  // which covers every double error and some wider ones.
  assign double_o = (|syndrome) & ~single_o;
  assign syndrome_o = syndrome;

endmodule
