// Slot residency changes made by the fill and recall engines.
interface zam_residency_if
  import zam_pkg::*;
();
  // MSHR took the slot
  logic                  filling_valid;
  zam_slot_t             filling_slot;

  // last fill beat accepted, the unit holds the line, one report per fill lane
  logic [ZAM_FILL_LANES-1:0]                 held_valid;
  zam_slot_t [ZAM_FILL_LANES-1:0]            held_slot;
  logic [ZAM_FILL_LANES-1:0][ZAM_BEATS-1:0]  held_poison;  // one cycle after held_valid

  // all eight words are in the banks
  logic                  ready_valid;
  zam_slot_t             ready_slot;

  // victim readout complete, the slot may take fill words
  logic                  readout_done_valid;
  zam_slot_t             readout_done_slot;

  // recall takes the slot, then releases it
  logic                  drain_valid;
  zam_slot_t             drain_slot;
  logic                  release_valid;
  zam_slot_t             release_slot;
  logic                  release_refill;  // a chain remains, back to need-fill

  // recalls of staged slots, their victim readouts and fill words go first
  logic [ZAM_RECALLS-1:0]       force_valid;
  zam_slot_t [ZAM_RECALLS-1:0]  force_slot;

  modport source(
      output filling_valid,
      output filling_slot,
      output held_valid,
      output held_slot,
      output held_poison,
      output ready_valid,
      output ready_slot,
      output readout_done_valid,
      output readout_done_slot,
      input force_valid,
      input force_slot
  );

  modport recall(
      output drain_valid,
      output drain_slot,
      output release_valid,
      output release_slot,
      output release_refill,
      output force_valid,
      output force_slot
  );

  modport sink(
      input filling_valid,
      input filling_slot,
      input held_valid,
      input held_slot,
      input held_poison,
      input ready_valid,
      input ready_slot,
      input readout_done_valid,
      input readout_done_slot,
      input drain_valid,
      input drain_slot,
      input release_valid,
      input release_slot,
      input release_refill,
      input force_valid,
      input force_slot
  );
endinterface
