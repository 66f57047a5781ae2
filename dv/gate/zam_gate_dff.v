// Clocked model of the ASAP7 DFFHQx4 cell for Verilator runs.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  // The platform model is a sequential UDP, which Verilator updates like a
  // blocking assignment. The testbench and the RAM models, which sample on
  // the same edge, would then see the new value, so this model updates it
  // with a nonblocking assignment instead.
  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
