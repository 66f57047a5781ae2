// Return value formation for one member, response unit to combiner.
interface zam_split_if
  import zam_pkg::*;
();
  logic       req_valid;
  zam_entry_t req_entry;
  zam_value_t req_old_value;
  logic       req_compare_equal;
  logic       rsp_valid;  // ZAM_SPLIT_LAT cycles after req_valid
  zam_value_t rsp_value;

  modport response(
      output req_valid,
      output req_entry,
      output req_old_value,
      output req_compare_equal,
      input rsp_valid,
      input rsp_value
  );

  modport combiner(
      input req_valid,
      input req_entry,
      input req_old_value,
      input req_compare_equal,
      output rsp_valid,
      output rsp_value
  );
endinterface
