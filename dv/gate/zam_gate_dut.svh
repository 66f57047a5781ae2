// Output declarations and the netlist instance, shared by the gate-level benches.
  // OUTPUTS
  logic                       req_ready_o;
  logic                       rsp_valid_o;
  logic [      ZAM_TXN_W-1:0] rsp_txn_id_o;
  logic [      ZAM_SRC_W-1:0] rsp_src_id_o;
  logic [                3:0] rsp_status_o;
  logic [      ZAM_RET_W-1:0] rsp_data_o;
  logic                       lrq_valid_o;
  logic [ZAM_LINE_ADDR_W-1:0] lrq_addr_o;
  logic [     ZAM_MSHR_W-1:0] lrq_tag_o;
  logic                       lrd0_ready_o;
  logic                       lrd1_ready_o;
  logic                       lwr0_valid_o;
  logic [ZAM_LINE_ADDR_W-1:0] lwr0_addr_o;
  logic [   ZAM_WB_TAG_W-1:0] lwr0_tag_o;
  logic                       lwr0_beat_o;
  logic [     ZAM_BEAT_W-1:0] lwr0_data_o;
  logic                       lwr0_poison_o;
  logic                       lwr1_valid_o;
  logic [ZAM_LINE_ADDR_W-1:0] lwr1_addr_o;
  logic [   ZAM_WB_TAG_W-1:0] lwr1_tag_o;
  logic                       lwr1_beat_o;
  logic [     ZAM_BEAT_W-1:0] lwr1_data_o;
  logic                       lwr1_poison_o;
  logic                       lwa_ready_o;
  logic                       rcq_ready_o;
  logic                       rcs_valid_o;
  logic [ZAM_LINE_ADDR_W-1:0] rcs_addr_o;
  logic                       rcs_status_o;
  logic                       evt_valid_o;
  logic                       evt_type_o;
  logic [      ZAM_SRC_W-1:0] evt_src_id_o;
  logic [      ZAM_TXN_W-1:0] evt_txn_id_o;
  logic [ZAM_LINE_ADDR_W-1:0] evt_addr_o;
  logic [                1:0] evt_reason_o;
  logic [  ZAM_BARRIER_W-1:0] evt_barrier_o;
  logic                       evt_generation_o;
  logic [ ZAM_APB_DATA_W-1:0] prdata_o;
  logic                       pready_o;
  logic                       pslverr_o;
  logic                       irq_o;

  zam_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (req_ready_o),
      .req_txn_id_i    (req_txn_id_i),
      .req_src_id_i    (req_src_id_i),
      .req_opcode_i    (req_opcode_i),
      .req_func_i      (req_func_i),
      .req_size_i      (req_size_i),
      .req_fp_fmt_i    (req_fp_fmt_i),
      .req_addr_i      (req_addr_i),
      .req_data_i      (req_data_i),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_ready_i     (rsp_ready_i),
      .rsp_txn_id_o    (rsp_txn_id_o),
      .rsp_src_id_o    (rsp_src_id_o),
      .rsp_status_o    (rsp_status_o),
      .rsp_data_o      (rsp_data_o),
      .lrq_valid_o     (lrq_valid_o),
      .lrq_ready_i     (lrq_ready_i),
      .lrq_addr_o      (lrq_addr_o),
      .lrq_tag_o       (lrq_tag_o),
      .lrd0_valid_i    (lrd0_valid_i),
      .lrd0_ready_o    (lrd0_ready_o),
      .lrd0_tag_i      (lrd0_tag_i),
      .lrd0_beat_i     (lrd0_beat_i),
      .lrd0_data_i     (lrd0_data_i),
      .lrd0_poison_i   (lrd0_poison_i),
      .lrd1_valid_i    (lrd1_valid_i),
      .lrd1_ready_o    (lrd1_ready_o),
      .lrd1_tag_i      (lrd1_tag_i),
      .lrd1_beat_i     (lrd1_beat_i),
      .lrd1_data_i     (lrd1_data_i),
      .lrd1_poison_i   (lrd1_poison_i),
      .lwr0_valid_o    (lwr0_valid_o),
      .lwr0_ready_i    (lwr0_ready_i),
      .lwr0_addr_o     (lwr0_addr_o),
      .lwr0_tag_o      (lwr0_tag_o),
      .lwr0_beat_o     (lwr0_beat_o),
      .lwr0_data_o     (lwr0_data_o),
      .lwr0_poison_o   (lwr0_poison_o),
      .lwr1_valid_o    (lwr1_valid_o),
      .lwr1_ready_i    (lwr1_ready_i),
      .lwr1_addr_o     (lwr1_addr_o),
      .lwr1_tag_o      (lwr1_tag_o),
      .lwr1_beat_o     (lwr1_beat_o),
      .lwr1_data_o     (lwr1_data_o),
      .lwr1_poison_o   (lwr1_poison_o),
      .lwa_valid_i     (lwa_valid_i),
      .lwa_ready_o     (lwa_ready_o),
      .lwa_tag_i       (lwa_tag_i),
      .rcq_valid_i     (rcq_valid_i),
      .rcq_ready_o     (rcq_ready_o),
      .rcq_addr_i      (rcq_addr_i),
      .rcs_valid_o     (rcs_valid_o),
      .rcs_ready_i     (rcs_ready_i),
      .rcs_addr_o      (rcs_addr_o),
      .rcs_status_o    (rcs_status_o),
      .evt_valid_o     (evt_valid_o),
      .evt_ready_i     (evt_ready_i),
      .evt_type_o      (evt_type_o),
      .evt_src_id_o    (evt_src_id_o),
      .evt_txn_id_o    (evt_txn_id_o),
      .evt_addr_o      (evt_addr_o),
      .evt_reason_o    (evt_reason_o),
      .evt_barrier_o   (evt_barrier_o),
      .evt_generation_o(evt_generation_o),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o)
  );
