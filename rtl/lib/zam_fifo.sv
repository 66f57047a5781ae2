// Flop FIFO with valid/ready on both sides and registered full and empty flags.
module zam_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   push_valid_i,
    output logic                   push_ready_o,
    input  logic [      WIDTH-1:0] push_data_i,
    output logic                   pop_valid_o,
    input  logic                   pop_ready_i,
    output logic [      WIDTH-1:0] pop_data_o,
    output logic [COUNT_WIDTH-1:0] count_o
);

  if (DEPTH < 2) begin : g_depth_check
    $error("zam_fifo needs DEPTH of at least 2");
  end

  localparam logic [POINTER_WIDTH-1:0] LAST = POINTER_WIDTH'(DEPTH - 1);

  logic [        WIDTH-1:0] storage_q       [DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_q;
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic [  COUNT_WIDTH-1:0] count_q;
  logic                     full_q;
  logic                     empty_q;
  logic                     push;
  logic                     pop;
  logic [  COUNT_WIDTH-1:0] count_next;

  // HANDSHAKE
  // Ready and valid are held low in reset because the flags come up random.
  assign push_ready_o = rst_ni & ~full_q;
  assign pop_valid_o = rst_ni & ~empty_q;
  assign push = push_valid_i & push_ready_o;
  assign pop = pop_valid_o & pop_ready_i;

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_pointer_q] <= push_data_i;
    end
  end

  assign pop_data_o = storage_q[read_pointer_q];

  // POINTERS AND FLAGS
  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + COUNT_WIDTH'(1);
    end else if (pop && !push) begin
      count_next = count_q - COUNT_WIDTH'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
      full_q <= 1'b0;
      empty_q <= 1'b1;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LAST) ? '0 : write_pointer_q + POINTER_WIDTH'(1);
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == LAST) ? '0 : read_pointer_q + POINTER_WIDTH'(1);
      end
      count_q <= count_next;
      full_q  <= count_next == COUNT_WIDTH'(DEPTH);
      empty_q <= count_next == '0;
    end
  end

  assign count_o = count_q;

endmodule
