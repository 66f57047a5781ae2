// Index of the lowest set bit of a vector.
module zam_find_first #(
    parameter int unsigned N = 8,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic [          N-1:0] in_i,
    output logic [INDEX_WIDTH-1:0] index_o,
    output logic                   found_o
);

  logic [N-1:0] first;

  zam_prio_arb #(
      .N(N)
  ) u_prio (
      .req_i  (in_i),
      .grant_o(first)
  );

  // ONE-HOT ENCODE
  for (genvar bit_index = 0; bit_index < INDEX_WIDTH; bit_index++) begin : g_index
    logic [N-1:0] select;
    for (genvar index = 0; index < N; index++) begin : g_select
      assign select[index] = ((index >> bit_index) & 1) == 1;
    end
    assign index_o[bit_index] = |(first & select);
  end

  assign found_o = |in_i;

endmodule
