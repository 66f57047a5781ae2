// Round-robin arbiter whose pointer moves past the winner when the grant is taken.
module zam_rr_arb #(
    parameter int unsigned N = 8,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [          N-1:0] req_i,
    input  logic                   advance_i,
    output logic [          N-1:0] grant_o,
    output logic [INDEX_WIDTH-1:0] grant_index_o
);

  logic [N-1:0] mask_q;  // indices above the last winner
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic         masked_any;

  // ARBITRATION
  assign masked_req = req_i & mask_q;
  assign masked_any = |masked_req;

  zam_prio_arb #(
      .N(N)
  ) u_masked (
      .req_i  (masked_req),
      .grant_o(masked_grant)
  );

  zam_prio_arb #(
      .N(N)
  ) u_plain (
      .req_i  (req_i),
      .grant_o(plain_grant)
  );

  assign grant_o = masked_any ? masked_grant : plain_grant;

  // INDEX
  for (genvar bit_index = 0; bit_index < INDEX_WIDTH; bit_index++) begin : g_index
    logic [N-1:0] select;
    for (genvar index = 0; index < N; index++) begin : g_select
      assign select[index] = ((index >> bit_index) & 1) == 1;
    end
    assign grant_index_o[bit_index] = |(grant_o & select);
  end

  // POINTER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i && (|req_i)) begin
      mask_q <= ~(grant_o | (grant_o - N'(1)));
    end
  end

endmodule
