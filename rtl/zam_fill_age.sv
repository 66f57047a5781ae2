// Age matrix over staging entries and oldest-first choice for each bank.
module zam_fill_age #(
    parameter  int unsigned N       = 12,
    parameter  int unsigned PORTS   = 8,
    parameter  int unsigned ALLOCS  = 2,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION, ENTRY 0 OLDER THAN ENTRY 1 WITHIN A CYCLE
    input logic [ALLOCS-1:0]              alloc_valid_i,
    input logic [ALLOCS-1:0][INDEX_W-1:0] alloc_index_i,

    // OLDEST REQUEST PER PORT
    input  logic [PORTS-1:0][      N-1:0] request_i,
    output logic [PORTS-1:0][      N-1:0] grant_o,
    output logic [PORTS-1:0][INDEX_W-1:0] grant_index_o
);

  logic [N-1:0][N-1:0] older_q;  // row older than column
  logic [N-1:0][N-1:0] older_next;

  // ORDER UPDATE
  // A new entry is younger than every other, including one allocated
  // earlier in the same cycle.
  always_comb begin
    older_next = older_q;
    for (int alloc = 0; alloc < ALLOCS; alloc++) begin
      if (alloc_valid_i[alloc]) begin
        for (int index = 0; index < N; index++) begin
          older_next[index][alloc_index_i[alloc]] = 1'b1;
          older_next[alloc_index_i[alloc]][index] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      older_q <= older_next;
    end
  end

  // OLDEST FIRST
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    for (genvar index = 0; index < N; index++) begin : g_entry
      logic [N-1:0] older_than_me;

      for (genvar other = 0; other < N; other++) begin : g_other
        assign older_than_me[other] = older_q[other][index];
      end

      assign grant_o[port][index] = request_i[port][index]
          & ((request_i[port] & older_than_me) == '0);
    end

    for (genvar bit_index = 0; bit_index < INDEX_W; bit_index++) begin : g_index
      logic [N-1:0] select;
      for (genvar index = 0; index < N; index++) begin : g_select
        assign select[index] = ((index >> bit_index) & 1) == 1;
      end
      assign grant_index_o[port][bit_index] = |(grant_o[port] & select);
    end
  end

endmodule
