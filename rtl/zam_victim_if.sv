// Victim choice for a missing line, tracker append stage to fill engine.
interface zam_victim_if
  import zam_pkg::*;
();
  logic                 req_valid;
  zam_line_addr_t       req_line_addr;
  logic                 grant;         // combinational, a way is free and the write-back table has room
  zam_slot_t            slot;
  logic                 victim_valid;  // the way held a line that must be written back
  zam_line_addr_t       victim_line_addr;

  // ways with a chain or a pass in flight, from the tracker
  logic [ZAM_SLOTS-1:0] slot_busy;

  modport tracker(
      output req_valid,
      output req_line_addr,
      input grant,
      input slot,
      input victim_valid,
      input victim_line_addr,
      output slot_busy
  );

  modport fill(
      input req_valid,
      input req_line_addr,
      output grant,
      output slot,
      output victim_valid,
      output victim_line_addr,
      input slot_busy
  );
endinterface
