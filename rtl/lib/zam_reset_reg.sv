// Registered copy of the synchronous reset for the logic behind the ports.
module zam_reset_reg (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // A plain flop is enough because rst_ni is already synchronous to clk_i.
  // It takes the port input delay off every internal reset gate.
  logic rst_nq;

  always_ff @(posedge clk_i) begin
    rst_nq <= rst_ni;
  end

  assign rst_no = rst_nq;

endmodule
