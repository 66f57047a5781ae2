// Shared widths, encodings and transfer formats of the atomics unit.
package zam_pkg;

  // Some constants document the format for checkers and testbenches only.
  /* verilator lint_off UNUSEDPARAM */

  // PORT WIDTHS
  localparam int unsigned ZAM_TXN_W = 12;
  localparam int unsigned ZAM_SRC_W = 10;
  localparam int unsigned ZAM_ADDR_W = 48;
  localparam int unsigned ZAM_REQ_DATA_W = 256;
  localparam int unsigned ZAM_RET_W = 128;
  localparam int unsigned ZAM_BEAT_W = 256;
  localparam int unsigned ZAM_APB_ADDR_W = 12;
  localparam int unsigned ZAM_APB_DATA_W = 32;

  // LINE GEOMETRY
  localparam int unsigned ZAM_LINE_BYTES = 64;
  localparam int unsigned ZAM_OFFSET_W = 6;
  localparam int unsigned ZAM_LINE_ADDR_W = ZAM_ADDR_W - ZAM_OFFSET_W;
  localparam int unsigned ZAM_WORD_W = 64;
  localparam int unsigned ZAM_WORDS = 8;
  localparam int unsigned ZAM_WORD_IDX_W = 3;
  localparam int unsigned ZAM_BYTE_IDX_W = 3;
  localparam int unsigned ZAM_BEATS = 2;
  localparam int unsigned ZAM_WORDS_PER_BEAT = 4;
  localparam int unsigned ZAM_ECC_W = 72;
  localparam int unsigned ZAM_CHECK_W = 8;

  // LINE BUFFER
  localparam int unsigned ZAM_SETS = 16;
  localparam int unsigned ZAM_WAYS = 8;
  localparam int unsigned ZAM_SLOTS = ZAM_SETS * ZAM_WAYS;
  localparam int unsigned ZAM_SET_W = 4;
  localparam int unsigned ZAM_WAY_W = 3;
  localparam int unsigned ZAM_SLOT_W = ZAM_SET_W + ZAM_WAY_W;
  localparam int unsigned ZAM_TAG_W = ZAM_LINE_ADDR_W - ZAM_SET_W;
  localparam int unsigned ZAM_PLRU_W = ZAM_WAYS - 1;

  // TRACKER AND COMBINER
  localparam int unsigned ZAM_ENTRIES = 64;
  localparam int unsigned ZAM_ENTRY_W = 6;
  localparam int unsigned ZAM_MAX_MEMBERS = 4;
  localparam int unsigned ZAM_MEMBER_W = 2;
  localparam int unsigned ZAM_OPEN_GROUPS = 8;
  localparam int unsigned ZAM_SPLIT_LAT = 2;

  // FILL, WRITE-BACK AND RECALL
  localparam int unsigned ZAM_MSHRS = 32;
  localparam int unsigned ZAM_MSHR_W = 5;
  localparam int unsigned ZAM_WB_ENTRIES = 32;
  localparam int unsigned ZAM_WB_TAG_W = 5;
  localparam int unsigned ZAM_FILL_LANES = 2;
  localparam int unsigned ZAM_WB_LANES = 2;
  localparam int unsigned ZAM_RECALLS = 4;
  localparam int unsigned ZAM_RECALL_W = 2;
  localparam int unsigned ZAM_STARVE_LIMIT = 8;

  // BARRIERS AND WATCHES
  localparam int unsigned ZAM_BARRIERS = 256;
  localparam int unsigned ZAM_BARRIER_W = 8;
  localparam int unsigned ZAM_BAR_COUNT_W = 13;  // 0 to 4096
  localparam int unsigned ZAM_BAR_FIELD_W = 12;  // participants minus one
  localparam int unsigned ZAM_BAR_RSP_DEPTH = 8;  // barrier response rows
  localparam int unsigned ZAM_WATCHES = 128;
  localparam int unsigned ZAM_WATCH_W = 7;

  // RMW PIPELINE DEPTHS
  // Stages counted from the cycle a pass enters the line buffer (bank read).
  localparam int unsigned ZAM_STAGE_READ = 0;
  localparam int unsigned ZAM_STAGE_DECODE = 1;
  localparam int unsigned ZAM_STAGE_EXEC = 2;
  localparam int unsigned ZAM_STAGE_WRITE = 5;
  localparam int unsigned ZAM_FP_LAT = 3;
  localparam int unsigned ZAM_FP_ISSUE_GAP = 3;  // cycles between an FP pass and the next on its line

  // RESET COPIES OF THE LINE BUFFER
  // The bank array has no reset and takes no copy.
  localparam int unsigned ZAM_LB_RESET_OWN = 0;
  localparam int unsigned ZAM_LB_RESET_DIRECTORY = 1;
  localparam int unsigned ZAM_LB_RESET_RMW = 2;
  localparam int unsigned ZAM_LB_RESET_WAKE = 3;
  localparam int unsigned ZAM_LB_RESET_BANK_SCHED = 4;
  localparam int unsigned ZAM_LB_RESETS = 5;
  typedef logic [ZAM_LB_RESETS-1:0] zam_lb_resets_t;

  // RESET COPIES OF THE FILL ENGINE
  localparam int unsigned ZAM_FILL_RESET_OWN = 0;
  localparam int unsigned ZAM_FILL_RESET_VICTIM = 1;
  localparam int unsigned ZAM_FILL_RESET_TABLE = 2;
  localparam int unsigned ZAM_FILL_RESET_MSHR = 3;
  localparam int unsigned ZAM_FILL_RESET_STAGE = 4;
  localparam int unsigned ZAM_FILL_RESET_WB_STAGE = 5;
  localparam int unsigned ZAM_FILL_RESET_LANES = 6;
  localparam int unsigned ZAM_FILL_RESET_POISON = 7;
  localparam int unsigned ZAM_FILL_RESETS = 8;
  typedef logic [ZAM_FILL_RESETS-1:0] zam_fill_resets_t;

  // REQUEST OPCODE
  typedef enum logic [3:0] {
    ZAM_OP_STORE   = 4'd0,  // AtomicStore
    ZAM_OP_LOAD    = 4'd1,  // AtomicLoad
    ZAM_OP_SWAP    = 4'd2,  // AtomicSwap
    ZAM_OP_COMPARE = 4'd3,  // AtomicCompare
    ZAM_OP_WAIT    = 4'd4,
    ZAM_OP_BARRIER = 4'd5
  } zam_opcode_e;

  // ATOMIC FUNCTION (STORE AND LOAD ONLY)
  typedef enum logic [3:0] {
    ZAM_FN_ADD  = 4'd0,
    ZAM_FN_CLR  = 4'd1,
    ZAM_FN_EOR  = 4'd2,
    ZAM_FN_SET  = 4'd3,
    ZAM_FN_SMAX = 4'd4,
    ZAM_FN_SMIN = 4'd5,
    ZAM_FN_UMAX = 4'd6,
    ZAM_FN_UMIN = 4'd7,
    ZAM_FN_FADD = 4'd8,
    ZAM_FN_FMIN = 4'd9,
    ZAM_FN_FMAX = 4'd10
  } zam_func_e;

  // OPERAND SIZE, LOG2 OF BYTES
  typedef enum logic [2:0] {
    ZAM_SIZE_1  = 3'd0,
    ZAM_SIZE_2  = 3'd1,
    ZAM_SIZE_4  = 3'd2,
    ZAM_SIZE_8  = 3'd3,
    ZAM_SIZE_16 = 3'd4
  } zam_size_e;

  typedef enum logic [1:0] {
    ZAM_FP64 = 2'd0,
    ZAM_FP32 = 2'd1,
    ZAM_FP16 = 2'd2,
    ZAM_BF16 = 2'd3
  } zam_fp_fmt_e;

  typedef enum logic [1:0] {
    ZAM_FADD = 2'd0,
    ZAM_FMIN = 2'd1,
    ZAM_FMAX = 2'd2
  } zam_fp_op_e;

  // RESPONSE STATUS
  typedef enum logic [3:0] {
    ZAM_ST_OK        = 4'd0,
    ZAM_ST_ILLEGAL   = 4'd1,
    ZAM_ST_POISON    = 4'd2,
    ZAM_ST_ECC       = 4'd3,
    ZAM_ST_BAR_ERR   = 4'd4,
    ZAM_ST_BAR_BUSY  = 4'd5,
    ZAM_ST_NOT_ARMED = 4'd6
  } zam_status_e;

  // EVENT CHANNEL
  typedef enum logic [0:0] {
    ZAM_EVT_WAKE    = 1'b0,
    ZAM_EVT_RELEASE = 1'b1
  } zam_evt_type_e;

  typedef enum logic [1:0] {
    ZAM_WAKE_WRITE  = 2'd0,
    ZAM_WAKE_RECALL = 2'd1,
    ZAM_WAKE_EVICT  = 2'd2
  } zam_wake_reason_e;

  // RECALL RESPONSE
  typedef enum logic [0:0] {
    ZAM_RCS_NOT_PRESENT  = 1'b0,
    ZAM_RCS_WRITTEN_BACK = 1'b1
  } zam_rcs_status_e;

  // INTERNAL OP CLASS
  // Ops merge only within one class, so each max or min kind is a class of its own.
  typedef enum logic [3:0] {
    ZAM_CL_ADD   = 4'd0,
    ZAM_CL_LOGIC = 4'd1,
    ZAM_CL_SMAX  = 4'd2,
    ZAM_CL_SMIN  = 4'd3,
    ZAM_CL_UMAX  = 4'd4,
    ZAM_CL_UMIN  = 4'd5,
    ZAM_CL_SWAP  = 4'd6,
    ZAM_CL_CMP   = 4'd7,
    ZAM_CL_FP    = 4'd8,
    ZAM_CL_WAIT  = 4'd9
  } zam_class_e;

  // LINE SLOT STATE
  typedef enum logic [2:0] {
    ZAM_SLOT_INVALID   = 3'd0,
    ZAM_SLOT_NEED_FILL = 3'd1,
    ZAM_SLOT_FILLING   = 3'd2,
    ZAM_SLOT_VALID     = 3'd3,
    ZAM_SLOT_DRAINING  = 3'd4
  } zam_slot_state_e;

  // INTERNAL IDENTIFIERS
  typedef logic [ZAM_ENTRY_W-1:0] zam_entry_t;
  typedef logic [ZAM_SLOT_W-1:0] zam_slot_t;
  typedef logic [ZAM_LINE_ADDR_W-1:0] zam_line_addr_t;
  typedef logic [ZAM_TAG_W-1:0] zam_tag_t;
  typedef logic [ZAM_WORD_W-1:0] zam_word_t;
  typedef logic [ZAM_RET_W-1:0] zam_value_t;

  // DECODED CHAIN REQUEST, INGRESS TO TRACKER
  // Operand and compare value are right-aligned as on the request port. For a
  // WAIT the expected value is in compare and the operand carries the
  // requester and transaction IDs for the wake event. For class LOGIC the
  // operand carries the mask in bits 63:0 and the toggle in bits 127:64
  // (CLR v is not v and 0, SET v is not v and v, EOR v is all ones and v).
  typedef struct packed {
    zam_entry_t            entry;
    zam_line_addr_t        line_addr;
    logic [ZAM_WORD_IDX_W-1:0] word;
    logic [ZAM_BYTE_IDX_W-1:0] byte_offset;
    zam_size_e             size;
    zam_class_e            op_class;
    zam_fp_op_e            fp_op;
    zam_fp_fmt_e           fp_fmt;
    logic                  store;  // AtomicStore, answered without data
    zam_value_t            operand;
    zam_value_t            compare;
  } zam_chain_req_t;

  // ENTRY METADATA, INGRESS TO RESPONSE
  typedef struct packed {
    zam_entry_t             entry;
    logic [ZAM_TXN_W-1:0]   txn_id;
    logic [ZAM_SRC_W-1:0]   src_id;
    logic                   no_data;
  } zam_meta_t;

  // ERROR OR DIRECT RESPONSE, ANY UNIT TO RESPONSE
  typedef struct packed {
    zam_entry_t  entry;
    zam_status_e status;
    zam_value_t  data;
  } zam_direct_rsp_t;

  // BARRIER ARRIVAL, INGRESS TO BARRIER ENGINE
  typedef struct packed {
    zam_entry_t                  entry;
    logic [ZAM_BARRIER_W-1:0]    barrier;
    logic [ZAM_BAR_FIELD_W-1:0]  count_minus_one;
    logic                        generation;
  } zam_bar_req_t;

  // GROUP MEMBER LIST
  // The head is the first member. The others follow in arrival order.
  typedef struct packed {
    logic [ZAM_MEMBER_W-1:0]                     count_minus_one;
    logic [ZAM_MAX_MEMBERS-2:0][ZAM_ENTRY_W-1:0] others;
  } zam_members_t;

  // PASS, TRACKER TO LINE BUFFER
  // The combined operand is right-aligned. Class ADD carries the sum, LOGIC
  // carries the mask in bits 63:0 and the toggle in bits 127:64, max and min
  // carry the extreme, SWAP the last swap value, CMP the folded swap value,
  // FP the operand and WAIT the requester and transaction IDs.
  typedef struct packed {
    zam_entry_t                head;
    zam_members_t              members;
    zam_slot_t                 slot;
    logic [ZAM_WORD_IDX_W-1:0] word;
    logic [ZAM_BYTE_IDX_W-1:0] byte_offset;
    zam_size_e                 size;
    zam_class_e                op_class;
    zam_fp_op_e                fp_op;
    zam_fp_fmt_e               fp_fmt;
    zam_value_t                combined;
    zam_value_t                compare;
  } zam_pass_t;

  // PASS RESULT, LINE BUFFER TO RESPONSE
  // The old value is right-aligned. Compare equal is set when the old value
  // equaled the compare value (CMP) or the expected value (WAIT).
  typedef struct packed {
    zam_entry_t   head;
    zam_members_t members;
    zam_status_e  status;
    zam_value_t   old_value;
    logic         compare_equal;
  } zam_pass_result_t;

  // WATCH ARM, LINE BUFFER TO WATCH TABLE
  typedef struct packed {
    zam_entry_t           entry;
    zam_slot_t            slot;
    zam_line_addr_t       line_addr;
    logic [ZAM_SRC_W-1:0] src_id;
    logic [ZAM_TXN_W-1:0] txn_id;
  } zam_watch_arm_t;

  // EVENT
  typedef struct packed {
    zam_evt_type_e            kind;
    logic [ZAM_SRC_W-1:0]     src_id;
    logic [ZAM_TXN_W-1:0]     txn_id;
    zam_line_addr_t           line_addr;
    zam_wake_reason_e         reason;
    logic [ZAM_BARRIER_W-1:0] barrier;
    logic                     generation;
  } zam_event_t;

  // LINE PORT TRANSFERS
  typedef struct packed {
    zam_line_addr_t        line_addr;
    logic [ZAM_MSHR_W-1:0] tag;
  } zam_lrq_t;

  typedef struct packed {
    logic [ZAM_MSHR_W-1:0] tag;
    logic                  beat;
    logic [ZAM_BEAT_W-1:0] data;
    logic                  poison;
  } zam_lrd_t;

  typedef struct packed {
    zam_line_addr_t          line_addr;
    logic [ZAM_WB_TAG_W-1:0] tag;
    logic                    beat;
    logic [ZAM_BEAT_W-1:0]   data;
    logic                    poison;
  } zam_lwr_t;

  // LINE READOUT, LINE BUFFER TO FILL OR RECALL ENGINE
  typedef struct packed {
    zam_slot_t                                slot;
    logic [ZAM_WORDS-1:0][ZAM_WORD_W-1:0]     data;
    logic [ZAM_BEATS-1:0]                     poison;
  } zam_line_t;

  // PERFORMANCE AND ERROR EVENTS, ANY UNIT TO CSR
  typedef struct packed {
    logic ops;
    logic passes;
    logic merged;
    logic fills;
    logic write_backs;
    logic recalls;
    logic wakes;
    logic releases;
    logic set_full_hold;
  } zam_perf_t;

  typedef enum logic [2:0] {
    ZAM_ERR_ECC_DOUBLE = 3'd0,
    ZAM_ERR_POISON     = 3'd1,
    ZAM_ERR_ILLEGAL    = 3'd2,
    ZAM_ERR_BARRIER    = 3'd3,
    ZAM_ERR_ECC_SINGLE = 3'd4,
    ZAM_ERR_WATCH_FULL = 3'd5
  } zam_err_kind_e;

  typedef struct packed {
    zam_err_kind_e           kind;
    zam_line_addr_t          line_addr;
    logic [ZAM_WORD_IDX_W-1:0] word;
    logic [ZAM_CHECK_W-1:0]  syndrome;
  } zam_err_t;

  // CONTROL FROM CSR
  typedef struct packed {
    logic                     merge_enable;
    logic                     inject_valid;   // flip bits on the next line buffer bank write
    logic                     inject_double;
    logic [6:0]               inject_bit;     // 0 to 71
    logic                     barrier_clear;
    logic [ZAM_BARRIER_W-1:0] barrier_clear_id;
  } zam_ctrl_t;

  // HELPERS
  // The set and tag helpers each read one part of the address by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ZAM_SET_W-1:0] zam_set_of(zam_line_addr_t line_addr);
    return line_addr[ZAM_SET_W-1:0];
  endfunction

  function automatic zam_tag_t zam_tag_of(zam_line_addr_t line_addr);
    return line_addr[ZAM_LINE_ADDR_W-1:ZAM_SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Byte mask of an operand of the given size, right-aligned.
  function automatic logic [15:0] zam_size_bytes(zam_size_e size);
    unique case (size)
      ZAM_SIZE_1: return 16'h0001;
      ZAM_SIZE_2: return 16'h0003;
      ZAM_SIZE_4: return 16'h000f;
      ZAM_SIZE_8: return 16'h00ff;
      default:    return 16'hffff;
    endcase
  endfunction

  // Bit mask of an operand of the given size, right-aligned.
  function automatic zam_value_t zam_size_mask(zam_size_e size);
    logic [15:0] bytes;
    zam_value_t mask;
    bytes = zam_size_bytes(size);
    for (int index = 0; index < 16; index++) begin
      mask[8*index+:8] = {8{bytes[index]}};
    end
    return mask;
  endfunction

  // Word sign-extended from an operand of the given size.
  function automatic zam_word_t zam_sign_extend(zam_word_t word, zam_size_e size);
    case (size)
      ZAM_SIZE_1: return {{56{word[7]}}, word[7:0]};
      ZAM_SIZE_2: return {{48{word[15]}}, word[15:0]};
      ZAM_SIZE_4: return {{32{word[31]}}, word[31:0]};
      default:    return word;
    endcase
  endfunction

  // Classes that the combiner merges.
  function automatic logic zam_mergeable(zam_class_e op_class);
    return (op_class != ZAM_CL_FP) && (op_class != ZAM_CL_WAIT);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
