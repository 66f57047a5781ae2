// Fixed-priority arbiter in which the lowest requesting index wins.
module zam_prio_arb #(
    parameter int unsigned N = 8
) (
    input  logic [N-1:0] req_i,
    output logic [N-1:0] grant_o
);

  localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 1;

  // Kogge-Stone prefix OR keeps the chain log2(N) deep for wide request vectors.
  logic [N-1:0] prefix[LEVELS+1];

  assign prefix[0] = req_i;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar index = 0; index < N; index++) begin : g_index
      if (index >= (1 << level)) begin : g_merge
        assign prefix[level+1][index] = prefix[level][index] | prefix[level][index-(1<<level)];
      end else begin : g_pass
        assign prefix[level+1][index] = prefix[level][index];
      end
    end
  end

  // GRANT
  assign grant_o[0] = req_i[0];

  for (genvar index = 1; index < N; index++) begin : g_grant
    assign grant_o[index] = req_i[index] & ~prefix[LEVELS][index-1];
  end

endmodule
