// Proof harness for barrier releases against completions of one barrier.
module zam_barrier_fv
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                             arrive_valid,
    input zam_bar_req_t                     arrive_req,
    input logic                             response_ready,
    input logic                             release_ready,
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

  assign arrive.valid = arrive_valid;
  assign arrive.req = arrive_req;
  assign response.ready = response_ready;
  assign release_evt.ready = release_ready;

  always_comb begin
    ctrl                  = '0;
    ctrl.barrier_clear    = clear;
    ctrl.barrier_clear_id = clear_id;
  end

  zam_barrier u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ctrl_i     (ctrl),
      .arrive     (arrive),
      .response   (response),
      .release_evt(release_evt),
      .err_valid_o(err_valid),
      .err_o      (err),
      .release_o  (release_pulse)
  );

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
  assign release_taken = release_evt.valid && release_ready && (release_evt.evt.barrier == tracked);
  assign release_generation = release_evt.evt.generation;

  // ENVIRONMENT
  // The tracked barrier is never cleared, because a clear drops its owed
  // releases by design.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q || !rst_ni);
    assume (!(clear && (clear_id == tracked)));
  end

  // OWED RELEASES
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
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q  <= '0;
      older_q <= 1'b0;
    end else begin
      owed_q <= owed_d;
      if (complete && (owed_q == 2'b00 || owed_d == 2'b11)) begin
        older_q <= owed_q == 2'b00 ? complete_generation : !complete_generation;
      end
    end
  end

  // PROPERTIES
  // A completion never finds its own generation still owed, a release is
  // owed and carries the completed generation, and of two owed releases the
  // older leaves first.
  always_comb begin
    if (rst_ni) begin
      a_single_owed : assert (!complete || !owed_q[complete_generation]);
      a_release_owed : assert (!release_taken || owed_q[release_generation]);
      a_older_first : assert (!release_taken || owed_q != 2'b11 || release_generation == older_q);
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
      h_held_live : assert (!held || (u_dut.out_live_q && pending[u_dut.out_generation_q]));
      h_held_older : assert (!held || pending != 2'b11 || u_dut.out_generation_q == current);
    end
  end

endmodule
