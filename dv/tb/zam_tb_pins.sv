typedef struct {
  bit              req_ready;
  bit              rsp_valid;
  bit [11:0]       rsp_txn;
  bit [9:0]        rsp_src;
  bit [3:0]        rsp_status;
  bit [127:0]      rsp_data;
  bit              lrq_valid;
  bit [41:0]       lrq_addr;
  bit [4:0]        lrq_tag;
  bit [1:0]        lrd_ready;
  bit [1:0]        lwr_valid;
  bit [1:0][41:0]  lwr_addr;
  bit [1:0][4:0]   lwr_tag;
  bit [1:0]        lwr_beat;
  bit [1:0][255:0] lwr_data;
  bit [1:0]        lwr_poison;
  bit              lwa_ready;
  bit              rcq_ready;
  bit              rcs_valid;
  bit [41:0]       rcs_addr;
  bit              rcs_status;
  bit              evt_valid;
  bit              evt_type;
  bit [9:0]        evt_src;
  bit [11:0]       evt_txn;
  bit [41:0]       evt_addr;
  bit [1:0]        evt_reason;
  bit [7:0]        evt_barrier;
  bit              evt_generation;
  bit [31:0]       prdata;
  bit              pready;
  bit              pslverr;
  bit              irq;
} zam_tb_out_t;

typedef struct {
  bit              rst_n;
  bit              req_valid;
  bit [11:0]       req_txn;
  bit [9:0]        req_src;
  bit [3:0]        req_opcode;
  bit [3:0]        req_func;
  bit [2:0]        req_size;
  bit [1:0]        req_fmt;
  bit [47:0]       req_addr;
  bit [255:0]      req_data;
  bit              rsp_ready;
  bit              lrq_ready;
  bit [1:0]        lrd_valid;
  bit [1:0][4:0]   lrd_tag;
  bit [1:0]        lrd_beat;
  bit [1:0][255:0] lrd_data;
  bit [1:0]        lrd_poison;
  bit [1:0]        lwr_ready;
  bit              lwa_valid;
  bit [4:0]        lwa_tag;
  bit              rcq_valid;
  bit [41:0]       rcq_addr;
  bit              rcs_ready;
  bit              evt_ready;
  bit              psel;
  bit              penable;
  bit              pwrite;
  bit [11:0]       paddr;
  bit [31:0]       pwdata;
  bit [3:0]        pstrb;
} zam_tb_in_t;

// Request as the home node offers it.
typedef struct {
  bit [9:0]   src;
  bit [3:0]   opcode;
  bit [3:0]   func;
  bit [2:0]   size;
  bit [1:0]   fmt;
  bit [47:0]  addr;
  bit [255:0] data;
  int         label;
} zam_tb_op_t;

// Request with its outcome.
typedef struct {
  zam_tb_op_t op;
  bit [11:0]  txn;
  longint     accept_cycle;
  longint     rsp_cycle;
  bit [3:0]   status;
  bit [127:0] data;
} zam_tb_done_t;

typedef struct {
  longint    cycle;
  bit        type_;
  bit [9:0]  src;
  bit [11:0] txn;
  bit [41:0] line;
  bit [1:0]  reason;
  bit [7:0]  barrier;
  bit        generation;
} zam_tb_evt_t;

// Errors found by the testbench itself, next to the scoreboard's.
class zam_tb_log;
  static int errors = 0;
  static string first_error = "";
  static bit trace = 1'b0;

  static function void note(longint cycle, string text);
    if (trace) $display("trace %0d: %s", cycle, text);
  endfunction

  static function void error(longint cycle, string text);
    if (errors == 0) first_error = text;
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction
endclass
