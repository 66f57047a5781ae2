// Directory lookup, allocation and state, owned by the line buffer.
interface zam_dir_if
  import zam_pkg::*;
();
  // lookup in the append stage, from the directory's copy of the head address
  zam_line_addr_t                  lookup_line_addr_next;  // head address of the next cycle
  logic                            lookup_hit;
  zam_slot_t                       lookup_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the line buffer checker reads the head, to compare the copy with it.
  logic                            lookup_valid;
  zam_line_addr_t                  lookup_line_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // allocation of a need-fill slot after victim choice
  logic                            alloc_valid;
  zam_slot_t                       alloc_slot;
  zam_line_addr_t                  alloc_line_addr;

  // pLRU touch on issue
  logic                            touch_valid;
  zam_slot_t                       touch_slot;

  // state of every slot
  zam_slot_state_e [ZAM_SLOTS-1:0]                 state;
  zam_tag_t [ZAM_SLOTS-1:0]                        tag;
  logic [ZAM_SLOTS-1:0][ZAM_BEATS-1:0]             poison;
  logic [ZAM_SETS-1:0][ZAM_PLRU_W-1:0]             plru;

  modport tracker(
      output lookup_line_addr_next,
      input lookup_hit,
      input lookup_slot,
      output lookup_valid,
      output lookup_line_addr,
      output alloc_valid,
      output alloc_slot,
      output alloc_line_addr,
      output touch_valid,
      output touch_slot,
      input state  // the tracker checker compares its own valid copy with it
  );

  modport directory(
      input lookup_line_addr_next,
      output lookup_hit,
      output lookup_slot,
      input lookup_valid,
      input lookup_line_addr,
      input alloc_valid,
      input alloc_slot,
      input alloc_line_addr,
      input touch_valid,
      input touch_slot,
      output state,
      output tag,
      output poison,
      output plru
  );

  modport observer(input state, input tag, input poison, input plru);
endinterface
