// bs_filter_lock_pair.v: the loop filter and the lock detector joined as in pcm_bit_sync, for
// the eqy proofs of the mutant table in this folder. Every other input of the two units is a
// free input here, so a proof over this pair holds at the top level too. Not part of the design.

module bs_filter_lock_pair (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        restart,
    input  wire        li_edge,
    input  wire [31:0] nc_phase,
    input  wire        nc_wrap,
    input  wire        nc_mid,
    input  wire [ 2:0] cf_code,
    input  wire        cf_biphase,
    input  wire [ 3:0] cf_kp_shift,
    input  wire [ 4:0] cf_ki_shift,
    input  wire [ 4:0] cf_ki_lock_shift,
    input  wire [31:0] cf_freq_limit,
    input  wire [ 1:0] cf_lock_window,
    input  wire [ 7:0] cf_lock_count,
    input  wire [ 7:0] cf_unlock_count,
    input  wire [ 8:0] cf_dropout_bits,
    output wire [31:0] lf_pcorr,
    output wire [31:0] lf_freq,
    output wire        lk_restart,
    output wire        lk_flip,
    output wire        stat_lock,
    output wire [15:0] stat_lock_losses
);

  wire       lf_tr_valid;
  wire       lf_tr_inphase;
  wire       lf_tr_mid;
  wire [7:0] lf_tr_err;

  // The integral shift in lock follows the lock detector's verdict, as at the top level.
  bs_loop_filter u_loop_filter (
      .clk             (clk),
      .rst_n           (rst_n),
      .li_edge         (li_edge),
      .nc_phase        (nc_phase),
      .cf_biphase      (cf_biphase),
      .cf_kp_shift     (cf_kp_shift),
      .cf_ki_shift     (cf_ki_shift),
      .cf_ki_lock_shift(cf_ki_lock_shift),
      .cf_freq_limit   (cf_freq_limit),
      .lk_restart      (lk_restart),
      .lk_locked       (stat_lock),
      .lf_pcorr        (lf_pcorr),
      .lf_freq         (lf_freq),
      .lf_tr_valid     (lf_tr_valid),
      .lf_tr_inphase   (lf_tr_inphase),
      .lf_tr_mid       (lf_tr_mid),
      .lf_tr_err       (lf_tr_err)
  );

  bs_lock u_lock (
      .clk             (clk),
      .rst_n           (rst_n),
      .restart         (restart),
      .lf_tr_valid     (lf_tr_valid),
      .lf_tr_inphase   (lf_tr_inphase),
      .lf_tr_mid       (lf_tr_mid),
      .lf_tr_err       (lf_tr_err),
      .nc_wrap         (nc_wrap),
      .nc_mid          (nc_mid),
      .cf_code         (cf_code),
      .cf_biphase      (cf_biphase),
      .cf_kp_shift     (cf_kp_shift),
      .cf_lock_window  (cf_lock_window),
      .cf_lock_count   (cf_lock_count),
      .cf_unlock_count (cf_unlock_count),
      .cf_dropout_bits (cf_dropout_bits),
      .lk_restart      (lk_restart),
      .lk_flip         (lk_flip),
      .stat_lock       (stat_lock),
      .stat_lock_losses(stat_lock_losses)
  );

endmodule
