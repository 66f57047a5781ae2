// Entry metadata written by ingress when a request is accepted.
interface zam_meta_if
  import zam_pkg::*;
();
  logic      valid;
  zam_meta_t meta;

  modport source(output valid, output meta);
  modport sink(input valid, input meta);
endinterface
