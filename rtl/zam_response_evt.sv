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
  logic       load;
  logic       event_valid_q;
  zam_event_t event_q;
  zam_event_t in_event;

  // ARBITRATION
  // The port register takes an event only when it is empty or taken in this
  // cycle. An event that is not offered on the port therefore stays in its
  // source, where a barrier clear can still drop it.
  assign load = rst_ni & (~event_valid_q | evt_ready_i);
  assign release_evt.ready = load;
  assign wake_evt.ready = load & ~release_evt.valid;

  assign kind_unused = release_evt.evt.kind ^ wake_evt.evt.kind;

  // Fields that do not belong to the event type are cleared here, so the
  // sources need not keep them at zero.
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
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
    end else if (load) begin
      event_valid_q <= release_evt.valid | wake_evt.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      event_q <= in_event;
    end
  end

  assign evt_valid_o = rst_ni & event_valid_q;
  assign evt_o = event_q;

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
