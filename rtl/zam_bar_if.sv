// Barrier arrivals from ingress to the barrier engine.
interface zam_bar_if
  import zam_pkg::*;
();
  logic         valid;
  logic         ready;
  zam_bar_req_t req;

  modport source(output valid, output req, input ready);
  modport sink(input valid, input req, output ready);
endinterface
