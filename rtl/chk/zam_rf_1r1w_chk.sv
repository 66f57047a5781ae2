// Port rules of the register-file wrapper.
module zam_rf_1r1w_chk #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                  clk_i,
    input logic                  rd_en_i,
    input logic [ADDR_WIDTH-1:0] rd_addr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read data may be unwritten and is left to the user, and the port is kept so that the bind can use .*.
    input logic [     WIDTH-1:0] rd_data_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  wr_en_i,
    input logic [ADDR_WIDTH-1:0] wr_addr_i,
    input logic [     WIDTH-1:0] wr_data_i,
    input logic [     WIDTH-1:0] wr_mask_i
);

  // The wrapper has no reset, so these hold from the first edge and the user
  // must keep its enables known while its own reset is applied.

  // ENABLES
  a_rd_en_known :
  assert property (@(posedge clk_i) !$isunknown(rd_en_i));

  a_wr_en_known :
  assert property (@(posedge clk_i) !$isunknown(wr_en_i));

  // ADDRESSES
  a_rd_addr_known :
  assert property (@(posedge clk_i) rd_en_i |-> !$isunknown(rd_addr_i));

  a_wr_addr_known :
  assert property (@(posedge clk_i) wr_en_i |-> !$isunknown(wr_addr_i));

  a_rd_addr_range :
  assert property (@(posedge clk_i) rd_en_i |-> int'(rd_addr_i) < DEPTH);

  a_wr_addr_range :
  assert property (@(posedge clk_i) wr_en_i |-> int'(wr_addr_i) < DEPTH);

  // WRITE DATA
  a_wr_mask_known :
  assert property (@(posedge clk_i) wr_en_i |-> !$isunknown(wr_mask_i));

  a_wr_data_known :
  assert property (@(posedge clk_i) wr_en_i |-> !$isunknown(wr_data_i & wr_mask_i));

endmodule

bind zam_rf_1r1w zam_rf_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_zam_rf_1r1w_chk (.*);
