// ============================================================================
// dbk_cov_tau_bind.sv : tau cover module bound into dbk_top
// ============================================================================

bind dbk_top dbk_cov_tau u_cov_tau (
    .clk_i       (clk_i),
    .rst_ni      (core_rst_n),
    .commit_i    (cfg_commit),
    .rows_valid_i(u_egamma.rows_valid_i),
    .rows_group_i(u_egamma.rows_group_i),
    .rows_flush_i(u_egamma.rows_flush_i),
    .rows_i      (u_egamma.rows_i),
    .out_valid_i (out_valid_o),
    .out_first_i (out_first_o),
    .out_data_i  (out_data_o),
    .ro_tvalid_i (ro_tvalid_o),
    .ro_tready_i (ro_tready_i),
    .ro_tdata_i  (ro_tdata_o),
    .ro_tlast_i  (ro_tlast_o),
    .pclk_i      (pclk_i),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .paddr_i     (paddr_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .pready_i    (pready_o),
    .pslverr_i   (pslverr_o)
);
