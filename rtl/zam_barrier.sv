// Barrier engine with arrival counters, generations and release events.
module zam_barrier
  import zam_pkg::*;
#(
    parameter int unsigned RSP_DEPTH = ZAM_BAR_RSP_DEPTH
) (
    input logic      clk_i,
    input logic      rst_ni,
    input zam_ctrl_t ctrl_i,

    zam_bar_if.sink          arrive,
    zam_direct_rsp_if.source response,
    zam_evt_if.source        release_evt,

    input  logic     release_sent_i,  // event port took a release last cycle
    output logic     err_valid_o,
    output zam_err_t err_o,
    output logic     release_o
);

  localparam int unsigned ROWS = ZAM_BARRIERS / 2;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned RAM_W = 64;
  localparam int unsigned HALF_W = RAM_W / 2;

  // Count and target of one barrier, valid only while its has-target flop is
  // set. RAM contents are never reset, so that flop stands for the whole row
  // half.
  typedef struct packed {
    logic [ZAM_BAR_COUNT_W-1:0] target;
    logic [ZAM_BAR_COUNT_W-1:0] count;
  } bar_state_t;

  localparam int unsigned STATE_W = $bits(bar_state_t);
  localparam logic [HALF_W-1:0] HALF_MASK = {{(HALF_W - STATE_W) {1'b0}}, {STATE_W{1'b1}}};

  typedef logic [ZAM_BARRIER_W-1:0] barrier_t;

  // ARRIVAL ACCEPT
  // Arrivals are never held, so each is judged a fixed time after ingress
  // took it. Ingress keeps the response queue from overflowing with the
  // credit returned below.
  logic accept;
  logic rsp_pop;

  assign arrive.ready = rst_ni;
  assign accept = arrive.valid & arrive.ready;

  // STATE RAM
  // Two barriers share a row, and each write touches only its own half.
  /* verilator lint_off UNUSEDSIGNAL */
  // The top bits of each half are spare and never written.
  logic [RAM_W-1:0] ram_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             ram_wr_en;
  logic [ROW_W-1:0] ram_wr_addr;
  logic [RAM_W-1:0] ram_wr_data;
  logic [RAM_W-1:0] ram_wr_mask;

  zam_rf_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(RAM_W)
  ) u_state_ram (
      .clk_i    (clk_i),
      .rd_en_i  (accept),
      .rd_addr_i(arrive.req.barrier[ZAM_BARRIER_W-1:1]),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data),
      .wr_mask_i(ram_wr_mask)
  );

  // UPDATE STAGE REGISTERS
  logic         update_valid_q;
  zam_bar_req_t update_req_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      update_req_q <= arrive.req;
    end
  end

  // PER-BARRIER FLOPS
  logic [ZAM_BARRIERS-1:0] generation_q;
  logic [ZAM_BARRIERS-1:0] has_target_q;
  logic [1:0][ZAM_BARRIERS-1:0] pending_q;  // release owed, by completed generation

  // RELEASES IN FLIGHT
  // A release handed to the event arbiter waits in its port register, yet it
  // must still make arrivals of its generation BUSY until the sent pulse, a
  // cycle after the port takes it. One release sits in the port register and
  // at most one more has its pulse on the way, so two slots are enough.
  localparam int unsigned FLIGHT_DEPTH = 2;

  logic       [FLIGHT_DEPTH-1:0] flight_valid_q;
  logic       [FLIGHT_DEPTH-1:0] flight_live_q;  // not cleared since hand-over
  barrier_t   [FLIGHT_DEPTH-1:0] flight_barrier_q;
  logic       [FLIGHT_DEPTH-1:0] flight_generation_q;
  logic       [FLIGHT_DEPTH-1:0] flight_hit;

  // FORWARDING
  // The RAM returns the old row when it is read in the cycle of a write, so
  // the update written in the previous cycle is kept here and replaces the
  // RAM half for the same barrier.
  logic                          forward_valid_q;
  barrier_t                      forward_barrier_q;
  bar_state_t                    forward_state_q;

  barrier_t                      barrier;
  bar_state_t                    ram_state;
  bar_state_t                    stored;

  assign barrier = update_req_q.barrier;
  assign ram_state = barrier[0] ? ram_rd_data[HALF_W+:STATE_W] : ram_rd_data[0+:STATE_W];
  assign stored = (forward_valid_q && forward_barrier_q == barrier) ? forward_state_q : ram_state;

  // ARRIVAL DECISION
  logic                              current_generation;
  logic                              has_target;
  logic                              generation_error;
  logic                              busy;
  logic                              count_error;
  logic                              counted;
  logic                              complete;
  logic        [ZAM_BAR_COUNT_W-1:0] participants;
  logic        [ZAM_BAR_COUNT_W-1:0] count_before;
  bar_state_t                        next_state;
  zam_status_e                       status;

  assign current_generation = generation_q[barrier];
  assign has_target = has_target_q[barrier];
  assign participants = ZAM_BAR_COUNT_W'(update_req_q.count_minus_one) + ZAM_BAR_COUNT_W'(1);
  assign count_before = has_target ? stored.count : '0;

  assign generation_error = update_req_q.generation != current_generation;
  assign busy = pending_q[update_req_q.generation][barrier] | (|flight_hit);
  assign count_error = has_target && (stored.target != participants);
  assign counted = update_valid_q && !generation_error && !busy && !count_error;
  assign complete = counted && (count_before == ZAM_BAR_COUNT_W'(update_req_q.count_minus_one));

  assign next_state = '{target: participants, count: count_before + ZAM_BAR_COUNT_W'(1)};

  always_comb begin
    if (generation_error) begin
      status = ZAM_ST_BAR_ERR;
    end else if (busy) begin
      status = ZAM_ST_BAR_BUSY;
    end else if (count_error) begin
      status = ZAM_ST_BAR_ERR;
    end else begin
      status = ZAM_ST_OK;
    end
  end

  // STATE WRITE
  // A completing arrival writes nothing, because clearing has-target already
  // empties the barrier.
  assign ram_wr_en   = rst_ni & counted & ~complete;
  assign ram_wr_addr = barrier[ZAM_BARRIER_W-1:1];
  assign ram_wr_data = {2{HALF_W'(next_state)}};
  assign ram_wr_mask = barrier[0] ? {HALF_MASK, {HALF_W{1'b0}}} : {{HALF_W{1'b0}}, HALF_MASK};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= ram_wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_wr_en) begin
      forward_barrier_q <= barrier;
      forward_state_q   <= next_state;
    end
  end

  // RESPONSE QUEUE
  // Ingress counts its arrivals until their rows leave, so a push always
  // finds room. Rows keep only the completion flag and the count.
  typedef struct packed {
    zam_entry_t                 entry;
    zam_status_e                status;
    logic                       complete;
    logic [ZAM_BAR_FIELD_W-1:0] count;
  } rsp_row_t;

  rsp_row_t rsp_row;
  rsp_row_t rsp_head;
  logic     rsp_push_ready;

  always_comb begin
    rsp_row        = '0;
    rsp_row.entry  = update_req_q.entry;
    rsp_row.status = status;
    if (status == ZAM_ST_OK) begin
      rsp_row.complete = complete;
      rsp_row.count    = count_before[ZAM_BAR_FIELD_W-1:0];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The ingress credit tracks occupancy, so the queue count is not needed.
  zam_fifo #(
      .WIDTH($bits(rsp_row_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(update_valid_q),
      .push_ready_o(rsp_push_ready),
      .push_data_i (rsp_row),
      .pop_valid_o (response.valid),
      .pop_ready_i (response.ready),
      .pop_data_o  (rsp_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    response.rsp        = '0;
    response.rsp.entry  = rsp_head.entry;
    response.rsp.status = rsp_head.status;
    response.rsp.data   = ZAM_RET_W'({rsp_head.complete, rsp_head.count});
  end

  assign rsp_pop = response.valid & response.ready;

  // CREDIT RETURN
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      arrive.credit <= 1'b0;
    end else begin
      arrive.credit <= rsp_pop;
    end
  end

  // RELEASE SELECTION
  // The barrier held in the output register and a barrier cleared in this
  // cycle are masked, so neither can be loaded twice or after its clear.
  logic                        out_valid_q;
  barrier_t                    out_barrier_q;
  logic                        out_generation_q;
  logic                        out_cleared;
  logic                        release_taken;
  logic                        out_load;
  logic     [ZAM_BARRIERS-1:0] out_mask;
  logic     [ZAM_BARRIERS-1:0] clear_mask;
  logic     [ZAM_BARRIERS-1:0] release_request;
  barrier_t                    release_index;
  logic     [ZAM_BARRIERS-1:0] older_generation;
  logic                        release_generation;

  assign release_taken = release_evt.valid & release_evt.ready;
  assign out_load = !out_valid_q || release_taken;

  assign out_mask = out_valid_q ? (ZAM_BARRIERS'(1) << out_barrier_q) : '0;
  assign clear_mask = ctrl_i.barrier_clear ? (ZAM_BARRIERS'(1) << ctrl_i.barrier_clear_id) : '0;
  assign release_request = (pending_q[0] | pending_q[1]) & ~out_mask & ~clear_mask;

  // With both bits set the current generation is the older completion.
  assign older_generation = pending_q[1] & (~pending_q[0] | generation_q);

  // RELEASE ARBITER
  // Round robin in two levels of 16, so that no 256-wide priority chain or
  // pointer update sits behind the clear decode. Each group keeps its own
  // pointer, which moves only when its group wins.
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = ZAM_BARRIERS / GROUP_W;
  localparam int unsigned MEMBER_IDX_W = $clog2(GROUP_W);
  localparam int unsigned GROUP_IDX_W = $clog2(GROUPS);

  logic [     GROUPS-1:0][     GROUP_W-1:0] group_request;
  logic [     GROUPS-1:0][     GROUP_W-1:0] member_grant;
  logic [     GROUPS-1:0][MEMBER_IDX_W-1:0] member_index;
  logic [     GROUPS-1:0]                   group_any;
  logic [     GROUPS-1:0]                   group_generation;
  logic [     GROUPS-1:0]                   group_grant;
  logic [GROUP_IDX_W-1:0]                   group_index;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    assign group_request[group] = release_request[GROUP_W*group+:GROUP_W];
    assign group_any[group] = |group_request[group];
    assign group_generation[group] =
        |(member_grant[group] & older_generation[GROUP_W*group+:GROUP_W]);

    zam_rr_arb #(
        .N(GROUP_W)
    ) u_member_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (group_request[group]),
        .advance_i    (out_load & group_grant[group]),
        .grant_o      (member_grant[group]),
        .grant_index_o(member_index[group])
    );
  end

  zam_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (group_any),
      .advance_i    (out_load),
      .grant_o      (group_grant),
      .grant_index_o(group_index)
  );

  assign release_index = {group_index, member_index[group_index]};
  assign release_generation = |(group_grant & group_generation);

  // A clear of the held barrier drops the register in the cycle of the clear
  // and withdraws its offer at once, so no release of a cleared barrier
  // reaches the arbiter.
  assign out_cleared = ctrl_i.barrier_clear && (ctrl_i.barrier_clear_id == out_barrier_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q      <= 1'b0;
      out_barrier_q    <= '0;
      out_generation_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q      <= |release_request;
      out_barrier_q    <= release_index;
      out_generation_q <= release_generation;
    end else if (out_cleared) begin
      out_valid_q <= 1'b0;
    end
  end

  always_comb begin
    release_evt.evt            = '0;
    release_evt.evt.kind       = ZAM_EVT_RELEASE;
    release_evt.evt.barrier    = out_barrier_q;
    release_evt.evt.generation = out_generation_q;
  end

  assign release_evt.valid = rst_ni & out_valid_q & ~out_cleared;

  // IN-FLIGHT QUEUE
  // Entry 0 is the oldest. A clear after the hand-over cannot stop the
  // release, so its entry stays to keep the sent pulses aligned, but it is
  // no longer live.
  logic                        flight_pop;
  logic     [FLIGHT_DEPTH-1:0] flight_kept;  // valid after the pop
  logic     [FLIGHT_DEPTH-1:0] flight_push_slot;
  logic     [FLIGHT_DEPTH-1:0] flight_valid_d;
  logic     [FLIGHT_DEPTH-1:0] flight_live_d;
  barrier_t [FLIGHT_DEPTH-1:0] flight_barrier_d;
  logic     [FLIGHT_DEPTH-1:0] flight_generation_d;

  assign flight_pop = release_sent_i & flight_valid_q[0];

  // The first free slot after the pop takes the hand-over.
  assign flight_kept = flight_pop ? {1'b0, flight_valid_q[FLIGHT_DEPTH-1:1]} : flight_valid_q;
  assign flight_push_slot = ~flight_kept & {flight_kept[FLIGHT_DEPTH-2:0], 1'b1};

  for (genvar slot = 0; slot < FLIGHT_DEPTH; slot++) begin : g_flight_hit
    assign flight_hit[slot] = flight_valid_q[slot] & flight_live_q[slot]
        & (flight_barrier_q[slot] == barrier)
        & (flight_generation_q[slot] == update_req_q.generation);
  end

  always_comb begin
    flight_valid_d      = flight_valid_q;
    flight_live_d       = flight_live_q;
    flight_barrier_d    = flight_barrier_q;
    flight_generation_d = flight_generation_q;

    if (ctrl_i.barrier_clear) begin
      for (int i = 0; i < FLIGHT_DEPTH; i++) begin
        if (flight_barrier_q[i] == ctrl_i.barrier_clear_id) begin
          flight_live_d[i] = 1'b0;
        end
      end
    end

    if (flight_pop) begin
      for (int i = 0; i < FLIGHT_DEPTH - 1; i++) begin
        flight_valid_d[i]      = flight_valid_d[i+1];
        flight_live_d[i]       = flight_live_d[i+1];
        flight_barrier_d[i]    = flight_barrier_d[i+1];
        flight_generation_d[i] = flight_generation_d[i+1];
      end
      flight_valid_d[FLIGHT_DEPTH-1] = 1'b0;
      flight_live_d[FLIGHT_DEPTH-1]  = 1'b0;
    end

    if (release_taken) begin
      for (int i = 0; i < FLIGHT_DEPTH; i++) begin
        if (flight_push_slot[i]) begin
          flight_valid_d[i]      = 1'b1;
          flight_live_d[i]       = 1'b1;
          flight_barrier_d[i]    = out_barrier_q;
          flight_generation_d[i] = out_generation_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flight_valid_q <= '0;
      flight_live_q  <= '0;
    end else begin
      flight_valid_q <= flight_valid_d;
      flight_live_q  <= flight_live_d;
    end
  end

  always_ff @(posedge clk_i) begin
    flight_barrier_q    <= flight_barrier_d;
    flight_generation_q <= flight_generation_d;
  end

  // FLOP UPDATE
  // The arrival in the update stage was accepted before any clear seen in
  // this cycle, so the clear is applied after it.
  logic [ZAM_BARRIERS-1:0]                   generation_d;
  logic [ZAM_BARRIERS-1:0]                   has_target_d;
  logic [             1:0][ZAM_BARRIERS-1:0] pending_d;

  always_comb begin
    generation_d = generation_q;
    has_target_d = has_target_q;
    pending_d    = pending_q;

    if (release_taken) begin
      pending_d[out_generation_q][out_barrier_q] = 1'b0;
    end

    if (counted) begin
      has_target_d[barrier] = !complete;
      if (complete) begin
        generation_d[barrier] = !current_generation;
        pending_d[update_req_q.generation][barrier] = 1'b1;
      end
    end

    if (ctrl_i.barrier_clear) begin
      generation_d[ctrl_i.barrier_clear_id] = 1'b0;
      has_target_d[ctrl_i.barrier_clear_id] = 1'b0;
      pending_d[0][ctrl_i.barrier_clear_id] = 1'b0;
      pending_d[1][ctrl_i.barrier_clear_id] = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      generation_q <= '0;
      has_target_q <= '0;
      pending_q    <= '0;
    end else begin
      generation_q <= generation_d;
      has_target_q <= has_target_d;
      pending_q    <= pending_d;
    end
  end

  // ERROR AND PERFORMANCE PULSES
  logic     err_valid_q;
  zam_err_t err_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      release_o   <= 1'b0;
    end else begin
      err_valid_q <= update_valid_q && (status == ZAM_ST_BAR_ERR);
      release_o   <= release_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_valid_q) begin
      err_q <= '{
          kind: ZAM_ERR_BARRIER,
          line_addr: ZAM_LINE_ADDR_W'(barrier),
          word: '0,
          syndrome: '0
      };
    end
  end

  assign err_valid_o = rst_ni & err_valid_q;
  assign err_o = err_q;

  // UNUSED CONTROL
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the barrier clear fields of the control word belong to this unit,
  // and the queue push is always ready by the ingress credit.
  logic control_unused;
  assign control_unused = ctrl_i.merge_enable ^ ctrl_i.inject_valid ^ ctrl_i.inject_double
      ^ (^ctrl_i.inject_bit) ^ rsp_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
