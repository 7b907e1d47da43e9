// bs_bind.sv: attaches the bit synchronizer's checkers to its top level by its ports and the nets
// between its units; compiled in Verilator builds only.
bind pcm_bit_sync bs_port_checker u_bs_port_checker (
    .clk             (clk),
    .rs_rst_n        (rs_rst_n),
    .out_strobe      (out_strobe),
    .out_bit         (out_bit),
    .out_clk         (out_clk),
    .out_data        (out_data),
    .stat_lock       (stat_lock),
    .stat_lock_losses(stat_lock_losses),
    .cf_inc          (cf_inc),
    .cf_kp_shift     (cf_kp_shift),
    .cf_biphase      (cf_biphase),
    .lk_restart      (lk_restart)
);

bind pcm_bit_sync bs_loop_checker u_bs_loop_checker (
    .clk             (clk),
    .rs_rst_n        (rs_rst_n),
    .restart         (restart),
    .li_edge         (li_edge),
    .nc_wrap         (nc_wrap),
    .nc_mid          (nc_mid),
    .lf_freq         (lf_freq),
    .stat_freq_offset(stat_freq_offset),
    .cf_inc          (cf_inc),
    .cf_freq_limit   (cf_freq_limit),
    .cf_biphase      (cf_biphase),
    .cf_lock_window  (cf_lock_window),
    .lk_restart      (lk_restart),
    .stat_lock       (stat_lock)
);
