// Arrival, release-pending and response rules of the barrier engine.
module zam_barrier_chk
  import zam_pkg::*;
#(
    parameter  int unsigned RSP_DEPTH = ZAM_BAR_RSP_DEPTH,
    localparam int unsigned COUNT_W   = $clog2(RSP_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic                                arrive_valid,
    input logic                                arrive_ready,
    input zam_bar_req_t                        arrive_req,
    input logic                                arrive_credit,
    input logic                                response_valid,
    input logic                                response_ready,
    input zam_direct_rsp_t                     response_rsp,
    input logic                                release_valid,
    input logic                                release_ready,
    input zam_event_t                          release_evt,
    input logic                                release_sent_i,
    input logic                                clear,
    input logic            [ZAM_BARRIER_W-1:0] clear_id,
    input logic                                err_valid_o,
    input zam_err_t                            err_o,

    // RESPONSE QUEUE
    input logic [COUNT_W-1:0] rsp_count,
    input logic               rsp_push_ready,

    // UPDATE STAGE
    input logic                               update_valid_q,
    input zam_bar_req_t                       update_req_q,
    input logic                               has_target,
    input logic         [ZAM_BAR_COUNT_W-1:0] stored_count,
    input logic         [ZAM_BAR_COUNT_W-1:0] stored_target,
    input logic                               counted,
    input zam_status_e                        status,

    // PER-BARRIER STATE AND RELEASE OUTPUT
    input logic [ ZAM_BARRIERS-1:0]                   generation_q,
    input logic [              1:0][ZAM_BARRIERS-1:0] pending_q,
    input logic                                       out_valid_q,
    input logic [ZAM_BARRIER_W-1:0]                   out_barrier_q,
    input logic                                       out_generation_q,
    input logic                                       out_load,
    input logic [ ZAM_BARRIERS-1:0]                   release_request,
    input logic [ZAM_BARRIER_W-1:0]                   release_index,

    // RELEASES IN FLIGHT
    input logic [1:0]                    flight_valid_q,
    input logic [1:0]                    flight_live_q,
    input logic [1:0][ZAM_BARRIER_W-1:0] flight_barrier_q,
    input logic [1:0]                    flight_generation_q,
    input logic [1:0]                    flight_hit,
    input logic [1:0]                    flight_kept
);

  // CHANNEL RULES
  zam_handshake_chk #(
      .WIDTH($bits(zam_bar_req_t))
  ) u_arrive_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(arrive_valid),
      .ready_i(arrive_ready),
      .data_i (arrive_req)
  );

  zam_handshake_chk #(
      .WIDTH($bits(zam_direct_rsp_t))
  ) u_response_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(response_valid),
      .ready_i(response_ready),
      .data_i (response_rsp)
  );

  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !arrive_ready && !response_valid && !release_valid);

  // RELEASE OFFER
  // An offer is held until taken unless a clear of its barrier withdraws it
  // in the cycle of the clear.
  a_release_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(release_valid));

  a_release_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid |-> !$isunknown(
      {release_ready, release_evt}
  ));

  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid && !release_ready |=> (release_valid && $stable(
      release_evt
  )) || (clear && clear_id == $past(
      release_evt.barrier
  )));

  a_no_offer_on_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid |-> !(clear && clear_id == release_evt.barrier));

  // ARRIVALS AND CREDIT
  // Every arrival is taken at once and judged in the next cycle. The ingress
  // credit must leave a response row for each, and one credit pulse follows
  // every row that leaves.
  a_always_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive_ready);

  a_judged_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrive_valid && arrive_ready |=> update_valid_q && update_req_q == $past(
      arrive_req
  ));

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_valid_q |-> rsp_push_ready);

  a_credit_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive_credit == $past(
      response_valid && response_ready
  ));

  // STORED STATE
  // A barrier with a target holds between one and target minus one arrivals.
  a_stored_sane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_q && has_target |-> stored_count != '0 && stored_count < stored_target
          && stored_target <= {1'b1, {ZAM_BAR_FIELD_W{1'b0}}});

  a_counted_is_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_q |-> counted == (status == ZAM_ST_OK));

  a_response_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      response_valid && response_rsp.status != ZAM_ST_OK |-> response_rsp.data == '0);

  a_response_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      response_valid |-> response_rsp.status inside {ZAM_ST_OK, ZAM_ST_BAR_ERR, ZAM_ST_BAR_BUSY});

  // RELEASE ORDER
  // The current generation's bit can be set only with the other one, because
  // the older release leaves first.
  a_pending_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (((pending_q[1] & generation_q) | (pending_q[0] & ~generation_q))
          & ~(pending_q[0] & pending_q[1])) == '0);

  a_held_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q |-> pending_q[out_generation_q][out_barrier_q]);

  a_older_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && pending_q[0][out_barrier_q] && pending_q[1][out_barrier_q]
          |-> out_generation_q == generation_q[out_barrier_q]);

  a_no_second_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_load && out_valid_q && (|release_request) |-> release_index != out_barrier_q);

  a_no_load_on_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_load && clear && (|release_request) |-> release_index != clear_id);

  a_release_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid |-> release_evt.kind == ZAM_EVT_RELEASE && release_evt.src_id == '0
          && release_evt.txn_id == '0 && release_evt.line_addr == '0 && release_evt.reason == ZAM_WAKE_WRITE);

  // BUSY WHILE A RELEASE IS OWED
  // An arrival of the current generation is BUSY while that generation's
  // release is either still owed or handed over and not yet taken at the
  // event port.
  logic arrival_generation_ok;
  logic release_outstanding;

  assign arrival_generation_ok = update_req_q.generation == generation_q[update_req_q.barrier];
  assign release_outstanding =
      pending_q[update_req_q.generation][update_req_q.barrier] | (|flight_hit);

  a_busy_while_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_q && arrival_generation_ok && release_outstanding
          |-> status == ZAM_ST_BAR_BUSY);

  a_busy_only_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_q && status == ZAM_ST_BAR_BUSY |-> release_outstanding);

  a_flight_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_valid_q != 2'b10);

  a_sent_was_handed_over :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_sent_i |-> flight_valid_q[0]);

  // The arbiter holds one release and the pulse of the one before it can
  // still be on the way, so a hand-over always finds a slot after the pop.
  a_flight_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid && release_ready |-> !flight_kept[1]);

  // A handed-over release is no longer owed, and no second completion of its
  // generation can be counted while it is in flight.
  for (genvar slot = 0; slot < 2; slot++) begin : g_flight
    a_flight_not_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flight_valid_q[slot] && flight_live_q[slot]
            |-> !pending_q[flight_generation_q[slot]][flight_barrier_q[slot]]);
  end

  // An owed release fills an empty output register in the next cycle.
  a_release_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|(pending_q[0] | pending_q[1])) && !out_valid_q && !clear |=> out_valid_q);

  // ERRORS
  a_err_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_o |-> err_o.kind == ZAM_ERR_BARRIER && err_o.line_addr < ZAM_LINE_ADDR_W'(ZAM_BARRIERS)
          && err_o.word == '0 && err_o.syndrome == '0);

  a_err_follows_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_q && status == ZAM_ST_BAR_ERR |=> err_valid_o);

endmodule

bind zam_barrier zam_barrier_chk #(
    .RSP_DEPTH(RSP_DEPTH)
) u_zam_barrier_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .arrive_valid       (arrive.valid),
    .arrive_ready       (arrive.ready),
    .arrive_req         (arrive.req),
    .arrive_credit      (arrive.credit),
    .response_valid     (response.valid),
    .response_ready     (response.ready),
    .response_rsp       (response.rsp),
    .release_valid      (release_evt.valid),
    .release_ready      (release_evt.ready),
    .release_evt        (release_evt.evt),
    .release_sent_i     (release_sent_i),
    .clear              (ctrl_i.barrier_clear),
    .clear_id           (ctrl_i.barrier_clear_id),
    .err_valid_o        (err_valid_o),
    .err_o              (err_o),
    .rsp_count          (u_rsp_queue.count_o),
    .rsp_push_ready     (rsp_push_ready),
    .update_valid_q     (update_valid_q),
    .update_req_q       (update_req_q),
    .has_target         (has_target),
    .stored_count       (stored.count),
    .stored_target      (stored.target),
    .counted            (counted),
    .status             (status),
    .generation_q       (generation_q),
    .pending_q          (pending_q),
    .out_valid_q        (out_valid_q),
    .out_barrier_q      (out_barrier_q),
    .out_generation_q   (out_generation_q),
    .out_load           (out_load),
    .release_request    (release_request),
    .release_index      (release_index),
    .flight_valid_q     (flight_valid_q),
    .flight_live_q      (flight_live_q),
    .flight_barrier_q   (flight_barrier_q),
    .flight_generation_q(flight_generation_q),
    .flight_hit         (flight_hit),
    .flight_kept        (flight_kept)
);
