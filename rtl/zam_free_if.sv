// Entry release, broadcast when a response handshake completes.
interface zam_free_if
  import zam_pkg::*;
();
  logic       valid;
  zam_entry_t entry;

  modport source(output valid, output entry);
  modport sink(input valid, input entry);
endinterface
