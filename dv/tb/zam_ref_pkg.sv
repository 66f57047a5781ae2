// DPI imports of the C reference model.
package zam_ref_pkg;

  import "DPI-C" function chandle zam_dpi_new();
  import "DPI-C" function void zam_dpi_free(input chandle model);
  import "DPI-C" function void zam_dpi_reset(input chandle model);
  import "DPI-C" function void zam_dpi_set_merge_enable(
    input chandle model,
    input int enable
  );

  // REQUEST AND RESPONSE
  import "DPI-C" function void zam_dpi_req_accepted(
    input chandle model,
    input longint cycle,
    input int txn,
    input int src,
    input int opcode,
    input int func,
    input int size,
    input int fmt,
    input longint addr,
    input bit [255:0] data
  );
  import "DPI-C" function void zam_dpi_rsp_seen(
    input chandle model,
    input longint cycle,
    input int txn,
    input int src,
    input int status,
    input bit [127:0] data
  );

  // LINE PORT AND RECALL
  import "DPI-C" function void zam_dpi_fill_sent(
    input chandle model,
    input longint cycle,
    input longint line,
    input bit [511:0] data,
    input int poison
  );
  import "DPI-C" function void zam_dpi_wb_seen(
    input chandle model,
    input longint cycle,
    input longint line,
    input bit [511:0] data,
    input int poison
  );
  import "DPI-C" function void zam_dpi_wb_acked(
    input chandle model,
    input longint cycle,
    input longint line
  );
  import "DPI-C" function void zam_dpi_recall_sent(
    input chandle model,
    input longint cycle,
    input longint line
  );
  import "DPI-C" function void zam_dpi_rcs_seen(
    input chandle model,
    input longint cycle,
    input longint line,
    input int status
  );
  import "DPI-C" function void zam_dpi_external_write(
    input chandle model,
    input longint line,
    input bit [511:0] data,
    input int poison
  );

  // EVENTS AND CONTROL
  import "DPI-C" function void zam_dpi_evt_seen(
    input chandle model,
    input longint cycle,
    input int kind,
    input int src,
    input int txn,
    input longint line,
    input int reason,
    input int barrier,
    input int generation
  );
  import "DPI-C" function void zam_dpi_ecc_injected(
    input chandle model,
    input longint cycle,
    input longint line,
    input int word,
    input int bit_index,
    input int double_error
  );
  import "DPI-C" function void zam_dpi_barrier_clear(
    input chandle model,
    input longint cycle,
    input int barrier,
    input int offered
  );

  // ERROR REGISTERS
  import "DPI-C" function void zam_dpi_errlog_clear(
    input chandle model,
    input longint cycle
  );
  import "DPI-C" function void zam_dpi_irq_clear(
    input chandle model,
    input longint cycle,
    input int bits
  );
  import "DPI-C" function void zam_dpi_error_registers(
    input chandle model,
    output int info,
    output int info_mask,
    output longint line,
    output int overflow,
    output int irq,
    output int log_exact,
    output int irq_exact
  );

  // RESULTS
  import "DPI-C" function void zam_dpi_final_check(input chandle model);
  import "DPI-C" function int zam_dpi_errors(input chandle model);
  import "DPI-C" function int zam_dpi_warnings(input chandle model);
  import "DPI-C" function string zam_dpi_next_message(
    input chandle model,
    output int severity
  );

endpackage
