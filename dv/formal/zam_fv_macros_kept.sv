// Register-file macro that keeps one row and returns any value for the others.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  // KEPT ROW
  // The address register has no reset and keeps its first value, so the
  // solver picks the row once. Other rows read as any value.
  logic [ 6:0] kept_address;
  logic [63:0] kept_row;
  logic [63:0] read_q;
  (* anyseq *)logic [63:0] any_data;

  always_ff @(posedge wclk) begin
    kept_address <= kept_address;
    if (wen_in && (waddr_in == kept_address)) begin
      kept_row <= (kept_row & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ
  // Only a read of the kept row with ren_in high is modelled, and it takes
  // the row as it was before a write in the same cycle.
  always_ff @(posedge rclk) begin
    read_q <= (ren_in && (raddr_in == kept_address)) ? kept_row : any_data;
  end

  assign rdata_out = read_q;

endmodule
