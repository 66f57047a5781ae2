// Channel rules on every top-level port and one response per accepted request.
module zam_top_chk
  import zam_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      req_valid_i,
    input logic                      req_ready_o,
    input logic [     ZAM_TXN_W-1:0] req_txn_id_i,
    input logic [     ZAM_SRC_W-1:0] req_src_id_i,
    input logic [               3:0] req_opcode_i,
    input logic [               3:0] req_func_i,
    input logic [               2:0] req_size_i,
    input logic [               1:0] req_fp_fmt_i,
    input logic [    ZAM_ADDR_W-1:0] req_addr_i,
    input logic [ZAM_REQ_DATA_W-1:0] req_data_i,

    input logic                 rsp_valid_o,
    input logic                 rsp_ready_i,
    input logic [ZAM_TXN_W-1:0] rsp_txn_id_o,
    input logic [ZAM_SRC_W-1:0] rsp_src_id_o,
    input logic [          3:0] rsp_status_o,
    input logic [ZAM_RET_W-1:0] rsp_data_o,

    input logic                       lrq_valid_o,
    input logic                       lrq_ready_i,
    input logic [ZAM_LINE_ADDR_W-1:0] lrq_addr_o,
    input logic [     ZAM_MSHR_W-1:0] lrq_tag_o,

    input logic                  lrd0_valid_i,
    input logic                  lrd0_ready_o,
    input logic [ZAM_MSHR_W-1:0] lrd0_tag_i,
    input logic                  lrd0_beat_i,
    input logic [ZAM_BEAT_W-1:0] lrd0_data_i,
    input logic                  lrd0_poison_i,
    input logic                  lrd1_valid_i,
    input logic                  lrd1_ready_o,
    input logic [ZAM_MSHR_W-1:0] lrd1_tag_i,
    input logic                  lrd1_beat_i,
    input logic [ZAM_BEAT_W-1:0] lrd1_data_i,
    input logic                  lrd1_poison_i,

    input logic                       lwr0_valid_o,
    input logic                       lwr0_ready_i,
    input logic [ZAM_LINE_ADDR_W-1:0] lwr0_addr_o,
    input logic [   ZAM_WB_TAG_W-1:0] lwr0_tag_o,
    input logic                       lwr0_beat_o,
    input logic [     ZAM_BEAT_W-1:0] lwr0_data_o,
    input logic                       lwr0_poison_o,
    input logic                       lwr1_valid_o,
    input logic                       lwr1_ready_i,
    input logic [ZAM_LINE_ADDR_W-1:0] lwr1_addr_o,
    input logic [   ZAM_WB_TAG_W-1:0] lwr1_tag_o,
    input logic                       lwr1_beat_o,
    input logic [     ZAM_BEAT_W-1:0] lwr1_data_o,
    input logic                       lwr1_poison_o,

    input logic                    lwa_valid_i,
    input logic                    lwa_ready_o,
    input logic [ZAM_WB_TAG_W-1:0] lwa_tag_i,

    input logic                       rcq_valid_i,
    input logic                       rcq_ready_o,
    input logic [ZAM_LINE_ADDR_W-1:0] rcq_addr_i,
    input logic                       rcs_valid_o,
    input logic                       rcs_ready_i,
    input logic [ZAM_LINE_ADDR_W-1:0] rcs_addr_o,
    input logic                       rcs_status_o,

    input logic                       evt_valid_o,
    input logic                       evt_ready_i,
    input logic                       evt_type_o,
    input logic [      ZAM_SRC_W-1:0] evt_src_id_o,
    input logic [      ZAM_TXN_W-1:0] evt_txn_id_o,
    input logic [ZAM_LINE_ADDR_W-1:0] evt_addr_o,
    input logic [                1:0] evt_reason_o,
    input logic [  ZAM_BARRIER_W-1:0] evt_barrier_o,
    input logic                       evt_generation_o,

    input logic                      psel_i,
    input logic                      penable_i,
    input logic                      pwrite_i,
    input logic [ZAM_APB_ADDR_W-1:0] paddr_i,
    input logic [ZAM_APB_DATA_W-1:0] pwdata_i,
    input logic [               3:0] pstrb_i,
    input logic                      pready_o,
    input logic                      irq_o,

    input logic ports_open
);

  localparam int unsigned KEY_W = ZAM_SRC_W + ZAM_TXN_W;

  typedef logic [KEY_W-1:0] key_t;

  // Outstanding requests by requester and transaction ID. The home node may
  // reuse an ID only after its response, but the count keeps the check exact
  // even if it does not.
  int unsigned outstanding       [key_t];
  int unsigned outstanding_total;
  key_t        request_key;
  key_t        response_key;
  logic        request_taken;
  logic        response_taken;

  assign request_key = {req_src_id_i, req_txn_id_i};
  assign response_key = {rsp_src_id_o, rsp_txn_id_o};
  assign request_taken = req_valid_i & req_ready_o;
  assign response_taken = rsp_valid_o & rsp_ready_i;

  // RESPONSE BOOKKEEPING
  // A response taken in the cycle of its own request's accept is impossible,
  // so the response is matched before the request is counted.
  /* verilator lint_off BLKSEQ */
  // The table is simulation bookkeeping that is read and updated in order within one edge.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding.delete();
      outstanding_total = 0;
    end else begin
      if (response_taken) begin
        a_response_matches_request :
        assert (outstanding.exists(response_key) && outstanding[response_key] != 0)
        else
          $error(
              "response for src %0d txn %0d without an outstanding request",
              rsp_src_id_o,
              rsp_txn_id_o
          );
        if (outstanding.exists(response_key) && outstanding[response_key] != 0) begin
          outstanding[response_key] = outstanding[response_key] - 1;
          if (outstanding[response_key] == 0) begin
            outstanding.delete(response_key);
          end
          outstanding_total = outstanding_total - 1;
        end
      end
      if (request_taken) begin
        if (outstanding.exists(request_key)) begin
          outstanding[request_key] = outstanding[request_key] + 1;
        end else begin
          outstanding[request_key] = 1;
        end
        outstanding_total = outstanding_total + 1;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  a_entries_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_total <= ZAM_ENTRIES);

  a_ready_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_total == 0 |-> ##2 req_ready_o);

  final begin
    if (outstanding_total != 0 && !$test$plusargs("zam_no_drain_check")) begin
      $error("%0d requests without a response at the end of simulation", outstanding_total);
    end
  end

  // QUIET IN RESET
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |->
      !req_ready_o && !rsp_valid_o && !lrq_valid_o && !lrd0_ready_o && !lrd1_ready_o
      && !lwr0_valid_o && !lwr1_valid_o && !lwa_ready_o && !rcq_ready_o && !rcs_valid_o
      && !evt_valid_o && !pready_o);

  // QUIET UNTIL THE UNITS LEAVE RESET
  a_quiet_while_closed :
  assert property (@(posedge clk_i) !ports_open |->
      !req_ready_o && !rsp_valid_o && !lrq_valid_o && !lrd0_ready_o && !lrd1_ready_o
      && !lwr0_valid_o && !lwr1_valid_o && !lwa_ready_o && !rcq_ready_o && !rcs_valid_o
      && !evt_valid_o && !pready_o && !irq_o);

  logic rst_seen_nq;

  always_ff @(posedge clk_i) begin
    rst_seen_nq <= rst_ni;
  end

  a_closed_after_reset :
  assert property (@(posedge clk_i) rst_ni && !rst_seen_nq |-> !ports_open);

  // HOST PROTOCOL
  // Checked on the ports against rst_ni, because the select that the register
  // block sees is gated with rst_ni and its checker leaves reset a cycle
  // later. A host reset with the unit is idle in the first cycle after it.
  a_apb_enable_with_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);

  a_apb_setup_before_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i);

  a_apb_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> $past(
      rst_ni && psel_i
  ));

  a_apb_access_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> psel_i && penable_i);

  a_apb_access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ));

  // CHANNELS
  zam_handshake_chk #(
      .WIDTH(2 * 4 + 3 + 2 + ZAM_TXN_W + ZAM_SRC_W + ZAM_ADDR_W + ZAM_REQ_DATA_W)
  ) u_req (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(req_valid_i),
      .ready_i(req_ready_o),
      .data_i({
        req_txn_id_i,
        req_src_id_i,
        req_opcode_i,
        req_func_i,
        req_size_i,
        req_fp_fmt_i,
        req_addr_i,
        req_data_i
      })
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_TXN_W + ZAM_SRC_W + 4 + ZAM_RET_W)
  ) u_rsp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rsp_valid_o),
      .ready_i(rsp_ready_i),
      .data_i ({rsp_txn_id_o, rsp_src_id_o, rsp_status_o, rsp_data_o})
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_LINE_ADDR_W + ZAM_MSHR_W)
  ) u_lrq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lrq_valid_o),
      .ready_i(lrq_ready_i),
      .data_i ({lrq_addr_o, lrq_tag_o})
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_MSHR_W + 2 + ZAM_BEAT_W)
  ) u_lrd0 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lrd0_valid_i),
      .ready_i(lrd0_ready_o),
      .data_i ({lrd0_tag_i, lrd0_beat_i, lrd0_data_i, lrd0_poison_i})
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_MSHR_W + 2 + ZAM_BEAT_W)
  ) u_lrd1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lrd1_valid_i),
      .ready_i(lrd1_ready_o),
      .data_i ({lrd1_tag_i, lrd1_beat_i, lrd1_data_i, lrd1_poison_i})
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_LINE_ADDR_W + ZAM_WB_TAG_W + 2 + ZAM_BEAT_W)
  ) u_lwr0 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lwr0_valid_o),
      .ready_i(lwr0_ready_i),
      .data_i ({lwr0_addr_o, lwr0_tag_o, lwr0_beat_o, lwr0_data_o, lwr0_poison_o})
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_LINE_ADDR_W + ZAM_WB_TAG_W + 2 + ZAM_BEAT_W)
  ) u_lwr1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lwr1_valid_o),
      .ready_i(lwr1_ready_i),
      .data_i ({lwr1_addr_o, lwr1_tag_o, lwr1_beat_o, lwr1_data_o, lwr1_poison_o})
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_WB_TAG_W)
  ) u_lwa (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lwa_valid_i),
      .ready_i(lwa_ready_o),
      .data_i (lwa_tag_i)
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_LINE_ADDR_W)
  ) u_rcq (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rcq_valid_i),
      .ready_i(rcq_ready_o),
      .data_i (rcq_addr_i)
  );

  zam_handshake_chk #(
      .WIDTH(ZAM_LINE_ADDR_W + 1)
  ) u_rcs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rcs_valid_o),
      .ready_i(rcs_ready_i),
      .data_i ({rcs_addr_o, rcs_status_o})
  );

  zam_handshake_chk #(
      .WIDTH(1 + ZAM_SRC_W + ZAM_TXN_W + ZAM_LINE_ADDR_W + 2 + ZAM_BARRIER_W + 1)
  ) u_evt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(evt_valid_o),
      .ready_i(evt_ready_i),
      .data_i({
        evt_type_o,
        evt_src_id_o,
        evt_txn_id_o,
        evt_addr_o,
        evt_reason_o,
        evt_barrier_o,
        evt_generation_o
      })
  );

endmodule

bind zam_top zam_top_chk u_zam_top_chk (.*);

// The recall block that the tracker's arbiter reads.
bind zam_top zam_recall_block_chk u_zam_tracker_block_chk (
    .clk_i         (clk_i),
    .rst_ni        (u_tracker.rst_ni),
    .block         (u_tracker.recall_block_q),
    .entry_blocking(u_recall_engine.entry_blocking),
    .entry_slot    (u_recall_engine.slot_q)
);
