// ============================================================================
// dbk_cov_bind.sv : cover modules bound into dbk_top
// ============================================================================

bind dbk_top dbk_cov_data u_cov_data (
    .clk_i           (clk_i),
    .rst_ni          (core_rst_n),
    .run_state_i     (run_state),
    .decide_i        (u_link_rx.decide),
    .lane_status_i   (u_link_rx.lane_status),
    .lane_state_i    (u_link_rx.lane_state),
    .eg_fire_i       (u_egamma.window_ctl.valid),
    .eg_group_i      (u_egamma.window_ctl.batch + dbk_egamma_pkg::EG_FIRST_GROUP),
    .eg_window_i     (u_egamma.window),
    .eg_threshold_i  (u_egamma.active_cfg.seed_threshold),
    .eg_seed_valid_i (u_egamma.seed_ctl.valid),
    .eg_seed_i       (u_egamma.seeds),
    .eg_valid_i      (eg_valid),
    .eg_batch_i      (eg_batch),
    .jet_frame_i     (u_jet.u_seed.frame_q),
    .jet_pick_valid_i(u_jet.batch_ctl[dbk_jet_pkg::SEED_STAGES-1].valid),
    .jet_seed_i      (u_jet.seeds),
    .jet_cand_valid_i(u_jet.batch_ctl[dbk_jet_pkg::SEED_STAGES].valid),
    .jet_pick_i      (u_jet.picks),
    .rows_done_i     (u_esums.rows_done_q),
    .tower_sat_i     (u_esums.tower_sat_q),
    .et_clamp_i      (u_esums.et_clamp),
    .sums_valid_i    (sums_valid),
    .sums_i          (sums),
    .lb_read_i       (u_readout.lb_read),
    .lb_row_i        (u_readout.job_row_q),
    .lb_left_i       (3'(u_readout.job_left_q)),
    .drop_i          (u_readout.drop),
    .busy_i          (busy_o)
);

bind dbk_top dbk_cov_ctrl u_cov_ctrl (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .run_state_i    (run_state),
    .commit_i       (cfg_commit),
    .xing_start_i   (u_ctrl.u_timing.xing_start),
    .accept_i       (u_ctrl.u_timing.accept),
    .orbit_i        (u_ctrl.u_timing.orbit_q),
    .ecr_i          (u_ctrl.u_timing.ecr_q),
    .pclk_i         (pclk_i),
    .presetn_i      (presetn_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pready_i       (pready_o),
    .pslverr_i      (pslverr_o),
    .core_up_i      (u_ctrl.core_up_apb),
    .in_armed_i     (u_spy.in_armed),
    .out_armed_i    (u_spy.out_armed),
    .playback_i     (u_spy.pb_enable_q),
    .pb_active_i    (pb_active),
    .pb_bcn_valid_i (pb_bcn_valid),
    .in_ring_open_i (u_spy.in_armed && !u_spy.in_triggered),
    .in_trigger_i   (u_spy.in_trigger),
    .in_accept_i    (u_spy.acc_valid_i && u_spy.in_cfg_q.on_accept),
    .in_fail_i      (u_spy.align_last_i && u_spy.in_cfg_q.on_fail && (u_spy.align_fail_i != '0)),
    .in_bcn_i       (u_spy.align_last_i && u_spy.in_cfg_q.on_bcn
                     && (u_spy.align_tag_i.bcn == u_spy.in_cfg_q.bcn)),
    .out_ring_open_i(u_spy.out_armed && !u_spy.out_triggered),
    .out_trigger_i  (u_spy.out_trigger),
    .out_accept_i   (u_spy.acc_valid_i && u_spy.out_cfg_q.on_accept),
    .out_fail_i     (u_spy.out_last && u_spy.out_cfg_q.on_fail && u_spy.out_fail_q),
    .out_bcn_i      (u_spy.out_last && u_spy.out_cfg_q.on_bcn
                     && (u_spy.out_bcn_q == u_spy.out_cfg_q.bcn))
);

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
