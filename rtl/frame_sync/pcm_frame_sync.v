// pcm_frame_sync.v: PCM frame synchronizer for playback, top level.
// Finds the minor frames of a serial PCM stream, holds lock through bit errors,
// missing syncs and one-bit slips, and delivers each locked frame's words with
// position, quality and subframe sync.
// Instances and wiring only; every output comes straight from a unit's flop.

module pcm_frame_sync (
    input  wire        clk,
    input  wire        rst_n,
    // Serial input, asynchronous to clk
    input  wire        pcm_clk,
    input  wire        pcm_data,
    // Control and configuration
    input  wire        restart,
    input  wire [31:0] cfg_sync_pattern,
    input  wire [ 2:0] cfg_sync_len,
    input  wire [10:0] cfg_frame_len,
    input  wire [ 2:0] cfg_search_tol,
    input  wire [ 2:0] cfg_check_tol,
    input  wire [ 2:0] cfg_lock_tol,
    input  wire [ 2:0] cfg_check_frames,
    input  wire [ 3:0] cfg_flywheel_frames,
    input  wire [ 1:0] cfg_polarity,
    input  wire [ 2:0] cfg_line_code,
    input  wire        cfg_slip_window,
    input  wire [ 1:0] cfg_sf_mode,
    input  wire [ 9:0] cfg_sf_id_pos,
    input  wire [ 8:0] cfg_subframe_len,
    input  wire [ 2:0] cfg_sf_check_frames,
    // Output words
    output wire        out_valid,
    output wire [ 7:0] out_word,
    output wire [ 9:0] out_word_index,
    output wire        out_frame_start,
    output wire [15:0] out_frame_num,
    output wire [ 7:0] out_sf_index,
    output wire        out_sf_lock,
    output wire        out_sync_found,
    output wire [ 5:0] out_sync_errors,
    output wire        out_inverted,
    // Status
    output wire [ 1:0] stat_state,
    output wire        stat_sf_lock,
    output wire [15:0] stat_frames_locked,
    output wire [15:0] stat_lock_losses,
    output wire [15:0] stat_slips
);

  wire       rs_rst_n;

  wire       bi_valid;
  wire       bi_bit;

  wire       co_valid;
  wire [5:0] co_err_norm;
  wire [5:0] co_err_comp;
  wire [7:0] co_byte;

  wire       fm_cfg_load;
  wire       fm_flush;
  wire [1:0] fm_sync_len_m1;
  wire [1:0] fm_state;
  wire       fm_word_end;
  wire       fm_frame_start;
  wire       fm_dec;
  wire       fm_found;
  wire       fm_comp;
  wire [5:0] fm_errors;
  wire       fm_inverted;

  wire [7:0] sf_index;
  wire       sf_lock;

  wp_reset_sync u_reset_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .rs_rst_n(rs_rst_n)
  );

  fs_bit_in u_bit_in (
      .clk          (clk),
      .rst_n        (rs_rst_n),
      .pcm_clk      (pcm_clk),
      .pcm_data     (pcm_data),
      .fm_cfg_load  (fm_cfg_load),
      .cfg_line_code(cfg_line_code),
      .bi_valid     (bi_valid),
      .bi_bit       (bi_bit)
  );

  fs_correlator u_correlator (
      .clk             (clk),
      .rst_n           (rs_rst_n),
      .bi_valid        (bi_valid),
      .bi_bit          (bi_bit),
      .fm_cfg_load     (fm_cfg_load),
      .cfg_sync_pattern(cfg_sync_pattern),
      .fm_sync_len_m1  (fm_sync_len_m1),
      .fm_flush        (fm_flush),
      .co_valid        (co_valid),
      .co_err_norm     (co_err_norm),
      .co_err_comp     (co_err_comp),
      .co_byte         (co_byte)
  );

  fs_frame_fsm u_frame_fsm (
      .clk                (clk),
      .rst_n              (rs_rst_n),
      .restart            (restart),
      .cfg_sync_len       (cfg_sync_len),
      .cfg_frame_len      (cfg_frame_len),
      .cfg_search_tol     (cfg_search_tol),
      .cfg_check_tol      (cfg_check_tol),
      .cfg_lock_tol       (cfg_lock_tol),
      .cfg_check_frames   (cfg_check_frames),
      .cfg_flywheel_frames(cfg_flywheel_frames),
      .cfg_polarity       (cfg_polarity),
      .cfg_slip_window    (cfg_slip_window),
      .cfg_sf_mode        (cfg_sf_mode),
      .fm_cfg_load        (fm_cfg_load),
      .fm_flush           (fm_flush),
      .fm_sync_len_m1     (fm_sync_len_m1),
      .co_valid           (co_valid),
      .co_err_norm        (co_err_norm),
      .co_err_comp        (co_err_comp),
      .fm_state           (fm_state),
      .fm_word_end        (fm_word_end),
      .fm_frame_start     (fm_frame_start),
      .fm_dec             (fm_dec),
      .fm_found           (fm_found),
      .fm_comp            (fm_comp),
      .fm_errors          (fm_errors),
      .fm_inverted        (fm_inverted),
      .stat_frames_locked (stat_frames_locked),
      .stat_lock_losses   (stat_lock_losses),
      .stat_slips         (stat_slips)
  );

  fs_word_out u_word_out (
      .clk            (clk),
      .rst_n          (rs_rst_n),
      .co_byte        (co_byte),
      .fm_word_end    (fm_word_end),
      .fm_frame_start (fm_frame_start),
      .fm_state       (fm_state),
      .fm_found       (fm_found),
      .fm_errors      (fm_errors),
      .fm_inverted    (fm_inverted),
      .sf_index       (sf_index),
      .sf_lock        (sf_lock),
      .out_valid      (out_valid),
      .out_word       (out_word),
      .out_word_index (out_word_index),
      .out_frame_start(out_frame_start),
      .out_frame_num  (out_frame_num),
      .out_sf_index   (out_sf_index),
      .out_sf_lock    (out_sf_lock),
      .out_sync_found (out_sync_found),
      .out_sync_errors(out_sync_errors),
      .out_inverted   (out_inverted)
  );

  fs_subframe u_subframe (
      .clk                (clk),
      .rst_n              (rs_rst_n),
      .fm_cfg_load        (fm_cfg_load),
      .cfg_sf_mode        (cfg_sf_mode),
      .cfg_sf_id_pos      (cfg_sf_id_pos),
      .cfg_subframe_len   (cfg_subframe_len),
      .cfg_sf_check_frames(cfg_sf_check_frames),
      .fm_state           (fm_state),
      .fm_dec             (fm_dec),
      .fm_found           (fm_found),
      .fm_comp            (fm_comp),
      .out_valid          (out_valid),
      .out_word_index     (out_word_index),
      .out_word           (out_word),
      .sf_index           (sf_index),
      .sf_lock            (sf_lock)
  );

  assign stat_state   = fm_state;
  assign stat_sf_lock = sf_lock;

endmodule
