// Victim choice for a missing line, tracker append stage to fill engine.
interface zam_victim_if
  import zam_pkg::*;
();
  // set of the op that will be in the request cycle next
  logic                 look_valid;
  logic [ZAM_SET_W-1:0] look_set;

  logic                 req_valid;
  zam_line_addr_t       req_line_addr;
  logic                 grant;         // combinational, a way is free and the write-back table has room
  zam_slot_t            slot;
  logic                 victim_valid;  // the way held a line that must be written back
  zam_line_addr_t       victim_line_addr;

  // ways with a chain or a pass in flight, from the tracker
  logic [ZAM_SLOTS-1:0] slot_busy;

  modport tracker(
      output look_valid,
      output look_set,
      output req_valid,
      output req_line_addr,
      input grant,
      input slot,
      input victim_valid,
      input victim_line_addr,
      output slot_busy
  );

  modport fill(
      input look_valid,
      input look_set,
      input req_valid,
      input req_line_addr,
      output grant,
      output slot,
      output victim_valid,
      output victim_line_addr,
      input slot_busy
  );
endinterface
