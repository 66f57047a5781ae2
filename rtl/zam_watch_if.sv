// Watch arming and wake marking at the write stage.
interface zam_watch_if
  import zam_pkg::*;
();
  logic                 arm_valid;
  zam_watch_arm_t       arm;
  logic                 armed;         // combinational, an entry was free

  logic                 wake_valid;    // a pass stored, or the line left
  zam_slot_t            wake_slot;
  zam_wake_reason_e     wake_reason;

  logic [ZAM_SLOTS-1:0] slot_watched;

  modport line_buffer(
      output arm_valid,
      output arm,
      input armed,
      output wake_valid,
      output wake_slot,
      output wake_reason
  );

  modport table_side(
      input arm_valid,
      input arm,
      output armed,
      input wake_valid,
      input wake_slot,
      input wake_reason,
      output slot_watched
  );
endinterface
