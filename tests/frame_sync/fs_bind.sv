// fs_bind.sv: attaches the frame synchronizer's checkers to its units by their ports and
// internal flops; compiled in Verilator builds only.
bind fs_frame_fsm fs_fsm_checker u_fs_fsm_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .restart          (restart),
    .co_valid         (co_valid),
    .fm_cfg_load      (fm_cfg_load),
    .fm_state_q       (fm_state_q),
    .fm_hits_q        (fm_hits_q),
    .fm_misses_q      (fm_misses_q),
    .fm_word_q        (fm_word_q),
    .fm_frame_last_q  (fm_frame_last_q),
    .fm_late_wait_q   (fm_late_wait_q),
    .fm_slip_q        (fm_slip_q),
    .fm_check_frames_q(fm_check_frames_q),
    .fm_flywheel_q    (fm_flywheel_q),
    .fm_sync_len_m1_q (fm_sync_len_m1_q),
    .fm_search_tol_q  (fm_search_tol_q),
    .fm_check_tol_q   (fm_check_tol_q),
    .fm_lock_tol_q    (fm_lock_tol_q),
    .fm_pol_auto_q    (fm_pol_auto_q),
    .fm_pol_fixed_q   (fm_pol_fixed_q),
    .fm_comp_mode_q   (fm_comp_mode_q)
);

bind fs_frame_fsm fs_counter_checker u_fs_counter_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .fm_state          (fm_state),
    .fm_dec            (fm_dec),
    .fm_found          (fm_found),
    .stat_frames_locked(stat_frames_locked),
    .stat_lock_losses  (stat_lock_losses),
    .stat_slips        (stat_slips)
);

bind fs_subframe fs_subframe_checker u_fs_subframe_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .fm_cfg_load   (fm_cfg_load),
    .fm_state      (fm_state),
    .fm_dec        (fm_dec),
    .out_valid     (out_valid),
    .out_word_index(out_word_index),
    .sf_id_mode_q  (sf_id_mode_q),
    .sf_comp_mode_q(sf_comp_mode_q),
    .sf_id_pos_q   (sf_id_pos_q),
    .sf_id_max_q   (sf_id_max_q),
    .sf_index_q    (sf_index_q),
    .sf_lock_q     (sf_lock_q)
);

bind pcm_frame_sync fs_output_checker u_fs_output_checker (
    .clk            (clk),
    .rs_rst_n       (rs_rst_n),
    .restart        (restart),
    .out_valid      (out_valid),
    .out_word       (out_word),
    .out_word_index (out_word_index),
    .out_frame_start(out_frame_start),
    .out_frame_num  (out_frame_num),
    .out_sf_index   (out_sf_index),
    .out_sf_lock    (out_sf_lock),
    .out_sync_found (out_sync_found),
    .out_sync_errors(out_sync_errors),
    .out_inverted   (out_inverted),
    .stat_state     (stat_state),
    .fm_frame_last_q(u_frame_fsm.fm_frame_last_q),
    .fm_check_tol_q (u_frame_fsm.fm_check_tol_q),
    .fm_lock_tol_q  (u_frame_fsm.fm_lock_tol_q),
    .fm_dec         (u_frame_fsm.fm_dec)
);
