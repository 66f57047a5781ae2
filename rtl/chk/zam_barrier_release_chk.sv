// Release owed per barrier completion, with its generation, older first.
module zam_barrier_release_chk
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     complete,
    input logic [ZAM_BARRIER_W-1:0] complete_barrier,
    input logic                     complete_generation,
    input logic                     release_valid,
    input logic                     release_ready,
    input logic [ZAM_BARRIER_W-1:0] release_barrier,
    input logic                     release_generation,
    input logic                     clear,
    input logic [ZAM_BARRIER_W-1:0] clear_id
);

  // OWED RELEASES
  // A clear drops every release of its barrier that has not been handed to
  // the event arbiter, so one release at most is owed per generation.
  logic [             1:0][ZAM_BARRIERS-1:0] owed_q;
  logic [             1:0][ZAM_BARRIERS-1:0] owed_d;
  logic [ZAM_BARRIERS-1:0]                   older_q;
  logic [ZAM_BARRIERS-1:0]                   older_d;
  logic                                      release_taken;

  assign release_taken = release_valid && release_ready;

  always_comb begin
    owed_d  = owed_q;
    older_d = older_q;

    if (release_taken) begin
      owed_d[release_generation][release_barrier] = 1'b0;
      if (owed_q[!release_generation][release_barrier]) begin
        older_d[release_barrier] = !release_generation;
      end
    end

    if (complete) begin
      owed_d[complete_generation][complete_barrier] = 1'b1;
      if (!owed_d[!complete_generation][complete_barrier]) begin
        older_d[complete_barrier] = complete_generation;
      end
    end

    if (clear) begin
      owed_d[0][clear_id] = 1'b0;
      owed_d[1][clear_id] = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q  <= '0;
      older_q <= '0;
    end else begin
      owed_q  <= owed_d;
      older_q <= older_d;
    end
  end

  // RULES
  // A release handed over in the cycle of its barrier's clear, or after it
  // without a new completion, finds nothing owed.
  a_release_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_taken |-> owed_q[release_generation][release_barrier]
          && !(clear && clear_id == release_barrier));

  a_release_older_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_taken && owed_q[0][release_barrier] && owed_q[1][release_barrier]
          |-> release_generation == older_q[release_barrier]);

  a_single_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete |-> !owed_q[complete_generation][complete_barrier]);

endmodule

bind zam_barrier zam_barrier_release_chk u_zam_barrier_release_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .complete           (complete),
    .complete_barrier   (update_req_q.barrier),
    .complete_generation(update_req_q.generation),
    .release_valid      (release_evt.valid),
    .release_ready      (release_evt.ready),
    .release_barrier    (release_evt.evt.barrier),
    .release_generation (release_evt.evt.generation),
    .clear              (ctrl_i.barrier_clear),
    .clear_id           (ctrl_i.barrier_clear_id)
);
