// bs_lock.v: PCM bit synchronizer lock detector.
// Per window of transitions: the in-phase count, the error sum and the half
// classes; lock once past the pull-in span and on the line's rate, the
// Bi-phase half-bit flip, dropout timing in cell events, the lock-loss counter
// and each acquisition restart, at which the configuration is sampled.

module bs_lock (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        restart,
    // Classed transitions and cell events
    input  wire        lf_tr_valid,
    input  wire        lf_tr_inphase,
    input  wire        lf_tr_mid,
    input  wire [ 7:0] lf_tr_err,
    input  wire        nc_wrap,
    input  wire        nc_mid,
    // Sampled configuration
    input  wire [ 2:0] cf_code,
    input  wire        cf_biphase,
    input  wire [ 3:0] cf_kp_shift,
    input  wire [ 1:0] cf_lock_window,
    input  wire [ 7:0] cf_lock_count,
    input  wire [ 7:0] cf_unlock_count,
    input  wire [ 8:0] cf_dropout_bits,
    // Acquisition restart (configuration sampling edge) and half-bit flip
    output wire        lk_restart,
    output wire        lk_flip,
    // Status
    output wire        stat_lock,
    output wire [15:0] stat_lock_losses
);

  `include "bs_defs.vh"

  reg                     lk_first_q;
  reg  [  BS_SINCE_W-1:0] lk_since_q;
  reg                     lk_event_q;
  reg                     lk_state_q;
  reg                     lk_flip_q;
  reg  [  BS_COUNT_W-1:0] lk_losses_q;
  reg  [    BS_WIN_W-1:0] lk_count_q;
  reg  [    BS_WIN_W-1:0] lk_inphase_q;
  reg  [    BS_WIN_W-1:0] lk_boundary_q;
  reg  [    BS_WIN_W-1:0] lk_mid_q;
  reg  [BS_ERR_SUM_W-1:0] lk_err_sum_q;
  reg                     lk_win_done_q;
  reg                     lk_prev_ok_q;
  reg  [    BS_WIN_W-1:0] lk_win_inphase_q;
  reg  [    BS_WIN_W-1:0] lk_win_boundary_q;
  reg  [    BS_WIN_W-1:0] lk_win_mid_q;
  reg  [BS_ERR_SUM_W-1:0] lk_win_err_sum_q;
  reg  [   BS_DROP_W-1:0] lk_quiet_q;

  wire                    lk_restart_c;
  wire [    BS_WIN_W-1:0] lk_window_c;
  wire [    BS_WIN_W-1:0] lk_count_next_c;
  wire [    BS_WIN_W-1:0] lk_inphase_next_c;
  wire [    BS_WIN_W-1:0] lk_boundary_next_c;
  wire [    BS_WIN_W-1:0] lk_mid_next_c;
  wire [BS_ERR_SUM_W-1:0] lk_err_sum_next_c;
  wire [BS_ERR_SUM_W-1:0] lk_mean_limit_c;
  wire                    lk_mean_ok_c;
  wire                    lk_pulled_in_c;
  wire [BS_ERR_SUM_W-1:0] lk_mean_base_c;
  wire [BS_ERR_SUM_W-1:0] lk_neg_limit_c;
  wire                    lk_sum_low_c;
  wire                    lk_sum_high_c;
  wire                    lk_qualify_c;
  wire                    lk_two_windows_c;
  wire                    lk_last_c;
  wire [    BS_WIN_W-1:0] lk_always_c;
  wire [    BS_WIN_W-1:0] lk_other_c;
  wire [    BS_WIN_W-1:0] lk_margin_c;
  wire                    lk_misaligned_c;
  wire                    lk_aligned_c;
  wire                    lk_settled_c;
  wire [    BS_WIN_W+1:0] lk_out_twice_c;
  wire                    lk_good_c;
  wire                    lk_poor_c;
  wire                    lk_quiet_event_c;
  wire [   BS_DROP_W-1:0] lk_quiet_next_c;
  wire                    lk_dropout_c;
  wire                    lk_judge_c;
  wire                    lk_loss_c;

  // Every source of a fresh acquisition: the port at once, reset release and
  // the loop's own events a clock after they are found.
  assign lk_restart_c = restart | lk_first_q | lk_event_q;

  assign lk_window_c = BS_WIN_BASE << cf_lock_window;
  assign lk_count_next_c = lk_count_q + 8'd1;
  assign lk_inphase_next_c = lk_inphase_q + {7'd0, lf_tr_inphase};
  assign lk_boundary_next_c = lk_boundary_q + {7'd0, ~lf_tr_mid};
  assign lk_mid_next_c = lk_mid_q + {7'd0, lf_tr_mid};
  assign lk_err_sum_next_c = lk_err_sum_q +
      {{(BS_ERR_SUM_W - BS_ERR_W) {lf_tr_err[BS_ERR_W-1]}}, lf_tr_err};
  assign lk_last_c = lf_tr_valid & (lk_count_next_c == lk_window_c);

  // The half that always carries a transition: mid-cell for Bi-phase-L, the
  // boundary for -M and -S. Random data puts about twice as many transitions
  // there as in the other half; data that gives both halves alike (Bi-phase-L
  // all ones, say) puts as many in each. A half is proven, or found half a bit
  // off, only by a lead of W/4 transitions that misclassing cannot make: only
  // an out-of-phase transition can be classed against the wrong half, each
  // moving the lead by 2 and a stray by 1, so on data that gives both halves
  // alike the lead stays within 2 x (W - in-phase count) + 1.
  assign lk_always_c = (cf_code == BS_CODE_BIPHL) ? lk_win_mid_q : lk_win_boundary_q;
  assign lk_other_c = (cf_code == BS_CODE_BIPHL) ? lk_win_boundary_q : lk_win_mid_q;
  assign lk_margin_c = BS_HALF_MARGIN << cf_lock_window;
  assign lk_out_twice_c = {1'b0, lk_window_c - lk_win_inphase_q, 1'b0} + 10'd2;
  // Counts are at most W = 128 and the margin at most 32: no carry out of 8
  // bits; the bound is at most 258, compared in 10 bits.
  assign lk_misaligned_c = cf_biphase & (lk_other_c >= lk_always_c + lk_margin_c) &
      ({2'b00, lk_other_c} >= {2'b00, lk_always_c} + lk_out_twice_c);
  assign lk_aligned_c = ~cf_biphase | ((lk_always_c >= lk_other_c + lk_margin_c) &
      ({2'b00, lk_always_c} >= {2'b00, lk_other_c} + lk_out_twice_c));
  // The classes are read only from a settled loop (the in-phase count for
  // lock): while it pulls in, transitions near the quarter-bit border are
  // classed either way, and a flip taken then could be a wrong one.
  assign lk_settled_c = (lk_win_inphase_q >= cf_lock_count);
  // Lock also needs the loop on the line's rate. A loop whose frequency term
  // lags the line by d holds it through the proportional term, with a standing
  // phase error of d / (D Kp) that a lucky window's in-phase count can hide;
  // declared locked, it goes on pulling and can slip half a bit. So the
  // window's mean error must be small: the error sum within W x 16 for the NRZ
  // codes and half that for Bi-phase, a mean error of 1/16 and 1/64 bit, what
  // the margin leaves beside the rated jitter and a clock of rounding (Bi-phase
  // is held tighter because its fold lies 1/4 bit away, NRZ's 1/2). The bound is
  // on the standing error, so it is the same at every kp of the recommended
  // range. From kp 6, above it, the jitter-driven wander of the frequency term
  // alone gives standing errors beyond it, and the limit is 8 times wider so
  // that such a loop locks at all. At most 2048 x 8: the sum and limit fit 16 bits.
  assign lk_mean_base_c = cf_biphase ? BS_MEAN_LIMIT_BIPH : BS_MEAN_LIMIT_NRZ;
  assign lk_mean_limit_c = (cf_kp_shift >= BS_KP_WIDE_LIMIT) ?
      ((lk_mean_base_c << cf_lock_window) << BS_WIDE_LIMIT_SHIFT) :
      (lk_mean_base_c << cf_lock_window);
  assign lk_neg_limit_c = ~lk_mean_limit_c + 16'd1;
  assign lk_sum_low_c = $signed(lk_win_err_sum_q) < $signed(lk_mean_limit_c);
  assign lk_sum_high_c = $signed(lk_win_err_sum_q) > $signed(lk_neg_limit_c);
  assign lk_mean_ok_c = lk_sum_low_c & lk_sum_high_c;
  // The first 32 transitions after an acquisition restart span the loop's
  // pull-in: twice its settling time constant at kp 3, which is 2/Kp
  // transitions for either code family. A window that ends within them can
  // look settled while the frequency term is still far from the line's rate,
  // so it never gives lock.
  assign lk_pulled_in_c = (lk_since_q > BS_PULLIN_TRANSITIONS);
  // From kp 4 the span is less than two time constants, and a loop still
  // sweeping through the line's phase can show one window whose errors ramp
  // through zero, the count and the mean both met; the window after it carries
  // the ramp on, off centre. So lock there also needs the window before the
  // judged one (since the same restart, a pull-in window too) to qualify.
  assign lk_qualify_c = lk_settled_c & lk_mean_ok_c & lk_aligned_c;
  assign lk_two_windows_c = (cf_kp_shift >= BS_KP_TWO_WINDOWS);
  assign lk_good_c = lk_pulled_in_c & lk_qualify_c & (lk_prev_ok_q | ~lk_two_windows_c);
  assign lk_poor_c = (lk_win_inphase_q < cf_unlock_count) | lk_misaligned_c;

  // Dropout: the given number of cell events with no transition between them,
  // counting the event that lies half a bit from the code's transitions in
  // lock: the mid event for the NRZ codes, whose transitions sit on cell
  // boundaries, and for Bi-phase-M and -S, whose mid-cell transitions come and
  // go; the wrap for Bi-phase-L, whose transitions sit on every mid-cell. An
  // event that can fall on either side of a transition would let a run of R bit
  // times count R + 1.
  assign lk_quiet_event_c = (cf_code == BS_CODE_BIPHL) ? nc_wrap : nc_mid;
  assign lk_quiet_next_c = lk_quiet_q + 9'd1;
  assign lk_dropout_c = lk_quiet_event_c & ~lf_tr_valid & (lk_quiet_next_c >= cf_dropout_bits);

  assign lk_judge_c = lk_win_done_q & ~lk_restart_c;
  assign lk_loss_c          = (lk_state_q == BS_LOCKED) & ~lk_restart_c &
      ((lk_win_done_q & lk_poor_c) | lk_dropout_c);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_first_q        <= 1'b1;
      lk_since_q        <= {BS_SINCE_W{1'b0}};
      lk_event_q        <= 1'b0;
      lk_state_q        <= BS_ACQUIRE;
      lk_flip_q         <= 1'b0;
      lk_losses_q       <= {BS_COUNT_W{1'b0}};
      lk_count_q        <= {BS_WIN_W{1'b0}};
      lk_inphase_q      <= {BS_WIN_W{1'b0}};
      lk_boundary_q     <= {BS_WIN_W{1'b0}};
      lk_mid_q          <= {BS_WIN_W{1'b0}};
      lk_err_sum_q      <= {BS_ERR_SUM_W{1'b0}};
      lk_win_done_q     <= 1'b0;
      lk_prev_ok_q      <= 1'b0;
      lk_win_inphase_q  <= {BS_WIN_W{1'b0}};
      lk_win_boundary_q <= {BS_WIN_W{1'b0}};
      lk_win_mid_q      <= {BS_WIN_W{1'b0}};
      lk_win_err_sum_q  <= {BS_ERR_SUM_W{1'b0}};
      lk_quiet_q        <= {BS_DROP_W{1'b0}};
    end else begin
      lk_first_q <= 1'b0;
      // Transitions since the restart, held once past the pull-in span.
      if (lk_restart_c) begin
        lk_since_q <= {BS_SINCE_W{1'b0}};
      end else if (lf_tr_valid & ~lk_pulled_in_c) begin
        lk_since_q <= lk_since_q + 6'd1;
      end
      // A loss in lock, or a dropout while acquiring, restarts acquisition at the
      // next edge.
      lk_event_q    <= lk_loss_c | (lk_dropout_c & (lk_state_q == BS_ACQUIRE) & ~lk_restart_c);
      lk_flip_q     <= lk_judge_c & (lk_state_q == BS_ACQUIRE) & lk_settled_c & lk_misaligned_c;

      // Window counts; the W-th transition closes the window and is judged in
      // the next clock.
      lk_win_done_q <= lk_last_c & ~lk_restart_c;
      // Whether the last judged window qualified, forgotten at each restart.
      if (lk_restart_c) begin
        lk_prev_ok_q <= 1'b0;
      end else if (lk_judge_c) begin
        lk_prev_ok_q <= lk_qualify_c;
      end
      if (lk_restart_c | lk_last_c) begin
        lk_count_q    <= {BS_WIN_W{1'b0}};
        lk_inphase_q  <= {BS_WIN_W{1'b0}};
        lk_boundary_q <= {BS_WIN_W{1'b0}};
        lk_mid_q      <= {BS_WIN_W{1'b0}};
        lk_err_sum_q  <= {BS_ERR_SUM_W{1'b0}};
      end else if (lf_tr_valid) begin
        lk_count_q    <= lk_count_next_c;
        lk_inphase_q  <= lk_inphase_next_c;
        lk_boundary_q <= lk_boundary_next_c;
        lk_mid_q      <= lk_mid_next_c;
        lk_err_sum_q  <= lk_err_sum_next_c;
      end
      if (lk_last_c) begin
        lk_win_inphase_q  <= lk_inphase_next_c;
        lk_win_boundary_q <= lk_boundary_next_c;
        lk_win_mid_q      <= lk_mid_next_c;
        lk_win_err_sum_q  <= lk_err_sum_next_c;
      end

      // A transition in a counted event's clock clears the count: that event is
      // not counted.
      if (lk_restart_c | lf_tr_valid | lk_dropout_c) begin
        lk_quiet_q <= {BS_DROP_W{1'b0}};
      end else if (lk_quiet_event_c) begin
        lk_quiet_q <= lk_quiet_next_c;
      end

      if (lk_restart_c | lk_loss_c) begin
        lk_state_q <= BS_ACQUIRE;
      end else if (lk_judge_c & lk_good_c & ~lk_dropout_c) begin
        lk_state_q <= BS_LOCKED;
      end
      if (lk_loss_c & (lk_losses_q != BS_COUNT_MAX)) begin
        lk_losses_q <= lk_losses_q + 16'd1;
      end
    end
  end

  assign lk_restart       = lk_restart_c;
  assign lk_flip          = lk_flip_q;
  assign stat_lock        = lk_state_q;
  assign stat_lock_losses = lk_losses_q;

endmodule
