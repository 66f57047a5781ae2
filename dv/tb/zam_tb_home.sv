class zam_tb_home;
  zam_scoreboard sb;
  zam_tb_rng rng;
  bit [9:0] src_ids[64];

  // KNOBS
  int gap_pct = 0;  // chance of an idle cycle before a new request
  bit keep_log = 1'b1;
  bit fence_on_reset = 1'b0;  // IDs in flight at every reset are never reused

  // OFFER
  zam_tb_op_t queue[$];
  bit offering;
  zam_tb_op_t cur;
  bit [11:0] cur_txn;

  // IN FLIGHT
  bit txn_busy[4096];
  bit txn_fenced[4096];  // in flight at a reset, never reused
  bit asked[bit [41:0]];  // lines addressed since the last reset
  zam_tb_done_t flight[4096];
  int n_flight;
  int n_flight_barrier;  // barrier arrivals among them
  zam_tb_done_t done[$];

  // ECC INJECTION
  // The scoreboard learns of an armed injection right after the acceptance
  // of the op that carries it.
  bit inject_armed;
  bit [41:0] inject_line;
  bit [2:0] inject_word;
  bit [6:0] inject_bit;
  bit inject_double;

  // STATISTICS
  longint accepted;
  longint responded;
  longint first_accept;
  longint last_accept;
  longint last_rsp;
  bit progress;
  bit refused;  // an offer met req_ready_o low in the cycle that ended

  function new(zam_scoreboard sb_h, longint unsigned seed);
    bit used[1024];
    sb  = sb_h;
    rng = new(seed);
    for (int i = 0; i < 64; i++) begin
      bit [9:0] id;
      do id = 10'(rng.next()); while (used[id]);
      used[id]   = 1'b1;
      src_ids[i] = id;
    end
    reset();
    clear_stats();
  endfunction

  function void reset();
    if (fence_on_reset) fence_txns();
    queue.delete();
    offering = 1'b0;
    inject_armed = 1'b0;
    for (int i = 0; i < 4096; i++) txn_busy[i] = 1'b0;
    n_flight = 0;
    n_flight_barrier = 0;
    refused = 1'b0;
    asked.delete();
  endfunction

  // A response or wake for one of these after the reset can then only come
  // from state that the reset should have discarded.
  function void fence_txns();
    for (int t = 0; t < 4096; t++) if (txn_busy[t]) txn_fenced[t] = 1'b1;
    if (offering) txn_fenced[cur_txn] = 1'b1;
  endfunction

  function void clear_stats();
    accepted = 0;
    responded = 0;
    first_accept = -1;
    last_accept = -1;
    last_rsp = -1;
    done.delete();
  endfunction

  function void push(zam_tb_op_t op);
    queue.push_back(op);
  endfunction

  function bit idle();
    return queue.size() == 0 && !offering && n_flight == 0;
  endfunction

  function bit busy();
    return !idle();
  endfunction

  // Handshake of the cycle that ended, then the offer for the next one.
  function void tick(longint cycle, bit req_ready, bit next_in_reset);
    progress = 1'b0;
    refused  = offering && !req_ready;
    if (offering && req_ready) begin
      zam_tb_log::note(cycle, $sformatf(
                       "req txn 0x%03x src 0x%03x opcode %0d func %0d size %0d addr 0x%012x data 0x%064x",
                       cur_txn,
                       cur.src,
                       cur.opcode,
                       cur.func,
                       cur.size,
                       cur.addr,
                       cur.data
                       ));
      sb.req_accepted(cycle, cur_txn, cur.src, cur.opcode, cur.func, cur.size, cur.fmt, cur.addr,
                      cur.data);
      if (inject_armed && cur.addr[47:6] == inject_line) begin
        sb.ecc_injected(cycle, inject_line, inject_word, inject_bit, inject_double);
        inject_armed = 1'b0;
      end
      txn_busy[cur_txn] = 1'b1;
      asked[cur.addr[47:6]] = 1'b1;
      flight[cur_txn].op = cur;
      flight[cur_txn].txn = cur_txn;
      flight[cur_txn].accept_cycle = cycle;
      n_flight++;
      if (cur.opcode == zam_pkg::ZAM_OP_BARRIER) n_flight_barrier++;
      accepted++;
      if (first_accept < 0) first_accept = cycle;
      last_accept = cycle;
      offering = 1'b0;
      progress = 1'b1;
    end
    if (next_in_reset || offering || queue.size() == 0) return;
    if (rng.chance(gap_pct)) return;
    cur = queue.pop_front();
    cur_txn = free_txn();
    offering = 1'b1;
  endfunction

  local function bit [11:0] free_txn();
    int t = int'(rng.below(4096));
    while (txn_busy[t] || txn_fenced[t] || (offering && t == int'(cur_txn))) t = (t + 1) % 4096;
    return 12'(t);
  endfunction

  function void response(longint cycle, bit [11:0] txn, bit [9:0] src, bit [3:0] status,
                         bit [127:0] data);
    zam_tb_log::note(cycle, $sformatf("rsp txn 0x%03x status %0d data 0x%032x", txn, status, data));
    progress = 1'b1;
    responded++;
    last_rsp = cycle;
    if (!txn_busy[txn]) begin
      zam_tb_log::error(cycle, $sformatf("response for txn 0x%03x, which is not in flight", txn));
      return;
    end
    if (src != flight[txn].op.src)
      zam_tb_log::error(cycle, $sformatf(
                        "response for txn 0x%03x carries requester 0x%03x, expected 0x%03x",
                        txn,
                        src,
                        flight[txn].op.src
                        ));
    txn_busy[txn] = 1'b0;
    n_flight--;
    if (flight[txn].op.opcode == zam_pkg::ZAM_OP_BARRIER) n_flight_barrier--;
    if (keep_log) begin
      zam_tb_done_t d = flight[txn];
      d.rsp_cycle = cycle;
      d.status = status;
      d.data = data;
      done.push_back(d);
    end
  endfunction

  function string describe_oldest();
    longint oldest = -1;
    int which = -1;
    for (int t = 0; t < 4096; t++)
    if (txn_busy[t] && (oldest < 0 || flight[t].accept_cycle < oldest)) begin
      oldest = flight[t].accept_cycle;
      which  = t;
    end
    if (which < 0) return $sformatf("%0d requests queued, none in flight", queue.size());
    return $sformatf(
        "%0d in flight, %0d queued; oldest txn 0x%03x opcode %0d addr 0x%012x accepted in cycle %0d",
        n_flight,
        queue.size(),
        which,
        flight[which].op.opcode,
        flight[which].op.addr,
        oldest
    );
  endfunction
endclass
