// A registered recall block vector against the slots of the recall entries.
module zam_recall_block_chk
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      [  ZAM_SLOTS-1:0] block,  // registered next-cycle block
    input logic      [ZAM_RECALLS-1:0] entry_blocking,  // entry in BLOCK, READ or WRITE
    input zam_slot_t [ZAM_RECALLS-1:0] entry_slot
);

  logic [ZAM_SLOTS-1:0] entry_block;

  always_comb begin
    entry_block = '0;
    for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
      if (entry_blocking[entry]) begin
        entry_block[entry_slot[entry]] = 1'b1;
      end
    end
  end

  a_block_of_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block == entry_block);

endmodule
