// One-read one-write register file mapped onto ASAP7 fakeregfile macros.
module zam_rf_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk_i,
    input  logic                  rd_en_i,
    input  logic [ADDR_WIDTH-1:0] rd_addr_i,
    output logic [     WIDTH-1:0] rd_data_o,
    input  logic                  wr_en_i,
    input  logic [ADDR_WIDTH-1:0] wr_addr_i,
    input  logic [     WIDTH-1:0] wr_data_i,
    input  logic [     WIDTH-1:0] wr_mask_i
);

  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  logic [PADDED_WIDTH-1:0] write_data;
  logic [PADDED_WIDTH-1:0] write_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits past WIDTH in the last column are never written or used.
  logic [PADDED_WIDTH-1:0] read_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // WIDTH PADDING
  assign write_data = PADDED_WIDTH'(wr_data_i);
  assign write_mask = PADDED_WIDTH'(wr_mask_i);
  assign rd_data_o  = read_data[WIDTH-1:0];

  if (DEPTH != 64 && DEPTH != 128) begin : g_depth_check
    $error("zam_rf_1r1w supports DEPTH 64 or 128 only");
  end

  // MACRO COLUMNS
  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    if (DEPTH == 128) begin : g_128
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(read_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (write_mask[column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end else if (DEPTH == 64) begin : g_64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(read_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (write_mask[column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

endmodule
