// fs_formal_delivery.sv: formal harness for fs_frame_fsm and fs_word_out from reset, every input
// free (correlator results, word tap, subframe fields). Proves the specification's delivery rules
// ("Word delivery"): words only for frames in LOCK or FLYWHEEL, none at a restart edge, a frame
// start only for a decided delivered frame, one decision per frame start. The word-index
// properties are not proved here; the bound output checker runs them in simulation.
module fs_formal_delivery (
    input wire        clk,
    input wire        rst_n,
    input wire        restart,
    input wire [ 2:0] cfg_sync_len,
    input wire [10:0] cfg_frame_len,
    input wire [ 2:0] cfg_search_tol,
    input wire [ 2:0] cfg_check_tol,
    input wire [ 2:0] cfg_lock_tol,
    input wire [ 2:0] cfg_check_frames,
    input wire [ 3:0] cfg_flywheel_frames,
    input wire [ 1:0] cfg_polarity,
    input wire        cfg_slip_window,
    input wire [ 1:0] cfg_sf_mode,
    input wire        co_valid,
    input wire [ 5:0] co_err_norm,
    input wire [ 5:0] co_err_comp,
    input wire [ 7:0] co_byte,
    input wire [ 7:0] sf_index,
    input wire        sf_lock
);
  `include "fs_defs.vh"

  wire        fm_cfg_load;
  wire        fm_flush;
  wire [ 1:0] fm_sync_len_m1;
  wire [ 1:0] fm_state;
  wire        fm_word_end;
  wire        fm_frame_start;
  wire        fm_dec;
  wire        fm_found;
  wire        fm_comp;
  wire [ 5:0] fm_errors;
  wire        fm_inverted;
  wire [15:0] stat_frames_locked;
  wire [15:0] stat_lock_losses;
  wire [15:0] stat_slips;
  wire        out_valid;
  wire [ 7:0] out_word;
  wire [ 9:0] out_word_index;
  wire        out_frame_start;
  wire [15:0] out_frame_num;
  wire [ 7:0] out_sf_index;
  wire        out_sf_lock;
  wire        out_sync_found;
  wire [ 5:0] out_sync_errors;
  wire        out_inverted;

  fs_frame_fsm u_frame_fsm (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .rst_n          (rst_n),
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

  // A delivered frame decided whose word 0 has not come yet.
  reg fv_dec_q;
  reg fv_up_q;

  initial assume (!rst_n);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_up_q  <= 1'b0;
      fv_dec_q <= 1'b0;
    end else begin
      fv_up_q <= 1'b1;
      // A restart drops a decided frame not yet started.
      if (restart) fv_dec_q <= 1'b0;
      else if (fm_dec) fv_dec_q <= 1'b1;
      else if (out_frame_start) fv_dec_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && fv_up_q) begin
      // Words only for frames in LOCK or FLYWHEEL: the state after the delivering event is LOCK
      // or FLYWHEEL, or SEARCH at the event that exhausted FLYWHEEL (its frame's last word);
      // nothing at a restart edge.
      a_valid_only_locked :
      assert (!out_valid || fm_state == FS_LOCK || fm_state == FS_FLYWHEEL ||
              (fm_state == FS_SEARCH && $past(
          fm_state
      ) == FS_FLYWHEEL && !$past(
          restart
      )));
      a_valid_not_at_restart : assert (!out_valid || !$past(restart));
      // A frame start only for a decided delivered frame, one decision per frame start.
      a_start_decided : assert (!out_frame_start || fv_dec_q);
      a_dec_once : assert (!fm_dec || !fv_dec_q);
    end
  end

  always @(posedge clk) begin
    if (rst_n && fv_up_q) begin
      c_frame_start : cover (out_frame_start);
      c_flywheel_word : cover (out_valid && fm_state == FS_FLYWHEEL);
    end
  end

endmodule
