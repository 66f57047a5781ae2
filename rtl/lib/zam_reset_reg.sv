// Registered copies of the synchronous reset, one per layout unit.
module zam_reset_reg #(
    parameter int unsigned COPIES = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [COPIES-1:0] rst_no
);

  // A plain flop is enough because rst_ni is already synchronous to clk_i.
  // It takes the port input delay off every internal reset gate.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    logic rst_nq;

    // Keep every copy, or synthesis merges the identical flops back into one
    // that drives the whole block. The attribute must sit on the process, as
    // Yosys ignores it on the variable.
    (* keep *)
    always_ff @(posedge clk_i) begin
      rst_nq <= rst_ni;
    end

    assign rst_no[copy] = rst_nq;
  end

endmodule
