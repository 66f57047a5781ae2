// Event arbiter that puts barrier releases ahead of wakes on the event port.
module zam_response_evt
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    zam_evt_if.sink release_evt,
    zam_evt_if.sink wake_evt,

    output logic       evt_valid_o,
    input  logic       evt_ready_i,
    output zam_event_t evt_o,

    output logic release_sent_o,
    output logic wake_sent_o
);

  /* verilator lint_off UNUSEDSIGNAL */
  // The event kind follows from the source.
  logic       kind_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       in_valid;
  logic       in_ready;
  zam_event_t in_event;

  // ARBITRATION
  // Fields that do not belong to the event type are cleared here, so the
  // sources need not keep them at zero.
  assign in_valid = release_evt.valid | wake_evt.valid;
  assign release_evt.ready = in_ready;
  assign wake_evt.ready = in_ready & ~release_evt.valid;

  assign kind_unused = release_evt.evt.kind ^ wake_evt.evt.kind;

  always_comb begin
    in_event = '0;
    if (release_evt.valid) begin
      in_event.kind       = ZAM_EVT_RELEASE;
      in_event.barrier    = release_evt.evt.barrier;
      in_event.generation = release_evt.evt.generation;
    end else begin
      in_event.kind      = ZAM_EVT_WAKE;
      in_event.src_id    = wake_evt.evt.src_id;
      in_event.txn_id    = wake_evt.evt.txn_id;
      in_event.line_addr = wake_evt.evt.line_addr;
      in_event.reason    = wake_evt.evt.reason;
    end
  end

  // OUTPUT REGISTER
  // The skid keeps the event port ready off the sources' ready.
  zam_skid #(
      .WIDTH($bits(zam_event_t))
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_event),
      .out_valid_o(evt_valid_o),
      .out_ready_i(evt_ready_i),
      .out_data_o (evt_o)
  );

  // COUNTER PULSES
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      release_sent_o <= 1'b0;
      wake_sent_o    <= 1'b0;
    end else begin
      release_sent_o <= evt_valid_o && evt_ready_i && (evt_o.kind == ZAM_EVT_RELEASE);
      wake_sent_o    <= evt_valid_o && evt_ready_i && (evt_o.kind == ZAM_EVT_WAKE);
    end
  end

endmodule
