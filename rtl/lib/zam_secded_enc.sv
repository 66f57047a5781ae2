// SECDED encoder for one 64-bit word, (72,64) Hsiao code.
module zam_secded_enc
  import zam_secded_pkg::*;
(
    input  logic [SECDED_DATA_WIDTH-1:0] data_i,
    output logic [SECDED_CODE_WIDTH-1:0] code_o
);

  logic [SECDED_CHECK_WIDTH-1:0] check;

  for (genvar row = 0; row < SECDED_CHECK_WIDTH; row++) begin : g_check
    localparam logic [SECDED_DATA_WIDTH-1:0] MASK =
        SECDED_ROWS[row*SECDED_DATA_WIDTH+:SECDED_DATA_WIDTH];
    assign check[row] = ^(data_i & MASK);
  end

  assign code_o = {check, data_i};

endmodule
