// Decoded chain requests from ingress to the tracker.
interface zam_chain_if
  import zam_pkg::*;
();
  logic           valid;
  logic           ready;
  zam_chain_req_t req;

  modport source(output valid, output req, input ready);
  modport sink(input valid, input req, output ready);
  modport monitor(input valid, input req, input ready);
endinterface
