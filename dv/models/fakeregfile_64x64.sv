// Behavioural model of the ASAP7 fakeregfile_64x64 macro for simulation.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  // The Liberty gives rdata_out a clock-to-output delay of 0.218 ns from the
  // rising edge of rclk (time unit 1 ns) and 0.050 ns setup on ren_in and
  // raddr_in, so the read is registered and data appears the cycle after the
  // address. It does not say what rdata_out does without ren_in, and the model
  // holds the last value. Contents are not reset and start random or X.
  logic [63:0] memory[64];

  // READ
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

  // WRITE
  // A read of the row being written takes the old word, as both ports sample
  // on the same edge.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
