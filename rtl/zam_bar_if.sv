// Barrier arrivals from ingress to the barrier engine.
interface zam_bar_if
  import zam_pkg::*;
();
  logic         valid;
  logic         ready;
  zam_bar_req_t req;
  logic         credit;  // one response row popped, a cycle late

  modport source(output valid, output req, input ready, input credit);
  modport sink(input valid, input req, output ready, output credit);
endinterface
