// pcm_bit_sync.v: PCM bit synchronizer for playback, top level.
// Recovers the bit timing of a raw line with a second-order digital PLL,
// decides each bit by integrate and dump, decodes the line code and delivers
// NRZ-L bits with a strobe and as a regenerated bit clock and data.
// Instances and wiring only; every output comes straight from a unit's flop.

module pcm_bit_sync (
    input  wire        clk,
    input  wire        rst_n,
    // Line, asynchronous to clk
    input  wire        line_in,
    // Control and configuration
    input  wire        restart,
    input  wire [ 2:0] cfg_line_code,
    input  wire [31:0] cfg_nco_inc,
    input  wire [ 3:0] cfg_kp_shift,
    input  wire [ 3:0] cfg_ki_shift,
    input  wire [ 1:0] cfg_lock_window,
    input  wire [ 7:0] cfg_lock_count,
    input  wire [ 7:0] cfg_unlock_count,
    input  wire [ 7:0] cfg_dropout_bits,
    // Bits
    output wire        out_strobe,
    output wire        out_bit,
    output wire        out_clk,
    output wire        out_data,
    // Status
    output wire        stat_lock,
    output wire [15:0] stat_lock_losses,
    output wire [31:0] stat_freq_offset
);

  wire        rs_rst_n;

  wire        li_level;
  wire        li_edge;

  wire [ 2:0] cf_code;
  wire        cf_biphase;
  wire [31:0] cf_inc;
  wire [31:0] cf_freq_limit;
  wire [ 3:0] cf_kp_shift;
  wire [ 4:0] cf_ki_shift;
  wire [ 4:0] cf_ki_lock_shift;
  wire [ 1:0] cf_lock_window;
  wire [ 7:0] cf_lock_count;
  wire [ 7:0] cf_unlock_count;
  wire [ 8:0] cf_dropout_bits;

  wire [31:0] lf_pcorr;
  wire [31:0] lf_freq;
  wire        lf_tr_valid;
  wire        lf_tr_inphase;
  wire        lf_tr_mid;
  wire [ 7:0] lf_tr_err;

  wire [31:0] nc_phase;
  wire [ 1:0] nc_phase_band;
  wire        nc_wrap;
  wire        nc_mid;

  wire        id_valid;
  wire        id_level;
  wire        id_soft;
  wire        id_head;
  wire        id_head_prev;
  wire        id_mid;

  wire        lk_restart;
  wire        lk_flip;

  wp_reset_sync u_reset_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .rs_rst_n(rs_rst_n)
  );

  bs_line_in u_line_in (
      .clk     (clk),
      .rst_n   (rs_rst_n),
      .line_in (line_in),
      .li_level(li_level),
      .li_edge (li_edge)
  );

  bs_config u_config (
      .clk             (clk),
      .rst_n           (rs_rst_n),
      .lk_cfg_load     (lk_restart),
      .cfg_line_code   (cfg_line_code),
      .cfg_nco_inc     (cfg_nco_inc),
      .cfg_kp_shift    (cfg_kp_shift),
      .cfg_ki_shift    (cfg_ki_shift),
      .cfg_lock_window (cfg_lock_window),
      .cfg_lock_count  (cfg_lock_count),
      .cfg_unlock_count(cfg_unlock_count),
      .cfg_dropout_bits(cfg_dropout_bits),
      .cf_code         (cf_code),
      .cf_biphase      (cf_biphase),
      .cf_inc          (cf_inc),
      .cf_freq_limit   (cf_freq_limit),
      .cf_kp_shift     (cf_kp_shift),
      .cf_ki_shift     (cf_ki_shift),
      .cf_ki_lock_shift(cf_ki_lock_shift),
      .cf_lock_window  (cf_lock_window),
      .cf_lock_count   (cf_lock_count),
      .cf_unlock_count (cf_unlock_count),
      .cf_dropout_bits (cf_dropout_bits)
  );

  bs_loop_filter u_loop_filter (
      .clk             (clk),
      .rst_n           (rs_rst_n),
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

  bs_nco u_nco (
      .clk          (clk),
      .rst_n        (rs_rst_n),
      .cf_inc       (cf_inc),
      .lf_freq      (lf_freq),
      .lf_pcorr     (lf_pcorr),
      .lk_flip      (lk_flip),
      .lk_restart   (lk_restart),
      .nc_phase     (nc_phase),
      .nc_phase_band(nc_phase_band),
      .nc_wrap      (nc_wrap),
      .nc_mid       (nc_mid)
  );

  bs_integrate u_integrate (
      .clk          (clk),
      .rst_n        (rs_rst_n),
      .li_level     (li_level),
      .nc_phase_band(nc_phase_band),
      .nc_wrap      (nc_wrap),
      .nc_mid       (nc_mid),
      .cf_biphase   (cf_biphase),
      .id_valid     (id_valid),
      .id_level     (id_level),
      .id_soft      (id_soft),
      .id_head      (id_head),
      .id_head_prev (id_head_prev),
      .id_mid       (id_mid)
  );

  bs_decoder u_decoder (
      .clk         (clk),
      .rst_n       (rs_rst_n),
      .id_valid    (id_valid),
      .id_level    (id_level),
      .id_soft     (id_soft),
      .id_head     (id_head),
      .id_head_prev(id_head_prev),
      .id_mid      (id_mid),
      .cf_code     (cf_code),
      .lk_restart  (lk_restart),
      .out_strobe  (out_strobe),
      .out_bit     (out_bit),
      .out_clk     (out_clk),
      .out_data    (out_data)
  );

  bs_lock u_lock (
      .clk             (clk),
      .rst_n           (rs_rst_n),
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

  // The frequency term is a flop of the loop filter.
  assign stat_freq_offset = lf_freq;

endmodule
