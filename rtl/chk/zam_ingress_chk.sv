// Allocation, credit and decode rules of the ingress unit.
module zam_ingress_chk
  import zam_pkg::*;
#(
    parameter  int unsigned SKID_DEPTH  = 4,
    parameter  int unsigned BAR_DEPTH   = ZAM_BAR_RSP_DEPTH,
    localparam int unsigned PENDING_W   = $clog2(SKID_DEPTH + 1),
    localparam int unsigned BAR_COUNT_W = $clog2(BAR_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                           req_ready_o,
    input logic                           ready_q,
    input logic                           accept,
    input logic         [ZAM_ENTRIES-1:0] free_q,
    input zam_entry_t                     next_entry_q,
    input logic                           next_valid_q,
    input logic         [  ZAM_ENTRY_W:0] used_q,
    input logic         [  PENDING_W-1:0] pending_q,
    input logic                           capture_valid_q,
    input logic         [BAR_COUNT_W-1:0] bar_outstanding_q,
    input zam_bar_req_t                   bar_push_req,

    input logic chain_push,
    input logic chain_push_ready,
    input logic bar_push,
    input logic bar_push_ready,
    input logic illegal_push,
    input logic illegal_push_ready,

    input logic                            chain_valid,
    input logic                            chain_ready,
    input zam_chain_req_t                  chain_req,
    input zam_line_addr_t                  chain_line_addr_next,
    input logic                            chain_head_valid_q,
    input logic                            chain_queue_valid,
    input logic                            bar_valid,
    input logic                            bar_ready,
    input zam_bar_req_t                    bar_req,
    input logic                            bar_credit,
    input logic            [PENDING_W-1:0] bar_queue_count,
    input logic                            illegal_valid,
    input logic                            illegal_ready,
    input zam_direct_rsp_t                 illegal_rsp,
    input logic                            free_valid,
    input zam_entry_t                      free_entry
);

  logic [ZAM_ENTRY_W:0] allocated;

  always_comb begin
    allocated = '0;
    for (int entry = 0; entry < ZAM_ENTRIES; entry++) begin
      allocated = allocated + (ZAM_ENTRY_W + 1)'(!free_q[entry]);
    end
  end

  // READY
  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !req_ready_o);

  a_ready_needs_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_q |-> next_valid_q && (int'(pending_q) < SKID_DEPTH));

  a_ready_bar_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_q |-> int'(bar_outstanding_q) < BAR_DEPTH);

  a_ready_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_valid_q && pending_q == '0 && !accept
          && int'(bar_outstanding_q) + int'(bar_push) < BAR_DEPTH |=> ready_q);

  // ALLOCATION
  a_alloc_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> next_valid_q && free_q[next_entry_q]);

  a_candidate_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_q |-> free_q[next_entry_q]);

  a_release_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid |-> !free_q[free_entry]);

  a_used_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q == allocated);

  a_candidate_while_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_valid_q == (allocated < (ZAM_ENTRY_W + 1)'(ZAM_ENTRIES)));

  // SKID QUEUES
  a_pending_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(pending_q) <= SKID_DEPTH);

  a_one_destination :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      capture_valid_q == (chain_push || bar_push || illegal_push)
      && $onehot0(
      {chain_push, bar_push, illegal_push}
  ));

  a_chain_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_push |-> chain_push_ready);

  a_bar_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bar_push |-> bar_push_ready);

  a_illegal_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) illegal_push |-> illegal_push_ready);

  // BARRIER ARRIVALS
  // A decoded arrival leaves for the barrier engine in the next cycle, which
  // judges it in the cycle after, so every arrival is judged three cycles
  // after the port took it. Outstanding arrivals never exceed the engine's
  // response rows, and a credit pulse always has an arrival to return.
  a_bar_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bar_push |=> bar_valid && bar_ready && bar_req == $past(
      bar_push_req
  ));

  a_bar_queue_shallow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bar_queue_count <= PENDING_W'(1));

  a_bar_outstanding_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(bar_outstanding_q) <= BAR_DEPTH);

  a_bar_credit_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bar_credit |-> bar_outstanding_q != '0);

  // CHAIN HEAD
  a_chain_head_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !chain_head_valid_q |-> !chain_queue_valid);

  zam_line_addr_t line_addr_next_q;

  always_ff @(posedge clk_i) begin
    line_addr_next_q <= chain_line_addr_next;
  end

  a_chain_next_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_valid |-> chain_req.line_addr == line_addr_next_q);

  // DISPATCHED ENTRIES
  a_chain_entry_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_valid |-> !free_q[chain_req.entry]);

  a_bar_entry_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bar_valid |-> !free_q[bar_req.entry]);

  a_illegal_entry_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      illegal_valid |-> !free_q[illegal_rsp.entry] && illegal_rsp.status == ZAM_ST_ILLEGAL);

  // DECODED REQUESTS
  a_chain_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_valid |-> (chain_req.size <= ZAM_SIZE_8)
      || (chain_req.size == ZAM_SIZE_16 && chain_req.op_class == ZAM_CL_CMP));

  a_chain_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_valid |->
      ({chain_req.word[0], chain_req.byte_offset} & ((4'd1 << chain_req.size) - 4'd1)) == '0);

  a_chain_fp_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_valid && chain_req.op_class == ZAM_CL_FP |->
      (chain_req.fp_fmt == ZAM_FP64 && chain_req.size == ZAM_SIZE_8)
      || (chain_req.fp_fmt == ZAM_FP32 && chain_req.size == ZAM_SIZE_4)
      || (chain_req.fp_fmt inside {ZAM_FP16, ZAM_BF16} && chain_req.size == ZAM_SIZE_2));

  a_chain_compare_masked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_valid && chain_req.size != ZAM_SIZE_16 |->
      (chain_req.compare >> (8 << chain_req.size)) == '0);

  // INTERNAL CHANNELS
  zam_handshake_chk #(
      .WIDTH($bits(zam_chain_req_t))
  ) u_chain (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(chain_valid),
      .ready_i(chain_ready),
      .data_i (chain_req)
  );

  zam_handshake_chk #(
      .WIDTH($bits(zam_bar_req_t))
  ) u_bar (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(bar_valid),
      .ready_i(bar_ready),
      .data_i (bar_req)
  );

  zam_handshake_chk #(
      .WIDTH($bits(zam_direct_rsp_t))
  ) u_illegal (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(illegal_valid),
      .ready_i(illegal_ready),
      .data_i (illegal_rsp)
  );

endmodule

bind zam_ingress zam_ingress_chk #(
    .SKID_DEPTH(SKID_DEPTH),
    .BAR_DEPTH (BAR_DEPTH)
) u_zam_ingress_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .req_ready_o         (req_ready_o),
    .ready_q             (ready_q),
    .accept              (accept),
    .free_q              (free_q),
    .next_entry_q        (next_entry_q),
    .next_valid_q        (next_valid_q),
    .used_q              (used_q),
    .pending_q           (pending_q),
    .capture_valid_q     (capture_valid_q),
    .bar_outstanding_q   (bar_outstanding_q),
    .bar_push_req        (bar_req),
    .chain_push          (chain_push),
    .chain_push_ready    (chain_push_ready),
    .bar_push            (bar_push),
    .bar_push_ready      (bar_push_ready),
    .illegal_push        (illegal_push),
    .illegal_push_ready  (illegal_push_ready),
    .chain_valid         (chain.valid),
    .chain_ready         (chain.ready),
    .chain_req           (chain.req),
    .chain_line_addr_next(chain.line_addr_next),
    .chain_head_valid_q  (chain_head_valid_q),
    .chain_queue_valid   (chain_queue_valid),
    .bar_valid           (bar.valid),
    .bar_ready           (bar.ready),
    .bar_req             (bar.req),
    .bar_credit          (bar.credit),
    .bar_queue_count     (u_bar_queue.count_o),
    .illegal_valid       (illegal.valid),
    .illegal_ready       (illegal.ready),
    .illegal_rsp         (illegal.rsp),
    .free_valid          (free.valid),
    .free_entry          (free.entry)
);
