// Drain pick of the blocked recall entries whose slots have gone quiet.
(* keep_hierarchy *) module zam_recall_drain
  import zam_pkg::*;
(
    input  zam_slot_state_e [  ZAM_SLOTS-1:0]                slot_state_i,
    input  logic            [  ZAM_SLOTS-1:0]                first_pass_owed_i,
    input  logic            [  ZAM_SLOTS-1:0]                inflight_zero_i,
    input  logic            [ZAM_RECALLS-1:0][ZAM_SLOTS-1:0] pick_i,
    input  zam_slot_t       [ZAM_RECALLS-1:0]                slot_i,
    output logic            [ZAM_RECALLS-1:0]                grant_o,
    output logic                                             found_o,
    output zam_slot_t                                        slot_o
);

  logic [  ZAM_SLOTS-1:0] quiet;
  logic [ZAM_RECALLS-1:0] ready;
  logic [ZAM_RECALLS-1:0] select;

  // QUIET SLOTS
  for (genvar slot = 0; slot < ZAM_SLOTS; slot++) begin : g_quiet
    assign quiet[slot] = (slot_state_i[slot] == ZAM_SLOT_VALID) && !first_pass_owed_i[slot]
        && inflight_zero_i[slot];
  end

  // READY ENTRIES
  for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_ready
    assign ready[entry] = |(quiet & pick_i[entry]);
  end

  // LOWEST READY ENTRY
  zam_prio_arb #(
      .N(ZAM_RECALLS)
  ) u_first (
      .req_i  (ready),
      .grant_o(grant_o)
  );

  assign found_o = |ready;

  // With no entry ready the slot of entry 0 is driven, which keeps the port
  // equal to an indexed select by the first ready entry.
  assign select  = {grant_o[ZAM_RECALLS-1:1], grant_o[0] || !found_o};

  always_comb begin
    slot_o = '0;
    for (int entry = 0; entry < ZAM_RECALLS; entry++) begin
      slot_o |= select[entry] ? slot_i[entry] : '0;
    end
  end

endmodule
