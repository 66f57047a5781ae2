// Fill writes and line readouts on the bank ports the RMW pipeline leaves free.
interface zam_bank_if
  import zam_pkg::*;
();
  // fill words, one per bank, accepted when the write port is free
  logic [ZAM_WORDS-1:0] fill_valid;
  zam_slot_t [ZAM_WORDS-1:0] fill_slot;
  logic [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] fill_data;
  logic [ZAM_WORDS-1:0] fill_ready;

  // readout words, one per bank, accepted when the read port is free
  logic [ZAM_WORDS-1:0] read_valid;
  zam_slot_t [ZAM_WORDS-1:0] read_slot;
  zam_line_addr_t [ZAM_WORDS-1:0] read_line_addr;  // line held before the readout, for error logs
  logic [ZAM_WORDS-1:0] read_ready;

  // corrected readout data, two cycles after the accepted read
  logic [ZAM_WORDS-1:0] data_valid;
  zam_slot_t [ZAM_WORDS-1:0] data_slot;
  logic [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] data;
  logic [ZAM_WORDS-1:0] data_poison;  // uncorrectable error in the word

  // a word of the forced slot waits for a port, asks for issue bubbles
  logic forced_read_wait;
  logic forced_fill_wait;

  modport engine(
      output fill_valid,
      output fill_slot,
      output fill_data,
      input fill_ready,
      output read_valid,
      output read_slot,
      output read_line_addr,
      input read_ready,
      input data_valid,
      input data_slot,
      input data,
      input data_poison,
      output forced_read_wait,
      output forced_fill_wait
  );

  modport line_buffer(
      input fill_valid,
      input fill_slot,
      input fill_data,
      output fill_ready,
      input read_valid,
      input read_slot,
      input read_line_addr,
      output read_ready,
      output data_valid,
      output data_slot,
      output data,
      output data_poison,
      input forced_read_wait,
      input forced_fill_wait
  );
endinterface
