// Proof harness for barrier releases against completions of one barrier.
module zam_barrier_fv
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                             arrive_valid,
    input zam_bar_req_t                     arrive_req,
    input logic                             response_ready,
    input logic                             port_ready,
    input logic                             wake_valid,
    input logic                             clear,
    input logic         [ZAM_BARRIER_W-1:0] clear_id
);

  // DEVICE UNDER PROOF
  zam_bar_if arrive ();
  zam_direct_rsp_if response ();
  zam_evt_if release_evt ();
  zam_ctrl_t ctrl;
  logic      err_valid;
  zam_err_t  err;
  logic      release_pulse;
  logic      release_sent_q;

  assign arrive.valid = arrive_valid;
  assign arrive.req = arrive_req;
  assign response.ready = response_ready;

  always_comb begin
    ctrl                  = '0;
    ctrl.barrier_clear    = clear;
    ctrl.barrier_clear_id = clear_id;
  end

  zam_barrier u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctrl_i        (ctrl),
      .arrive        (arrive),
      .response      (response),
      .release_evt   (release_evt),
      .release_sent_i(release_sent_q),
      .err_valid_o   (err_valid),
      .err_o         (err),
      .release_o     (release_pulse)
  );

  // EVENT PORT
  // The arbiter's port register, loaded when it is empty or taken. A wake
  // takes it when no release is offered, and each release taken at the port
  // is reported a cycle later.
  logic port_valid_q;
  logic port_release_q;
  logic port_take;

  assign release_evt.ready = rst_ni && (!port_valid_q || port_ready);
  assign port_take = port_valid_q && port_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_valid_q   <= 1'b0;
      port_release_q <= 1'b0;
      release_sent_q <= 1'b0;
    end else begin
      release_sent_q <= port_take && port_release_q;
      if (release_evt.ready) begin
        port_valid_q   <= release_evt.valid || wake_valid;
        port_release_q <= release_evt.valid;
      end
    end
  end

  // TRACKED BARRIER
  // The register has no reset and keeps its first value, so the solver picks
  // the barrier once.
  logic [ZAM_BARRIER_W-1:0] tracked;

  always_ff @(posedge clk_i) begin
    tracked <= tracked;
  end

  logic complete;
  logic complete_generation;
  logic release_taken;
  logic release_generation;

  assign complete = u_dut.complete && (u_dut.update_req_q.barrier == tracked);
  assign complete_generation = u_dut.update_req_q.generation;
  assign release_taken = release_evt.valid && release_evt.ready
      && (release_evt.evt.barrier == tracked);
  assign release_generation = release_evt.evt.generation;

  // ENVIRONMENT
  logic started_q = 1'b0;
  logic tracked_clear;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q || !rst_ni);
  end

  assign tracked_clear = clear && (clear_id == tracked);

  // OWED RELEASES
  // A clear drops every release owed, and a completion in the cycle of the
  // clear is dropped with them.
  logic [1:0] owed_q;  // by completed generation
  logic       older_q;  // generation completed first while both are owed
  logic [1:0] owed_d;

  always_comb begin
    owed_d = owed_q;
    if (release_taken) begin
      owed_d[release_generation] = 1'b0;
    end
    if (complete) begin
      owed_d[complete_generation] = 1'b1;
    end
    if (tracked_clear) begin
      owed_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q  <= '0;
      older_q <= 1'b0;
    end else begin
      owed_q <= owed_d;
      if (tracked_clear) begin
        older_q <= 1'b0;
      end else if (complete && (owed_q == 2'b00 || owed_d == 2'b11)) begin
        older_q <= owed_q == 2'b00 ? complete_generation : !complete_generation;
      end
    end
  end

  // PROPERTIES
  // A completion never finds its own generation still owed, a release is
  // owed and carries the completed generation, none is handed over in the
  // cycle of a clear or after it without a new completion, and of two owed
  // releases the older leaves first. Every hand-over finds a free slot in
  // the in-flight queue.
  always_comb begin
    if (rst_ni) begin
      a_single_owed : assert (!complete || !owed_q[complete_generation]);
      a_release_owed : assert (!release_taken || (owed_q[release_generation] && !tracked_clear));
      a_older_first : assert (!release_taken || owed_q != 2'b11 || release_generation == older_q);
      a_flight_room : assert (!(release_evt.valid && release_evt.ready) || !u_dut.flight_kept[1]);
    end
  end

  // INDUCTION HELPERS
  // These tie the owed releases to the pending flops and the output
  // register, so induction need not unroll back to reset.
  logic [1:0] pending;
  logic       current;
  logic       held;

  assign pending = {u_dut.pending_q[1][tracked], u_dut.pending_q[0][tracked]};
  assign current = u_dut.generation_q[tracked];
  assign held = u_dut.out_valid_q && (u_dut.out_barrier_q == tracked);

  always_comb begin
    if (rst_ni) begin
      h_owed_pending : assert (owed_q == pending);
      h_pending_order : assert (!pending[current] || pending[!current]);
      h_older_current : assert (owed_q != 2'b11 || older_q == current);
      h_held_pending : assert (!held || pending[u_dut.out_generation_q]);
      h_held_older : assert (!held || pending != 2'b11 || u_dut.out_generation_q == current);
      h_flight_order : assert (u_dut.flight_valid_q != 2'b10);
      h_flight_count :
      assert (32'(u_dut.flight_valid_q[0]) + 32'(u_dut.flight_valid_q[1])
          == 32'(release_sent_q) + 32'(port_valid_q && port_release_q));
    end
  end

endmodule
