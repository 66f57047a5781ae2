// Grant rules of the round-robin arbiter.
module zam_rr_arb_chk #(
    parameter int unsigned N = 8,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [          N-1:0] req_i,
    input logic                   advance_i,
    input logic [          N-1:0] grant_o,
    input logic [INDEX_WIDTH-1:0] grant_index_o
);

  localparam int unsigned WAIT_WIDTH = $clog2(N + 1);

  logic [WAIT_WIDTH-1:0] waited_q[N];  // grants taken by others while requesting

  // GRANT SHAPE
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);

  a_grant_given :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i) |-> (|grant_o));

  a_index_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|grant_o) |-> grant_o[grant_index_o]);

  // BOUNDED WAIT
  // A request held without a break is served within N-1 taken grants.
  for (genvar index = 0; index < N; index++) begin : g_wait
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !req_i[index] || (grant_o[index] && advance_i)) begin
        waited_q[index] <= '0;
      end else if (advance_i && (|grant_o)) begin
        waited_q[index] <= waited_q[index] + WAIT_WIDTH'(1);
      end
    end

    a_wait_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) waited_q[index] < WAIT_WIDTH'(N));
  end

endmodule

bind zam_rr_arb zam_rr_arb_chk #(.N(N)) u_zam_rr_arb_chk (.*);
