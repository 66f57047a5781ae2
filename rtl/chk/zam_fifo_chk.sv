// Occupancy and ordering rules of the flop FIFO.
module zam_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   push_valid_i,
    input logic                   push_ready_o,
    input logic [      WIDTH-1:0] push_data_i,
    input logic                   pop_valid_o,
    input logic                   pop_ready_i,
    input logic [      WIDTH-1:0] pop_data_o,
    input logic [COUNT_WIDTH-1:0] count_o
);

  logic                     push;
  logic                     pop;
  logic [        WIDTH-1:0] shadow_q       [DEPTH];
  logic [POINTER_WIDTH-1:0] shadow_write_q;
  logic [POINTER_WIDTH-1:0] shadow_read_q;
  logic [  COUNT_WIDTH-1:0] shadow_count_q;

  assign push = push_valid_i & push_ready_o;
  assign pop  = pop_valid_o & pop_ready_i;

  // SHADOW QUEUE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_write_q <= '0;
      shadow_read_q  <= '0;
      shadow_count_q <= '0;
    end else begin
      if (push) begin
        shadow_q[shadow_write_q] <= push_data_i;
        shadow_write_q <= (int'(shadow_write_q) == DEPTH - 1) ? '0 : shadow_write_q + 1'b1;
      end
      if (pop) begin
        shadow_read_q <= (int'(shadow_read_q) == DEPTH - 1) ? '0 : shadow_read_q + 1'b1;
      end
      shadow_count_q <= shadow_count_q + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_o) <= DEPTH);

  a_count_tracks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == shadow_count_q);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> int'(count_o) < DEPTH);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_o != '0);

  a_ready_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ready_o == (int'(count_o) < DEPTH));

  a_valid_when_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (count_o != '0));

  // ORDER
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop |-> pop_data_o == shadow_q[shadow_read_q]);

  // QUIET IN RESET
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !push_ready_o && !pop_valid_o);

endmodule

bind zam_fifo zam_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_zam_fifo_chk (.*);
