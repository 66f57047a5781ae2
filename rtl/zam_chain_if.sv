// Decoded chain requests from ingress to the tracker.
interface zam_chain_if
  import zam_pkg::*;
();
  logic           valid;
  logic           ready;
  zam_chain_req_t req;
  zam_line_addr_t line_addr_next;  // head address of the next cycle

  modport source(output valid, output req, output line_addr_next, input ready);
  modport sink(input valid, input req, input line_addr_next, output ready);
  modport monitor(input valid, input req, input line_addr_next, input ready);
endinterface
