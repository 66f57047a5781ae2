// Eight word banks of the line buffer with SECDED on every write and read.
module zam_lb_bank_array
  import zam_pkg::*;
(
    input logic clk_i,

    // READ PORTS
    input  logic      [ZAM_WORDS-1:0]                  rd_en_i,
    input  zam_slot_t [ZAM_WORDS-1:0]                  rd_slot_i,
    output logic      [ZAM_WORDS-1:0][ ZAM_WORD_W-1:0] rd_data_o,     // corrected, cycle after read
    output logic      [ZAM_WORDS-1:0]                  rd_single_o,
    output logic      [ZAM_WORDS-1:0]                  rd_double_o,
    output logic      [ZAM_WORDS-1:0][ZAM_CHECK_W-1:0] rd_syndrome_o,

    // WRITE PORTS
    input logic      [ZAM_WORDS-1:0]                 wr_en_i,
    input zam_slot_t [ZAM_WORDS-1:0]                 wr_slot_i,
    input logic      [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] wr_data_i,
    input logic      [ZAM_WORDS-1:0][ ZAM_ECC_W-1:0] wr_flip_i   // error injection
);

  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_bank
    logic [ZAM_ECC_W-1:0] write_code;
    logic [ZAM_ECC_W-1:0] read_code;

    zam_secded_enc u_enc (
        .data_i(wr_data_i[bank]),
        .code_o(write_code)
    );

    zam_rf_1r1w #(
        .DEPTH(ZAM_SLOTS),
        .WIDTH(ZAM_ECC_W)
    ) u_bank (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i[bank]),
        .rd_addr_i(rd_slot_i[bank]),
        .rd_data_o(read_code),
        .wr_en_i  (wr_en_i[bank]),
        .wr_addr_i(wr_slot_i[bank]),
        .wr_data_i(write_code ^ wr_flip_i[bank]),
        .wr_mask_i({ZAM_ECC_W{1'b1}})
    );

    zam_secded_dec u_dec (
        .code_i    (read_code),
        .data_o    (rd_data_o[bank]),
        .single_o  (rd_single_o[bank]),
        .double_o  (rd_double_o[bank]),
        .syndrome_o(rd_syndrome_o[bank])
    );
  end

endmodule
