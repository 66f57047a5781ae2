// Append, close, busy and group read between the tracker and the combiner.
interface zam_merge_if
  import zam_pkg::*;
();
  // append, decided in the cycle the op links
  logic                      append_valid;
  zam_chain_req_t            append_req;
  zam_slot_t                 append_slot;
  logic                      append_first;  // slot chain empty before this op
  logic                      merge;
  zam_entry_t                merge_group;
  logic [ZAM_MEMBER_W-1:0]   merge_index;

  // close on issue
  logic                      close_valid;
  zam_slot_t                 close_slot;
  logic                      close_last;   // the issued group is the tail of its slot
  logic                      close_append;  // the slot of the append may issue its tail group
  /* verilator lint_off UNUSEDSIGNAL */
  // The issued group number and the busy vector are read by checkers only.
  zam_entry_t                close_group;

  // a merge into the group is still being folded in
  logic [ZAM_ENTRIES-1:0]    group_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // combined operand read at issue, data one cycle later
  logic                      read_valid;
  zam_entry_t                read_group;
  zam_value_t                read_combined;

  modport tracker(
      output append_valid,
      output append_req,
      output append_slot,
      output append_first,
      input merge,
      input merge_group,
      input merge_index,
      output close_valid,
      output close_slot,
      output close_last,
      output close_append,
      output close_group,
      input group_busy,
      output read_valid,
      output read_group,
      input read_combined
  );

  modport combiner(
      input append_valid,
      input append_req,
      input append_slot,
      input append_first,
      output merge,
      output merge_group,
      output merge_index,
      input close_valid,
      input close_slot,
      input close_last,
      input close_append,
      input close_group,
      output group_busy,
      input read_valid,
      input read_group,
      output read_combined
  );
endinterface
