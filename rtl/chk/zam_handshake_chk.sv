// Valid/ready channel rules for any port or unit boundary.
module zam_handshake_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic             ready_i,
    input logic [WIDTH-1:0] data_i
);

  // KNOWN VALUES
  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));

  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(ready_i));

  a_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(data_i));

  // HOLD UNTIL TAKEN
  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i |=> valid_i);

  a_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i |=> $stable(data_i));

endmodule
