typedef class zam_tb_recall;
typedef bit [41:0] zam_tb_lines_t[$];

typedef struct {
  bit         valid;
  bit [41:0]  line;
  bit [511:0] data;
  bit [1:0]   poison;
  bit         scheduled;
  int         lane;
  longint     accepted;
  longint     due0;
  longint     due1;
  bit         beat0_done;
} zam_tb_fill_t;

typedef struct {
  bit [4:0]  tag;
  bit [41:0] line;
  longint    due;
} zam_tb_ack_t;

class zam_tb_llc;
  zam_scoreboard sb;
  zam_tb_recall recall;
  zam_tb_rng rng;
  longint unsigned image_seed;

  // KNOBS
  bit measure = 1'b0;  // fills 40 cycles after acceptance, every ready high
  int lrq_ready_pct = 100;
  int fill_min = 2;  // random mode: cycles from acceptance to beat 0
  int fill_max = 40;
  int beat_gap_max = 3;
  int fill_latency = 0;  // above 0: fixed cycles to beat 1, beat 0 just before it on one lane
  int lwr_ready_pct = 100;
  int ack_delay = 20;
  int ack_jitter = 0;

  // MEMORY IMAGE AND OWNERSHIP
  bit [511:0] mem[bit [41:0]];
  bit [1:0] mem_poison[bit [41:0]];
  bit held[bit [41:0]];
  bit filled[bit [41:0]];
  int wb_open[bit [41:0]];
  bit hold_fill[bit [41:0]];

  // READ REQUESTS
  zam_tb_fill_t fills[32];
  int outstanding;
  int tag_of_line[bit [41:0]];
  bit lrq_ready;
  local bit lrq_stalled;
  local bit [46:0] lrq_payload;
  local longint lrq_offer_start;

  // FILL LANES
  bit [1:0] lrd_valid;
  int lrd_tag[2];
  bit [1:0] lrd_beat;
  local bit [1:0] lane_booked[longint];

  // WRITE LANES
  bit [1:0] lwr_ready;
  local bit [1:0] wb_half;
  local bit [41:0] wb_line[2];
  local bit [4:0] wb_tag[2];
  local bit [255:0] wb_data0[2];
  local bit [1:0] wb_poison0;
  local bit [1:0] lwr_stalled;
  local bit [304:0] lwr_payload[2];
  bit wb_tag_busy[32];

  // ACKNOWLEDGES
  zam_tb_ack_t acks[$];
  bit lwa_valid;
  bit [4:0] lwa_tag;
  local bit [41:0] lwa_line;

  // STATISTICS
  longint rus_accepted;
  longint fills_given;
  longint wbs_seen;
  int wb_count[bit [41:0]];  // write-backs per line
  longint saturated_cycles;
  longint reuse_sum;
  longint reuse_count;
  longint reuse_max;
  local longint tag_accept[32];
  local bit tag_freed_saturated[32];
  bit progress;

  function new(zam_scoreboard sb_h, longint unsigned seed);
    sb = sb_h;
    rng = new(seed ^ 64'h11C);
    image_seed = seed;
    reset();
    clear_stats();
  endfunction

  // The unit's reset discards the lines it holds without write-back, so only
  // the image survives.
  function void reset();
    for (int t = 0; t < 32; t++) begin
      fills[t].valid = 1'b0;
      wb_tag_busy[t] = 1'b0;
      tag_freed_saturated[t] = 1'b0;
    end
    outstanding = 0;
    tag_of_line.delete();
    held.delete();
    wb_open.delete();
    lane_booked.delete();
    acks.delete();
    lrq_ready = 1'b0;
    lrq_stalled = 1'b0;
    lrd_valid = '0;
    lwr_ready = '0;
    wb_half = '0;
    lwr_stalled = '0;
    lwa_valid = 1'b0;
  endfunction

  function void clear_stats();
    rus_accepted = 0;
    fills_given = 0;
    wbs_seen = 0;
    wb_count.delete();
    saturated_cycles = 0;
    reuse_sum = 0;
    reuse_count = 0;
    reuse_max = 0;
  endfunction

  // MEMORY
  function bit [511:0] line_data(bit [41:0] line);
    if (!mem.exists(line)) begin
      bit [511:0] v;
      for (int w = 0; w < 8; w++)
      v[64*w+:64] = zam_tb_rng::mix(image_seed * 64'h100000001B3 ^ 64'({line, 3'(w)}));
      mem[line] = v;
      mem_poison[line] = 2'b00;
    end
    return mem[line];
  endfunction

  function bit [1:0] line_poison(bit [41:0] line);
    void'(line_data(line));
    return mem_poison[line];
  endfunction

  function bit read_pending(bit [41:0] line);
    return tag_of_line.exists(line);
  endfunction

  function bit owned(bit [41:0] line);
    return held.exists(line) || read_pending(line);
  endfunction

  // Another agent writes the line while the unit does not hold it.
  function void external_write(longint cycle, bit [41:0] line, bit [511:0] data, bit [1:0] poison);
    if (owned(line)) begin
      zam_tb_log::error(cycle, $sformatf(
                        "testbench: external write to line 0x%011x while the unit owns it", line));
      return;
    end
    mem[line] = data;
    mem_poison[line] = poison;
    sb.external_write(line, data, poison);
  endfunction

  function void poison_line(longint cycle, bit [41:0] line, bit [1:0] beats);
    external_write(cycle, line, line_data(line), beats);
  endfunction

  function void release_fill(longint cycle, bit [41:0] line);
    hold_fill.delete(line);
    if (tag_of_line.exists(line)) begin
      int t = tag_of_line[line];
      if (!fills[t].scheduled) schedule(t, cycle);
    end
  endfunction

  // READ REQUEST CHANNEL
  function void tick_lrq(longint cycle, const ref zam_tb_out_t o, bit next_in_reset);
    bit [46:0] payload = {o.lrq_addr, o.lrq_tag};
    if (lrq_stalled && (!o.lrq_valid || payload != lrq_payload))
      zam_tb_log::error(cycle, "lrq dropped valid or changed its payload before the handshake");
    if (o.lrq_valid && !lrq_stalled) begin
      lrq_offer_start = cycle;
      if (recall.accepted_before(o.lrq_addr, cycle))
        zam_tb_log::error(
            cycle, $sformatf(
            "ReadUnique for line 0x%011x offered while its recall is unanswered", o.lrq_addr));
    end
    if (o.lrq_valid && lrq_ready) accept_read(cycle, o.lrq_addr, o.lrq_tag);
    lrq_stalled = o.lrq_valid && !lrq_ready;
    lrq_payload = payload;
    if (outstanding == 32) saturated_cycles++;
    lrq_ready = !next_in_reset && (measure || rng.chance(lrq_ready_pct));
  endfunction

  local function void accept_read(longint cycle, bit [41:0] line, bit [4:0] tag);
    zam_tb_log::note(cycle, $sformatf("lrq line 0x%011x tag %0d", line, tag));
    progress = 1'b1;
    if (fills[tag].valid)
      zam_tb_log::error(cycle, $sformatf(
                        "ReadUnique for line 0x%011x reuses tag %0d, whose fill of line 0x%011x is not complete",
                        line,
                        tag,
                        fills[tag].line
                        ));
    if (tag_of_line.exists(line))
      zam_tb_log::error(
          cycle, $sformatf(
          "second ReadUnique for line 0x%011x while tag %0d is outstanding", line, tag_of_line[line]
          ));
    if (wb_open.exists(line))
      zam_tb_log::error(cycle, $sformatf(
                        "ReadUnique for line 0x%011x, which has an unacknowledged write-back", line
                        ));
    if (held.exists(line))
      zam_tb_log::error(cycle, $sformatf(
                        "ReadUnique for line 0x%011x, which the unit already holds", line));
    if (tag_freed_saturated[tag]) begin
      longint gap = cycle - tag_accept[tag];
      reuse_sum += gap;
      reuse_count++;
      if (gap > reuse_max) reuse_max = gap;
      tag_freed_saturated[tag] = 1'b0;
    end
    tag_accept[tag] = cycle;
    rus_accepted++;
    fills[tag].valid = 1'b1;
    fills[tag].line = line;
    fills[tag].data = line_data(line);
    fills[tag].poison = mem_poison[line];
    fills[tag].accepted = cycle;
    fills[tag].beat0_done = 1'b0;
    fills[tag].scheduled = 1'b0;
    tag_of_line[line] = int'(tag);
    outstanding++;
    if (!hold_fill.exists(line)) schedule(int'(tag), cycle);
  endfunction

  local function void schedule(int t, longint base);
    fills[t].scheduled = 1'b1;
    if (measure || fill_latency > 0) begin
      longint d0 = base + (measure ? 39 : longint'(fill_latency) - 1);
      forever begin
        bit [1:0] b0 = lane_booked.exists(d0) ? lane_booked[d0] : 2'b00;
        bit [1:0] b1 = lane_booked.exists(d0 + 1) ? lane_booked[d0+1] : 2'b00;
        bit [1:0] free = ~(b0 | b1);
        if (free != 2'b00) begin
          int lane = free[0] ? 0 : 1;
          lane_booked[d0][lane] = 1'b1;
          lane_booked[d0+1][lane] = 1'b1;
          fills[t].lane = lane;
          fills[t].due0 = d0;
          fills[t].due1 = d0 + 1;
          return;
        end
        d0++;
      end
    end
    fills[t].lane = int'(rng.below(2));
    fills[t].due0 = base + longint'(rng.range(fill_min, fill_max)) - 1;
    fills[t].due1 = fills[t].due0 + 1 + longint'(rng.range(0, beat_gap_max));
  endfunction

  // FILL LANES
  function void tick_fill(longint cycle, const ref zam_tb_out_t o, bit next_in_reset);
    for (int l = 0; l < 2; l++) begin
      if (lrd_valid[l] && o.lrd_ready[l]) begin
        int t = lrd_tag[l];
        progress = 1'b1;
        lrd_valid[l] = 1'b0;
        if (lrd_beat[l] == 1'b0) begin
          fills[t].beat0_done = 1'b1;
        end else begin
          bit [41:0] line = fills[t].line;
          if (outstanding == 32) tag_freed_saturated[t] = 1'b1;
          fills[t].valid = 1'b0;
          tag_of_line.delete(line);
          outstanding--;
          fills_given++;
          held[line]   = 1'b1;
          filled[line] = 1'b1;
          zam_tb_log::note(
              cycle, $sformatf(
              "fill line 0x%011x tag %0d lane %0d poison %b", line, t, l, fills[t].poison));
          sb.fill_sent(cycle, line, fills[t].data, fills[t].poison);
          recall.fill_given(cycle, line);
        end
      end
    end
    lane_booked.delete(cycle);
    if (next_in_reset) begin
      lrd_valid = '0;
      return;
    end
    for (int l = 0; l < 2; l++) begin
      longint best_due = 0;
      int best = -1;
      if (lrd_valid[l]) continue;
      for (int t = 0; t < 32; t++) begin
        longint due;
        if (!fills[t].valid || !fills[t].scheduled || fills[t].lane != l) continue;
        if (l == 1 && lrd_valid[0] && lrd_tag[0] == t) continue;
        due = fills[t].beat0_done ? fills[t].due1 : fills[t].due0;
        if (due > cycle + 1 || recall.offered(fills[t].line)) continue;
        if (best < 0 || due < best_due) begin
          best = t;
          best_due = due;
        end
      end
      if (best >= 0) begin
        lrd_valid[l] = 1'b1;
        lrd_tag[l]   = best;
        lrd_beat[l]  = fills[best].beat0_done;
      end
    end
  endfunction

  // Every pending beat and acknowledge, whatever its due cycle.
  function void offer_pending();
    for (int l = 0; l < 2; l++) begin
      if (lrd_valid[l]) continue;
      for (int t = 0; t < 32; t++) begin
        if (!fills[t].valid || !fills[t].scheduled || fills[t].lane != l) continue;
        if (recall.offered(fills[t].line)) continue;
        lrd_valid[l] = 1'b1;
        lrd_tag[l]   = t;
        lrd_beat[l]  = fills[t].beat0_done;
        break;
      end
    end
    if (!lwa_valid && acks.size() > 0) offer_ack();
  endfunction

  function bit [255:0] lrd_data(int l);
    return fills[lrd_tag[l]].data[256*lrd_beat[l]+:256];
  endfunction

  function bit lrd_poison(int l);
    return fills[lrd_tag[l]].poison[lrd_beat[l]];
  endfunction

  // WRITE LANES
  function void tick_wb(longint cycle, const ref zam_tb_out_t o, bit next_in_reset);
    for (int l = 0; l < 2; l++) begin
      bit [304:0] payload = {
        o.lwr_addr[l], o.lwr_tag[l], o.lwr_beat[l], o.lwr_data[l], o.lwr_poison[l]
      };
      if (lwr_stalled[l] && (!o.lwr_valid[l] || payload != lwr_payload[l]))
        zam_tb_log::error(cycle, $sformatf(
                          "lwr%0d dropped valid or changed its payload before the handshake", l));
      lwr_stalled[l] = o.lwr_valid[l] && !lwr_ready[l];
      lwr_payload[l] = payload;
      if (!(o.lwr_valid[l] && lwr_ready[l])) continue;
      progress = 1'b1;
      if (!wb_half[l]) begin
        if (o.lwr_beat[l] != 1'b0)
          zam_tb_log::error(cycle, $sformatf(
                            "lwr%0d: beat 1 of line 0x%011x without its beat 0", l, o.lwr_addr[l]));
        wb_half[l] = 1'b1;
        wb_line[l] = o.lwr_addr[l];
        wb_tag[l] = o.lwr_tag[l];
        wb_data0[l] = o.lwr_data[l];
        wb_poison0[l] = o.lwr_poison[l];
        continue;
      end
      wb_half[l] = 1'b0;
      if (o.lwr_beat[l] != 1'b1 || o.lwr_addr[l] != wb_line[l] || o.lwr_tag[l] != wb_tag[l]) begin
        zam_tb_log::error(cycle, $sformatf(
                          "lwr%0d: transfer of line 0x%011x tag %0d beat %0d between the beats of line 0x%011x tag %0d",
                          l,
                          o.lwr_addr[l],
                          o.lwr_tag[l],
                          o.lwr_beat[l],
                          wb_line[l],
                          wb_tag[l]
                          ));
        continue;
      end
      write_back(cycle, wb_line[l], wb_tag[l], {o.lwr_data[l], wb_data0[l]}, {
                 o.lwr_poison[l], wb_poison0[l]});
    end
    if (next_in_reset) begin
      lwr_ready = '0;
      return;
    end
    for (int l = 0; l < 2; l++) lwr_ready[l] = measure || rng.chance(lwr_ready_pct);
  endfunction

  local function void write_back(longint cycle, bit [41:0] line, bit [4:0] tag, bit [511:0] data,
                                 bit [1:0] poison);
    zam_tb_ack_t a;
    int pos;
    int delay;
    zam_tb_log::note(cycle, $sformatf("write-back line 0x%011x tag %0d poison %b", line, tag, poison
                     ));
    wbs_seen++;
    wb_count[line] = wb_count.exists(line) ? wb_count[line] + 1 : 1;
    if (wb_tag_busy[tag])
      zam_tb_log::error(
          cycle, $sformatf(
          "write-back of line 0x%011x reuses tag %0d before its acknowledge", line, tag));
    if (!held.exists(line))
      zam_tb_log::error(cycle, $sformatf(
                        "write-back of line 0x%011x, which the unit does not hold", line));
    sb.wb_seen(cycle, line, data, poison);
    recall.wb_given(cycle, line);
    held.delete(line);
    mem[line] = data;
    mem_poison[line] = poison;
    wb_tag_busy[tag] = 1'b1;
    if (wb_open.exists(line)) wb_open[line]++;
    else wb_open[line] = 1;
    a.tag = tag;
    a.line = line;
    delay = measure ? 20 : ack_delay + rng.range(0, ack_jitter);
    a.due = cycle + longint'(delay);
    pos = acks.size();
    while (pos > 0 && acks[pos-1].due > a.due) pos--;
    acks.insert(pos, a);
  endfunction

  // ACKNOWLEDGE CHANNEL
  function void tick_ack(longint cycle, const ref zam_tb_out_t o, bit next_in_reset);
    if (!o.lwa_ready) zam_tb_log::error(cycle, "lwa_ready_o is low while the unit is out of reset");
    if (lwa_valid && o.lwa_ready) begin
      zam_tb_log::note(cycle, $sformatf("ack line 0x%011x tag %0d", lwa_line, lwa_tag));
      progress = 1'b1;
      lwa_valid = 1'b0;
      wb_tag_busy[lwa_tag] = 1'b0;
      sb.wb_acked(cycle, lwa_line);
      if (wb_open.exists(lwa_line)) begin
        wb_open[lwa_line]--;
        if (wb_open[lwa_line] == 0) wb_open.delete(lwa_line);
      end
    end
    if (next_in_reset || lwa_valid) return;
    if (acks.size() > 0 && acks[0].due <= cycle + 1) offer_ack();
  endfunction

  function void offer_ack();
    zam_tb_ack_t a = acks.pop_front();
    lwa_valid = 1'b1;
    lwa_tag   = a.tag;
    lwa_line  = a.line;
  endfunction

  function bit busy();
    return outstanding > 0 || acks.size() > 0 || lwa_valid || wb_half != 2'b00;
  endfunction

  function int writebacks(bit [41:0] line);
    return wb_count.exists(line) ? wb_count[line] : 0;
  endfunction

  function zam_tb_lines_t held_lines();
    zam_tb_lines_t lines;
    foreach (held[l]) lines.push_back(l);
    return lines;
  endfunction
endclass
