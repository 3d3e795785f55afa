// ============================================================================
// flu_top_bind.sv
// Binds the test-plan cover points into the front end
// ============================================================================

bind flu_top flu_top_cover u_top_cover (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .rename_valid_i    (rename_valid_o),
  .rename_uop_i      (rename_uop_o),
  .rename_ready_i    (rename_ready_i),
  .resolve_valid_i   (resolve_valid_i),
  .resolve_ready_i   (resolve_ready_o),
  .resolve_i         (resolve_i),
  .redirect_valid_i  (redirect_valid_i),
  .redirect_ready_i  (redirect_ready_o),
  .redirect_i        (redirect_i),
  .walk_req_valid_i  (walk_req_valid_o),
  .walk_req_ready_i  (walk_req_ready_i),
  .walk_resp_valid_i (walk_resp_valid_i),
  .walk_resp_ready_i (walk_resp_ready_o),
  .axi_ar_valid_i    (axi_ar_valid_o),
  .axi_ar_ready_i    (axi_ar_ready_i),
  .axi_ar_addr_i     (axi_ar_addr_o),
  .axi_ar_id_i       (axi_ar_id_o),
  .axi_r_valid_i     (axi_r_valid_i),
  .axi_r_ready_i     (axi_r_ready_o),
  .axi_r_id_i        (axi_r_id_i),
  .axi_r_resp_i      (axi_r_resp_i),
  .axi_r_last_i      (axi_r_last_i),
  .inval_valid_i     (inval_valid_i),
  .inval_ready_i     (inval_ready_o),
  .inval_line_i      (inval_line_i),
  .cfg_valid_i       (cfg_valid_i),
  .cfg_ready_i       (cfg_ready_o),
  .cfg_write_i       (cfg_write_i),
  .cfg_addr_i        (cfg_addr_i),
  .cfg_wdata_i       (cfg_wdata_i),
  .events_i          (events_o),
  .l0_hit_i          (u_bpu.l0_hit),
  .btb_hit_i         (|u_bpu.btb_hit[0]),
  .ras_restore_i     (u_bpu.u_ras.restore_i),
  .ras_restore_ptr_i (u_bpu.u_ras.restore_ptr_i)
);
