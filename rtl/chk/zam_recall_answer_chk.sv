// One answer per recall, for its own line, and an open recall keeps its block.
module zam_recall_answer_chk
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                             rcq_valid,
    input logic                             rcq_ready,
    input zam_line_addr_t                   rcq_addr,
    input logic                             rcs_valid,
    input logic                             rcs_ready,
    input zam_line_addr_t                   rcs_addr,
    input logic           [ZAM_RECALLS-1:0] block_valid,
    input zam_line_addr_t [ZAM_RECALLS-1:0] block_addr
);

  // OPEN RECALLS
  // One row per recall accepted and not yet answered. A recall needs a free
  // engine entry, so ZAM_RECALLS rows always suffice.
  logic           [ZAM_RECALLS-1:0] open_q;
  zam_line_addr_t [ZAM_RECALLS-1:0] line_q;
  logic           [ZAM_RECALLS-1:0] free_row;
  logic           [ZAM_RECALLS-1:0] answer_row;
  logic           [ZAM_RECALLS-1:0] first_answer;
  logic           [ZAM_RECALLS-1:0] held_row;
  logic                             recall_taken;
  logic                             answer_taken;

  assign recall_taken = rcq_valid && rcq_ready;
  assign answer_taken = rcs_valid && rcs_ready;

  for (genvar row = 0; row < ZAM_RECALLS; row++) begin : g_row
    localparam logic [ZAM_RECALLS-1:0] BELOW = ZAM_RECALLS'((1 << row) - 1);
    logic [ZAM_RECALLS-1:0] match;

    for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_entry
      assign match[entry] = block_valid[entry] && (block_addr[entry] == line_q[row]);
    end

    assign free_row[row] = !open_q[row] && ((~open_q & BELOW) == '0);
    assign first_answer[row] = answer_row[row] && ((answer_row & BELOW) == '0);
    assign answer_row[row] = open_q[row] && (line_q[row] == rcs_addr);
    assign held_row[row] = !open_q[row] || (match != '0);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int row = 0; row < ZAM_RECALLS; row++) begin
        if (answer_taken && first_answer[row]) begin
          open_q[row] <= 1'b0;
        end
        if (recall_taken && free_row[row]) begin
          open_q[row] <= 1'b1;
          line_q[row] <= rcq_addr;
        end
      end
    end
  end

  // RULES
  a_recall_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recall_taken |-> free_row != '0);

  a_answer_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_taken |-> answer_row != '0);

  a_open_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_row == '1);

endmodule

bind zam_recall_engine zam_recall_answer_chk u_zam_recall_answer_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rcq_valid  (rcq_valid_i),
    .rcq_ready  (rcq_ready_o),
    .rcq_addr   (rcq_addr_i),
    .rcs_valid  (rcs_valid_o),
    .rcs_ready  (rcs_ready_i),
    .rcs_addr   (rcs_addr_o),
    .block_valid(recall_block_valid_o),
    .block_addr (recall_block_addr_o)
);
