// ============================================================================
// dbk_cov_halo_bind.sv : halo tower collector bound into dbk_top
// ============================================================================

bind dbk_top dbk_cov_halo u_cov_halo (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .rows_valid_i   (u_egamma.rows_valid_i),
    .rows_group_i   (u_egamma.rows_group_i),
    .rows_flush_i   (u_egamma.rows_flush_i),
    .rows_i         (u_egamma.rows_i),
    .eg_threshold_i (u_egamma.active_cfg.seed_threshold),
    .jet_threshold_i(u_jet.threshold_active)
);
