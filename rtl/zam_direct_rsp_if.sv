// Responses that bypass the line buffer (illegal requests, barrier arrivals).
interface zam_direct_rsp_if
  import zam_pkg::*;
();
  logic            valid;
  logic            ready;
  zam_direct_rsp_t rsp;

  modport source(output valid, output rsp, input ready);
  modport sink(input valid, input rsp, output ready);
endinterface
