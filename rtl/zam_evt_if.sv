// Wake or release events towards the event arbiter.
interface zam_evt_if
  import zam_pkg::*;
();
  logic       valid;
  logic       ready;
  zam_event_t evt;

  modport source(output valid, output evt, input ready);
  modport sink(input valid, input evt, output ready);
endinterface
