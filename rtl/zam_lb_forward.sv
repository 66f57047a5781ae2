// Same-word forwarding for the RMW pipeline, chosen at decode and closed at execute.
module zam_lb_forward
  import zam_pkg::*;
#(
    localparam int unsigned OLDER = ZAM_STAGE_WRITE,     // stages 2 to 6 seen from decode
    localparam int unsigned VALUES = ZAM_STAGE_WRITE - 1  // stages 3 to 6
) (
    // READER AT DECODE
    input zam_slot_t                      reader_slot_i,
    input logic      [ZAM_WORD_IDX_W-1:0] reader_word_i,
    input logic                           reader_pair_i,

    // OLDER PASSES, INDEX 0 IS STAGE 2
    input logic [OLDER-1:0] older_valid_i,
    input zam_slot_t [OLDER-1:0] older_slot_i,
    input logic [OLDER-1:0][ZAM_WORD_IDX_W-1:0] older_word_i,
    input logic [OLDER-1:0] older_pair_i,
    input logic fp_pending_i,  // stage 4 pass is FP
    input logic [VALUES-1:0][1:0][ZAM_WORD_W-1:0] older_value_i,  // index 0 is stage 3
    input logic [1:0][ZAM_WORD_W-1:0] bank_i,

    // CHOICE REGISTERED INTO EXECUTE
    output logic [1:0] near_low_o,  // the stage 2 pass supplies its low word
    output logic [1:0] near_high_o,  // the stage 2 pass supplies its high word
    output logic [1:0] fp_o,  // the FP result at the write stage supplies the word
    output logic [1:0] base_sel_o,  // neither of the above
    output logic [1:0][ZAM_WORD_W-1:0] base_o,
    output logic [1:0] bank_used_o,

    // SELECTION AT EXECUTE, OTHER THAN THE STAGE 3 RESULT
    input logic [1:0] fp_i,
    input logic [1:0] base_sel_i,
    input logic [1:0][ZAM_WORD_W-1:0] base_i,
    input logic [ZAM_WORD_W-1:0] fp_word_i,  // FP word at the write stage
    output logic [1:0][ZAM_WORD_W-1:0] far_o
);

  // MATCH
  // A pair pass covers words 2k and 2k+1, so its high word is its word with
  // bit 0 set.
  logic [1:0][OLDER-1:0] hit_low;
  logic [1:0][OLDER-1:0] hit_high;
  logic [1:0][OLDER-1:0] hit;

  for (genvar half = 0; half < 2; half++) begin : g_half
    logic [ZAM_WORD_IDX_W-1:0] word;
    assign word = (half == 0) ? reader_word_i : (reader_word_i | 3'd1);

    for (genvar older = 0; older < OLDER; older++) begin : g_older
      logic same_slot;
      assign same_slot = older_valid_i[older] && older_slot_i[older] == reader_slot_i
                         && (half == 0 || reader_pair_i);
      assign hit_low[half][older] = same_slot && older_word_i[older] == word;
      assign hit_high[half][older] = same_slot && older_pair_i[older]
                                     && (older_word_i[older] | 3'd1) == word;
      assign hit[half][older] = hit_low[half][older] | hit_high[half][older];
    end

    // YOUNGEST OLDER WINS
    // Stage 2 closes the loop at execute. The FP result of a stage 4 pass only
    // appears at the write stage, one cycle later, so it is selected there too.
    assign near_low_o[half] = hit_low[half][0];
    assign near_high_o[half] = hit_high[half][0];
    assign fp_o[half] = !hit[half][0] && !hit[half][1] && hit[half][2] && fp_pending_i;
    assign base_sel_o[half] = !hit[half][0] && !fp_o[half];
    assign bank_used_o[half] = ~|hit[half];

    always_comb begin
      base_o[half] = bank_i[half];
      for (int older = OLDER - 1; older >= 1; older--) begin
        if (hit[half][older]) begin
          base_o[half] = older_value_i[older-1][hit_high[half][older]];
        end
      end
    end

    // EXECUTE INPUT
    // The stage 3 result is not selected here. The ALU takes it directly and
    // selects after the add, so that it stays out of the forwarding loop.
    assign far_o[half] = ({ZAM_WORD_W{fp_i[half]}} & fp_word_i)
                       | ({ZAM_WORD_W{base_sel_i[half]}} & base_i[half]);
  end

endmodule
