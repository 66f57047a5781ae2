// Request decode, legality checks, entry allocation and dispatch.
module zam_ingress
  import zam_pkg::*;
#(
    parameter  int unsigned SKID_DEPTH  = 4,
    parameter  int unsigned BAR_DEPTH   = ZAM_BAR_RSP_DEPTH,
    localparam int unsigned PENDING_W   = $clog2(SKID_DEPTH + 1),
    localparam int unsigned BAR_COUNT_W = $clog2(BAR_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // HOME-NODE REQUEST
    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  logic [     ZAM_TXN_W-1:0] req_txn_id_i,
    input  logic [     ZAM_SRC_W-1:0] req_src_id_i,
    input  logic [               3:0] req_opcode_i,
    input  logic [               3:0] req_func_i,
    input  logic [               2:0] req_size_i,
    input  logic [               1:0] req_fp_fmt_i,
    input  logic [    ZAM_ADDR_W-1:0] req_addr_i,
    input  logic [ZAM_REQ_DATA_W-1:0] req_data_i,

    // DISPATCH
    zam_chain_if.source      chain,
    zam_bar_if.source        bar,
    zam_direct_rsp_if.source illegal,
    zam_meta_if.source       entry_meta,
    zam_free_if.sink         free,

    // STATUS AND ERRORS
    output logic                     err_valid_o,
    output zam_err_t                 err_o,
    output logic     [ZAM_ENTRY_W:0] entries_used_o
);

  typedef enum logic [1:0] {
    DEST_CHAIN   = 2'd0,
    DEST_BARRIER = 2'd1,
    DEST_ILLEGAL = 2'd2
  } dest_e;

  logic                                accept;
  logic                                ready_q;

  // Decode works on registered inputs, so no request port reaches more
  // than the capture flops.
  logic                                capture_valid_q;
  zam_entry_t                          capture_entry_q;
  logic           [     ZAM_TXN_W-1:0] capture_txn_id_q;
  logic           [     ZAM_SRC_W-1:0] capture_src_id_q;
  logic           [               3:0] capture_opcode_q;
  logic           [               3:0] capture_func_q;
  logic           [               2:0] capture_size_q;
  logic           [               1:0] capture_fp_fmt_q;
  logic           [    ZAM_ADDR_W-1:0] capture_addr_q;
  logic           [ZAM_REQ_DATA_W-1:0] capture_data_q;

  dest_e                               dest;
  logic                                size_legal;
  logic                                aligned;
  zam_class_e                          op_class;
  zam_fp_op_e                          fp_op;
  zam_fp_fmt_e                         fp_fmt;
  logic           [     ZAM_RET_W-1:0] size_mask;
  zam_chain_req_t                      chain_req;
  zam_bar_req_t                        bar_req;

  logic                                chain_push;
  logic                                bar_push;
  logic                                illegal_push;
  /* verilator lint_off UNUSEDSIGNAL */
  // The credit keeps every queue from filling, which the bound checker asserts.
  logic                                chain_push_ready;
  logic                                bar_push_ready;
  logic                                illegal_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                chain_pop;
  logic                                chain_queue_push;
  logic                                chain_queue_ready;
  logic                                chain_queue_valid;
  zam_chain_req_t                      chain_queue_req;
  logic                                chain_head_valid_q;
  zam_chain_req_t                      chain_head_q;
  logic                                chain_head_load;
  logic                                chain_bypass;
  zam_chain_req_t                      chain_head_next;
  logic                                bar_pop;
  logic                                illegal_pop;
  zam_entry_t                          illegal_entry;
  logic           [     PENDING_W-1:0] pending_q;
  logic           [     PENDING_W-1:0] pending_next;
  logic           [   BAR_COUNT_W-1:0] bar_outstanding_q;
  logic           [   BAR_COUNT_W-1:0] bar_outstanding_next;

  logic           [   ZAM_ENTRIES-1:0] free_q;
  logic           [   ZAM_ENTRIES-1:0] candidates;
  zam_entry_t                          next_entry_q;
  logic                                next_valid_q;
  zam_entry_t                          candidate;
  logic                                candidate_found;
  logic                                next_valid_next;
  logic           [     ZAM_ENTRY_W:0] used_q;

  // ACCEPT
  // Ready is registered and gated with the reset, so it is low in reset and
  // high in the first cycle after it.
  assign req_ready_o = rst_ni & ready_q;
  assign accept = req_valid_i & req_ready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      capture_entry_q  <= next_entry_q;
      capture_txn_id_q <= req_txn_id_i;
      capture_src_id_q <= req_src_id_i;
      capture_opcode_q <= req_opcode_i;
      capture_func_q   <= req_func_i;
      capture_size_q   <= req_size_i;
      capture_fp_fmt_q <= req_fp_fmt_i;
      capture_addr_q   <= req_addr_i;
      capture_data_q   <= req_data_i;
    end
  end

  // METADATA
  assign entry_meta.valid = capture_valid_q;
  assign entry_meta.meta = '{
          entry: capture_entry_q,
          txn_id: capture_txn_id_q,
          src_id: capture_src_id_q,
          no_data: capture_opcode_q == ZAM_OP_STORE
      };

  // DECODE
  always_comb begin
    case (capture_size_q)
      3'd0: aligned = 1'b1;
      3'd1: aligned = capture_addr_q[0] == 1'b0;
      3'd2: aligned = capture_addr_q[1:0] == 2'd0;
      3'd3: aligned = capture_addr_q[2:0] == 3'd0;
      3'd4: aligned = capture_addr_q[3:0] == 4'd0;
      default: aligned = 1'b0;
    endcase
  end

  always_comb begin
    op_class   = ZAM_CL_ADD;
    fp_op      = ZAM_FADD;
    fp_fmt     = ZAM_FP64;
    size_legal = 1'b0;
    dest       = DEST_ILLEGAL;

    case (capture_opcode_q)
      ZAM_OP_STORE, ZAM_OP_LOAD: begin
        size_legal = capture_size_q <= 3'd3;
        case (capture_func_q)
          ZAM_FN_ADD:                         op_class = ZAM_CL_ADD;
          ZAM_FN_CLR, ZAM_FN_EOR, ZAM_FN_SET: op_class = ZAM_CL_LOGIC;
          ZAM_FN_SMAX:                        op_class = ZAM_CL_SMAX;
          ZAM_FN_SMIN:                        op_class = ZAM_CL_SMIN;
          ZAM_FN_UMAX:                        op_class = ZAM_CL_UMAX;
          ZAM_FN_UMIN:                        op_class = ZAM_CL_UMIN;
          ZAM_FN_FADD, ZAM_FN_FMIN, ZAM_FN_FMAX: begin
            op_class = ZAM_CL_FP;
            fp_fmt   = zam_fp_fmt_e'(capture_fp_fmt_q);
            case (capture_func_q)
              ZAM_FN_FMIN: fp_op = ZAM_FMIN;
              ZAM_FN_FMAX: fp_op = ZAM_FMAX;
              default:     fp_op = ZAM_FADD;
            endcase
            case (capture_fp_fmt_q)
              ZAM_FP64: size_legal = capture_size_q == ZAM_SIZE_8;
              ZAM_FP32: size_legal = capture_size_q == ZAM_SIZE_4;
              default:  size_legal = capture_size_q == ZAM_SIZE_2;
            endcase
          end
          default:                            size_legal = 1'b0;
        endcase
        dest = (size_legal && aligned) ? DEST_CHAIN : DEST_ILLEGAL;
      end
      ZAM_OP_SWAP: begin
        op_class   = ZAM_CL_SWAP;
        size_legal = capture_size_q <= 3'd3;
        dest       = (size_legal && aligned) ? DEST_CHAIN : DEST_ILLEGAL;
      end
      ZAM_OP_COMPARE: begin
        op_class   = ZAM_CL_CMP;
        size_legal = capture_size_q <= 3'd4;
        dest       = (size_legal && aligned) ? DEST_CHAIN : DEST_ILLEGAL;
      end
      ZAM_OP_WAIT: begin
        op_class   = ZAM_CL_WAIT;
        size_legal = capture_size_q <= 3'd3;
        dest       = (size_legal && aligned) ? DEST_CHAIN : DEST_ILLEGAL;
      end
      ZAM_OP_BARRIER: begin
        size_legal = 1'b1;
        dest       = DEST_BARRIER;
      end
      default: dest = DEST_ILLEGAL;
    endcase
  end

  // CLR, SET and EOR travel as one mask and toggle pair, so they merge as one class.
  function automatic zam_value_t logic_operand(zam_func_e func, zam_word_t value);
    unique case (func)
      ZAM_FN_CLR: return {ZAM_WORD_W'(0), ~value};
      ZAM_FN_SET: return {value, ~value};
      default:    return {value, {ZAM_WORD_W{1'b1}}};
    endcase
  endfunction

  // Bits above the size are ignored on the port, so they are cleared here
  // and every later unit sees operands masked to their size.
  always_comb begin
    logic [15:0] byte_mask;
    byte_mask = zam_size_bytes(zam_size_e'(capture_size_q));
    for (int index = 0; index < 16; index++) begin
      size_mask[8*index+:8] = {8{byte_mask[index]}};
    end
  end

  always_comb begin
    chain_req             = '0;
    chain_req.entry       = capture_entry_q;
    chain_req.line_addr   = capture_addr_q[ZAM_ADDR_W-1:ZAM_OFFSET_W];
    chain_req.word        = capture_addr_q[ZAM_OFFSET_W-1:ZAM_BYTE_IDX_W];
    chain_req.byte_offset = capture_addr_q[ZAM_BYTE_IDX_W-1:0];
    chain_req.size        = zam_size_e'(capture_size_q);
    chain_req.op_class    = op_class;
    chain_req.fp_op       = fp_op;
    chain_req.fp_fmt      = fp_fmt;
    chain_req.store       = capture_opcode_q == ZAM_OP_STORE;
    chain_req.compare     = capture_data_q[ZAM_REQ_DATA_W-1:ZAM_RET_W] & size_mask;
    if (op_class == ZAM_CL_WAIT) begin
      chain_req.operand = ZAM_RET_W'({capture_src_id_q, capture_txn_id_q});
    end else if (op_class == ZAM_CL_LOGIC) begin
      chain_req.operand = logic_operand(zam_func_e'(capture_func_q),
                                        capture_data_q[ZAM_WORD_W-1:0] & size_mask[ZAM_WORD_W-1:0]);
    end else begin
      chain_req.operand = capture_data_q[ZAM_RET_W-1:0] & size_mask;
    end
  end

  assign bar_req = '{
          entry: capture_entry_q,
          barrier: capture_data_q[7:0],
          count_minus_one: capture_data_q[19:8],
          generation: capture_data_q[20]
      };

  // DISPATCH QUEUES
  // Each destination has its own queue so that a tracker hold never delays a
  // barrier arrival. The credit below keeps every queue from filling, so a
  // decoded request is always pushed in the cycle after its accept.
  assign chain_push = capture_valid_q && (dest == DEST_CHAIN);
  assign bar_push = capture_valid_q && (dest == DEST_BARRIER);
  assign illegal_push = capture_valid_q && (dest == DEST_ILLEGAL);

  /* verilator lint_off PINCONNECTEMPTY */
  // Queue counts are unused because the skid credit tracks occupancy.
  zam_fifo #(
      .WIDTH($bits(zam_chain_req_t)),
      .DEPTH(SKID_DEPTH - 1)
  ) u_chain_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(chain_queue_push),
      .push_ready_o(chain_queue_ready),
      .push_data_i (chain_req),
      .pop_valid_o (chain_queue_valid),
      .pop_ready_i (chain_head_load),
      .pop_data_o  (chain_queue_req),
      .count_o     ()
  );

  zam_fifo #(
      .WIDTH($bits(zam_bar_req_t)),
      .DEPTH(SKID_DEPTH)
  ) u_bar_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(bar_push),
      .push_ready_o(bar_push_ready),
      .push_data_i (bar_req),
      .pop_valid_o (bar.valid),
      .pop_ready_i (bar.ready),
      .pop_data_o  (bar.req),
      .count_o     ()
  );

  zam_fifo #(
      .WIDTH(ZAM_ENTRY_W),
      .DEPTH(SKID_DEPTH)
  ) u_illegal_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(illegal_push),
      .push_ready_o(illegal_push_ready),
      .push_data_i (capture_entry_q),
      .pop_valid_o (illegal.valid),
      .pop_ready_i (illegal.ready),
      .pop_data_o  (illegal_entry),
      .count_o     ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign illegal.rsp      = '{entry: illegal_entry, status: ZAM_ST_ILLEGAL, data: '0};

  assign chain_pop        = chain.valid & chain.ready;
  assign bar_pop          = bar.valid & bar.ready;
  assign illegal_pop      = illegal.valid & illegal.ready;

  // CHAIN HEAD
  // The head of the chain queue is a register after the FIFO, so its address
  // of the next cycle is known in this one and the directory can register a
  // copy for the lookup. A push goes straight to the head when the FIFO is
  // empty, which keeps one cycle from push to head and SKID_DEPTH in all.
  assign chain_head_load  = !chain_head_valid_q || chain_pop;
  assign chain_bypass     = chain_head_load && !chain_queue_valid;
  assign chain_queue_push = chain_push && !chain_bypass;
  assign chain_push_ready = chain_bypass || chain_queue_ready;
  assign chain_head_next  = chain_queue_valid ? chain_queue_req : chain_req;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      chain_head_valid_q <= 1'b0;
    end else if (chain_head_load) begin
      chain_head_valid_q <= chain_queue_valid || chain_push;
    end
  end

  // The directory keeps its own copy of the head address, which Yosys would
  // merge with this register.
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (chain_head_load) begin
      chain_head_q <= chain_head_next;
    end
  end

  assign chain.valid = rst_ni & chain_head_valid_q;
  assign chain.req = chain_head_q;
  assign chain.line_addr_next = chain_head_load ? chain_head_next.line_addr : chain_head_q.line_addr;

  // SKID CREDIT
  // Pending counts the captured request and everything queued. A request
  // accepted in the next cycle reaches a queue one cycle after that, and in
  // the worst case every pending request sits in that same queue. Ready
  // ignores the pops of this cycle, so no downstream ready reaches it.
  always_comb begin
    pending_next = pending_q + PENDING_W'(accept) - PENDING_W'(chain_pop) - PENDING_W'(bar_pop)
        - PENDING_W'(illegal_pop);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_next;
    end
  end

  // BARRIER CREDIT
  // The barrier engine never holds an arrival, so its response queue is
  // guarded here. Outstanding counts the decoded arrivals whose response row
  // has not left, and the engine returns each row with a credit pulse a
  // cycle after it leaves. The request accepted in this cycle and the one
  // accepted in the next can both be arrivals, as for the skid credit.
  always_comb begin
    bar_outstanding_next = bar_outstanding_q + BAR_COUNT_W'(bar_push) - BAR_COUNT_W'(bar.credit);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bar_outstanding_q <= '0;
    end else begin
      bar_outstanding_q <= bar_outstanding_next;
    end
  end

  // ENTRY ALLOCATION
  // The next entry is chosen a cycle ahead from the free entries other than
  // the current choice, so the find-first never sits behind the accept.
  always_comb begin
    candidates = free_q;
    if (next_valid_q) begin
      candidates[next_entry_q] = 1'b0;
    end
    if (free.valid) begin
      candidates[free.entry] = 1'b1;
    end
  end

  zam_find_first #(
      .N(ZAM_ENTRIES)
  ) u_next_free (
      .in_i   (candidates),
      .index_o(candidate),
      .found_o(candidate_found)
  );

  assign next_valid_next = (accept || !next_valid_q) ? candidate_found : next_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_q       <= '1;
      next_entry_q <= '0;
      next_valid_q <= 1'b1;
      used_q       <= '0;
      ready_q      <= 1'b1;
    end else begin
      if (accept) begin
        free_q[next_entry_q] <= 1'b0;
      end
      if (free.valid) begin
        free_q[free.entry] <= 1'b1;
      end
      if (accept || !next_valid_q) begin
        next_entry_q <= candidate;
        next_valid_q <= candidate_found;
      end
      used_q <= used_q + (ZAM_ENTRY_W + 1)'(accept) - (ZAM_ENTRY_W + 1)'(free.valid);
      ready_q <= next_valid_next && (int'(pending_q) + int'(accept) < SKID_DEPTH)
          && (int'(bar_outstanding_next) + int'(accept) < BAR_DEPTH);
    end
  end

  assign entries_used_o = used_q;

  // ERROR REPORT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
    end else begin
      err_valid_o <= illegal_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (illegal_push) begin
      err_o <= '{
          kind: ZAM_ERR_ILLEGAL,
          line_addr: capture_addr_q[ZAM_ADDR_W-1:ZAM_OFFSET_W],
          word: capture_addr_q[ZAM_OFFSET_W-1:ZAM_BYTE_IDX_W],
          syndrome: '0
      };
    end
  end

endmodule
