// Write-back staging: victim readouts from the banks and recall lines waiting for a write lane.
module zam_fill_wb_stage
  import zam_pkg::*;
#(
    parameter int unsigned BUFFERS = 8,  // victim lines, one more entry is kept for recalls
    localparam int unsigned ENTRIES = BUFFERS + 1,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // VICTIM READOUT QUEUE
    input  logic                              readout_valid_i,
    output logic                              readout_ready_o,
    input  logic           [ZAM_WB_TAG_W-1:0] readout_tag_i,
    input  zam_slot_t                         readout_slot_i,
    input  logic           [   ZAM_BEATS-1:0] readout_poison_i,
    input  zam_line_addr_t                    readout_addr_i,

    // BANK READS
    output logic           [ZAM_WORDS-1:0]                 read_valid_o,
    output zam_slot_t      [ZAM_WORDS-1:0]                 read_slot_o,
    output zam_line_addr_t [ZAM_WORDS-1:0]                 read_line_addr_o,
    input  logic           [ZAM_WORDS-1:0]                 read_ready_i,
    input  logic           [ZAM_WORDS-1:0][ZAM_WORD_W-1:0] data_i,
    input  logic           [ZAM_WORDS-1:0]                 data_poison_i,

    // RECALL OF A STAGED SLOT
    input  logic      [ZAM_RECALLS-1:0] force_valid_i,
    input  zam_slot_t [ZAM_RECALLS-1:0] force_slot_i,
    output logic                        forced_wait_o,

    // READOUT DONE
    output logic      readout_done_valid_o,
    output zam_slot_t readout_done_slot_o,

    // RECALL LINE
    input  logic                                    recall_valid_i,
    input  logic [ZAM_WB_TAG_W-1:0]                 recall_tag_i,
    input  logic [   ZAM_WORDS-1:0][ZAM_WORD_W-1:0] recall_data_i,
    input  logic [   ZAM_BEATS-1:0]                 recall_poison_i,
    output logic                                    recall_free_o,

    // WRITE LANES
    output logic [     ENTRIES-1:0]                                   send_o,
    output logic [     ENTRIES-1:0][ZAM_WB_TAG_W-1:0]                 entry_tag_o,
    output logic [     ENTRIES-1:0][   ZAM_WORDS-1:0][ZAM_WORD_W-1:0] entry_data_o,
    output logic [     ENTRIES-1:0][   ZAM_BEATS-1:0]                 entry_poison_o,
    input  logic                                                      take_valid_i,
    input  logic [     INDEX_W-1:0]                                   take_index_i,
    input  logic [ZAM_WB_LANES-1:0]                                   release_valid_i,
    input  logic [ZAM_WB_LANES-1:0][     INDEX_W-1:0]                 release_index_i,
    output logic [   ZAM_WORDS-1:0]                                   read_expected_o
);

  localparam int unsigned RECALL = BUFFERS;
  localparam int unsigned BUFFER_W = (BUFFERS > 1) ? $clog2(BUFFERS) : 1;

  // ENTRIES
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] taken_q;  // on a write lane
  logic [BUFFERS-1:0] reported_q;  // readout done was reported
  logic [ENTRIES-1:0][ZAM_WB_TAG_W-1:0] tag_q;
  zam_slot_t [BUFFERS-1:0] slot_q;
  zam_line_addr_t [BUFFERS-1:0] line_addr_q;  // victim line, for error logs
  logic [BUFFERS-1:0][ZAM_WORDS-1:0] read_waiting_q;  // bank read not yet accepted
  logic [BUFFERS-1:0][ZAM_WORDS-1:0] data_waiting_q;  // word not yet returned
  logic [ENTRIES-1:0][ZAM_BEATS-1:0] poison_q;
  logic [ENTRIES-1:0][ZAM_WORDS-1:0][ZAM_WORD_W-1:0] data_q;

  // RETURN PIPE PER BANK
  logic [ZAM_WORDS-1:0] issued_q;
  logic [ZAM_WORDS-1:0][BUFFER_W-1:0] issued_index_q;
  logic [ZAM_WORDS-1:0] returning_q;
  logic [ZAM_WORDS-1:0][BUFFER_W-1:0] returning_index_q;

  logic [BUFFERS-1:0] free;
  logic [BUFFER_W-1:0] alloc_index;
  logic alloc_found;
  logic alloc;
  logic [INDEX_W-1:0] alloc_entry;
  logic [ZAM_WORDS-1:0][BUFFERS-1:0] bank_request;
  logic [ZAM_WORDS-1:0][BUFFERS-1:0] forced_request;
  logic [ZAM_WORDS-1:0][BUFFERS-1:0] age_request;
  logic [BUFFERS-1:0] forced;
  logic [BUFFERS-1:0] forced_q;
  logic [ZAM_WORDS-1:0][BUFFERS-1:0] bank_grant;
  logic [ZAM_WORDS-1:0][BUFFER_W-1:0] bank_index;
  logic [ZAM_WORDS-1:0] bank_read;
  logic [BUFFERS-1:0][ZAM_WORDS-1:0] read_now;
  logic [BUFFERS-1:0] report_request;
  logic [BUFFER_W-1:0] report_index;
  logic report_found;
  logic [ENTRIES-1:0] released;

  // ALLOCATION
  for (genvar index = 0; index < BUFFERS; index++) begin : g_free
    assign free[index] = ~valid_q[index];
  end

  zam_find_first #(
      .N(BUFFERS)
  ) u_free (
      .in_i   (free),
      .index_o(alloc_index),
      .found_o(alloc_found)
  );

  assign readout_ready_o = rst_ni & alloc_found;
  assign alloc = readout_valid_i & readout_ready_o;
  assign alloc_entry = INDEX_W'(alloc_index);

  // FORCED SLOT
  for (genvar index = 0; index < BUFFERS; index++) begin : g_forced
    logic [ZAM_RECALLS-1:0] match;
    for (genvar entry = 0; entry < ZAM_RECALLS; entry++) begin : g_entry
      assign match[entry] = force_valid_i[entry] & (slot_q[index] == force_slot_i[entry]);
    end
    assign forced[index] = valid_q[index] & (read_waiting_q[index] != '0) & (|match);
  end

  assign forced_wait_o = rst_ni & (|forced);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      forced_q <= '0;
    end else begin
      forced_q <= forced;
    end
  end

  // BANK READS
  // The forced slot's victim is read ahead of older readouts from the cycle
  // after the force. The match is registered to keep the recall slot compare
  // off the bank read ports.
  for (genvar bank = 0; bank < ZAM_WORDS; bank++) begin : g_bank
    for (genvar index = 0; index < BUFFERS; index++) begin : g_request
      assign bank_request[bank][index]   = valid_q[index] & read_waiting_q[index][bank];
      assign forced_request[bank][index] = bank_request[bank][index] & forced_q[index];
    end

    assign age_request[bank] = (|forced_request[bank]) ? forced_request[bank] : bank_request[bank];

    assign read_valid_o[bank] = rst_ni & (|bank_request[bank]);
    assign bank_read[bank] = read_valid_o[bank] & read_ready_i[bank];
  end

  // Oldest readout first, so victim lines leave staging in order unless a
  // recall forces one ahead.
  zam_fill_age #(
      .N     (BUFFERS),
      .PORTS (ZAM_WORDS),
      .ALLOCS(1)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc),
      .alloc_index_i(alloc_index),
      .request_i    (age_request),
      .grant_o      (bank_grant),
      .grant_index_o(bank_index)
  );

  // Slot and line address are picked with the one-hot grant, which keeps the
  // index encoder of the age matrix off the path to the bank read ports.
  always_comb begin
    read_slot_o = '0;
    read_line_addr_o = '0;
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      for (int index = 0; index < BUFFERS; index++) begin
        if (bank_grant[bank][index]) begin
          read_slot_o[bank] = read_slot_o[bank] | slot_q[index];
          read_line_addr_o[bank] = read_line_addr_o[bank] | line_addr_q[index];
        end
      end
    end
  end

  always_comb begin
    read_now = '0;
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      for (int index = 0; index < BUFFERS; index++) begin
        if (bank_read[bank] && bank_grant[bank][index]) begin
          read_now[index][bank] = 1'b1;
        end
      end
    end
  end

  // Corrected data comes back two cycles after the accepted read.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issued_q <= '0;
      returning_q <= '0;
    end else begin
      issued_q <= bank_read;
      returning_q <= issued_q;
    end
  end

  always_ff @(posedge clk_i) begin
    issued_index_q <= bank_index;
    returning_index_q <= issued_index_q;
  end

  assign read_expected_o = returning_q;

  // READOUT DONE
  // A slot may take fill words once every bank read of its victim has been
  // accepted, because a later write to the row cannot change what was read.
  for (genvar index = 0; index < BUFFERS; index++) begin : g_report
    assign report_request[index] = valid_q[index] & ~reported_q[index]
        & (read_waiting_q[index] == '0);
  end

  zam_find_first #(
      .N(BUFFERS)
  ) u_report (
      .in_i   (report_request),
      .index_o(report_index),
      .found_o(report_found)
  );

  assign readout_done_valid_o = rst_ni & report_found;
  assign readout_done_slot_o  = slot_q[report_index];

  // RELEASE BY THE LANES
  always_comb begin
    released = '0;
    for (int lane = 0; lane < ZAM_WB_LANES; lane++) begin
      if (release_valid_i[lane]) begin
        released[release_index_i[lane]] = 1'b1;
      end
    end
  end

  // ENTRY CONTROL
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      taken_q <= '0;
      reported_q <= '0;
      read_waiting_q <= '0;
      data_waiting_q <= '0;
    end else begin
      valid_q <= valid_q & ~released;
      if (take_valid_i) begin
        taken_q[take_index_i] <= 1'b1;
      end
      if (report_found) begin
        reported_q[report_index] <= 1'b1;
      end
      for (int index = 0; index < BUFFERS; index++) begin
        read_waiting_q[index] <= read_waiting_q[index] & ~read_now[index];
      end
      for (int bank = 0; bank < ZAM_WORDS; bank++) begin
        if (returning_q[bank]) begin
          data_waiting_q[returning_index_q[bank]][bank] <= 1'b0;
        end
      end
      if (alloc) begin
        valid_q[alloc_entry] <= 1'b1;
        taken_q[alloc_entry] <= 1'b0;
        reported_q[alloc_index] <= 1'b0;
        read_waiting_q[alloc_index] <= '1;
        data_waiting_q[alloc_index] <= '1;
      end
      if (recall_valid_i) begin
        valid_q[RECALL] <= 1'b1;
        taken_q[RECALL] <= 1'b0;
      end
    end
  end

  // ENTRY DATA
  // A double-bit error in a returned word poisons its beat in the write-back.
  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < ZAM_WORDS; bank++) begin
      if (returning_q[bank]) begin
        data_q[returning_index_q[bank]][bank] <= data_i[bank];
        if (data_poison_i[bank]) begin
          poison_q[returning_index_q[bank]][bank/ZAM_WORDS_PER_BEAT] <= 1'b1;
        end
      end
    end
    if (alloc) begin
      tag_q[alloc_index] <= readout_tag_i;
      slot_q[alloc_index] <= readout_slot_i;
      line_addr_q[alloc_index] <= readout_addr_i;
      poison_q[alloc_index] <= readout_poison_i;
    end
    if (recall_valid_i) begin
      tag_q[RECALL] <= recall_tag_i;
      data_q[RECALL] <= recall_data_i;
      poison_q[RECALL] <= recall_poison_i;
    end
  end

  // READY TO SEND
  for (genvar index = 0; index < BUFFERS; index++) begin : g_send
    assign send_o[index] = valid_q[index] & ~taken_q[index] & reported_q[index]
        & (data_waiting_q[index] == '0);
  end

  assign send_o[RECALL] = valid_q[RECALL] & ~taken_q[RECALL];
  assign recall_free_o = ~valid_q[RECALL];
  assign entry_tag_o = tag_q;
  assign entry_data_o = data_q;
  assign entry_poison_o = poison_q;

endmodule
