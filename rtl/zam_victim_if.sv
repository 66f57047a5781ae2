// Victim choice for a missing line, tracker append stage to fill engine.
interface zam_victim_if
  import zam_pkg::*;
();
  // CANDIDATE SETS FOR THE NEXT CYCLE
  logic                 look_hold_valid;  // op in A2, asks again if A2 holds
  logic [ZAM_SET_W-1:0] look_hold_set;
  logic                 look_next_valid;  // op in A1, asks next if A2 advances
  logic [ZAM_SET_W-1:0] look_next_set;
  logic                 advance;          // A2 takes the op in A1 at the end of this cycle

  // HIT IN A2, LINKED AT THE END OF THIS CYCLE
  logic                 append_valid;
  zam_slot_t            append_slot;

  // LAST PASS OF A SLOT RETIRES, THE SLOT IS IDLE FROM THE NEXT CYCLE
  logic                 free_valid;
  zam_slot_t            free_slot;

  // REQUEST AND GRANT
  logic                 req_valid;
  zam_line_addr_t       req_line_addr;
  logic                 grant;         // a way is free and the write-back table has room
  zam_slot_t            slot;
  logic                 victim_valid;  // the way held a line that must be written back
  zam_line_addr_t       victim_line_addr;

  // ways with a chain or a pass in flight, from the tracker
  logic [ZAM_SLOTS-1:0] slot_busy;

  modport tracker(
      output look_hold_valid,
      output look_hold_set,
      output look_next_valid,
      output look_next_set,
      output advance,
      output append_valid,
      output append_slot,
      output free_valid,
      output free_slot,
      output req_valid,
      output req_line_addr,
      input grant,
      input slot,
      input victim_valid,
      input victim_line_addr,
      output slot_busy
  );

  modport fill(
      input look_hold_valid,
      input look_hold_set,
      input look_next_valid,
      input look_next_set,
      input advance,
      input append_valid,
      input append_slot,
      input free_valid,
      input free_slot,
      input req_valid,
      input req_line_addr,
      output grant,
      output slot,
      output victim_valid,
      output victim_line_addr,
      input slot_busy
  );
endinterface
