class zam_tb_rsp_sink;
  zam_scoreboard sb;
  zam_tb_home home;
  zam_tb_rng rng;

  // KNOBS
  int ready_pct = 100;
  int hold_after = 0;  // cycles of low ready after every response
  int corrupt_at = -1;  // flips a data bit of that response, to show the checks bite
  int seen;

  bit ready;
  local int hold_left;
  local bit stalled;
  local bit [153:0] stalled_payload;

  function new(zam_scoreboard sb_h, zam_tb_home home_h, longint unsigned seed);
    sb   = sb_h;
    home = home_h;
    rng  = new(seed);
    reset();
  endfunction

  function void reset();
    ready = 1'b0;
    hold_left = 0;
    stalled = 1'b0;
  endfunction

  function void tick(longint cycle, const ref zam_tb_out_t o, bit next_in_reset);
    bit [153:0] payload = {o.rsp_txn, o.rsp_src, o.rsp_status, o.rsp_data};
    if (stalled && (!o.rsp_valid || payload != stalled_payload))
      zam_tb_log::error(
          cycle, "response channel dropped valid or changed its payload before the handshake");
    if (o.rsp_valid && ready) begin
      bit [127:0] data = o.rsp_data;
      if (seen++ == corrupt_at) data[0] = !data[0];
      sb.rsp_seen(cycle, o.rsp_txn, o.rsp_src, o.rsp_status, data);
      home.response(cycle, o.rsp_txn, o.rsp_src, o.rsp_status, data);
      hold_left = hold_after;
    end
    stalled = o.rsp_valid && !ready;
    stalled_payload = payload;
    if (next_in_reset) begin
      reset();
      return;
    end
    if (hold_left > 0) begin
      ready = 1'b0;
      hold_left--;
    end else begin
      ready = rng.chance(ready_pct);
    end
  endfunction
endclass

class zam_tb_evt_monitor;
  zam_scoreboard sb;
  zam_tb_rng rng;

  int ready_pct = 100;
  bit ready;
  bit progress;
  zam_tb_evt_t events[$];
  zam_tb_evt_t offer;  // event offered in the cycle that ended
  bit offered;
  local bit stalled;
  local bit [75:0] stalled_payload;

  function new(zam_scoreboard sb_h, longint unsigned seed);
    sb  = sb_h;
    rng = new(seed);
    reset();
  endfunction

  function void reset();
    ready   = 1'b0;
    stalled = 1'b0;
  endfunction

  function void tick(longint cycle, const ref zam_tb_out_t o, bit next_in_reset);
    bit [75:0] payload = {
      o.evt_type, o.evt_src, o.evt_txn, o.evt_addr, o.evt_reason, o.evt_barrier, o.evt_generation
    };
    if (stalled && (!o.evt_valid || payload != stalled_payload))
      zam_tb_log::error(cycle,
                        "event channel dropped valid or changed its payload before the handshake");
    progress = o.evt_valid && ready;
    offered = o.evt_valid;
    offer.cycle = cycle;
    offer.type_ = o.evt_type;
    offer.src = o.evt_src;
    offer.txn = o.evt_txn;
    offer.line = o.evt_addr;
    offer.reason = o.evt_reason;
    offer.barrier = o.evt_barrier;
    offer.generation = o.evt_generation;
    if (o.evt_valid && ready) begin
      zam_tb_evt_t e = offer;
      events.push_back(e);
      zam_tb_log::note(cycle, $sformatf(
                       "event type %0d src 0x%03x txn 0x%03x line 0x%011x reason %0d barrier %0d generation %0d",
                       e.type_,
                       e.src,
                       e.txn,
                       e.line,
                       e.reason,
                       e.barrier,
                       e.generation
                       ));
      sb.evt_seen(cycle, o.evt_type, o.evt_src, o.evt_txn, o.evt_addr, o.evt_reason, o.evt_barrier,
                  o.evt_generation);
    end
    stalled = o.evt_valid && !ready;
    stalled_payload = payload;
    if (next_in_reset) begin
      reset();
      return;
    end
    ready = rng.chance(ready_pct);
  endfunction
endclass
