// Two-entry skid buffer that registers the ready path at full throughput.
module zam_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             accept;
  logic             load_out;

  // HANDSHAKE
  // Ready and valid are held low in reset because the flags come up random.
  assign in_ready_o = rst_ni & ~skid_valid_q;
  assign out_valid_o = rst_ni & out_valid_q;
  assign accept = in_valid_i & in_ready_o;
  assign load_out = ~out_valid_q | out_ready_i;

  // CONTROL
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (load_out) begin
      out_valid_q  <= skid_valid_q | accept;
      skid_valid_q <= 1'b0;
    end else if (accept) begin
      skid_valid_q <= 1'b1;
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (load_out) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (!load_out && accept) begin
      skid_data_q <= in_data_i;
    end
  end

  assign out_data_o = out_data_q;

endmodule
