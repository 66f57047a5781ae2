// Pass results from the write stage to the response unit.
interface zam_result_if
  import zam_pkg::*;
();
  logic             valid;
  zam_pass_result_t result;

  modport source(output valid, output result);
  modport sink(input valid, input result);
endinterface
