// Issued passes into the RMW pipeline, with retire and bubble requests back.
interface zam_pass_if
  import zam_pkg::*;
();
  logic      valid;
  zam_pass_t pass;

  // pass left the write stage
  logic      retire_valid;
  zam_slot_t retire_slot;

  // issue nothing in the next cycle
  logic      bubble;

  modport tracker(
      output valid,
      output pass,
      input retire_valid,
      input retire_slot,
      input bubble
  );

  modport line_buffer(
      input valid,
      input pass,
      output retire_valid,
      output retire_slot,
      output bubble
  );
endinterface
