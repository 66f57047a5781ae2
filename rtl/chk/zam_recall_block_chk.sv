// The recall block that the tracker's arbiter reads, against the recall entries.
module zam_recall_block_chk
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      [  ZAM_SLOTS-1:0] tracker_block,  // the tracker's register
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

  a_tracker_block_of_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracker_block == entry_block);

endmodule

bind zam_top zam_recall_block_chk u_zam_recall_block_chk (
    .clk_i         (clk_i),
    .rst_ni        (u_tracker.rst_ni),
    .tracker_block (u_tracker.recall_block_q),
    .entry_blocking(u_recall_engine.entry_blocking),
    .entry_slot    (u_recall_engine.slot_q)
);
