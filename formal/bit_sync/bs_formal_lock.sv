// bs_formal_lock.sv: formal harness for bs_lock from reset, every input free (the configuration
// changes only after a sampling edge, as bs_formal_config proves). Keeps its own windows, error
// sums, leads, transition and dropout counts from the specification ("Lock detection", "Bi-phase
// half-bit ambiguity"); checks the lock state, the sampling edges, the flip and the losses, and
// the lock rule at its exact boundaries: the mean limit, the pull-in span, the margin and bound,
// and from kp 4 the window judged before.
module bs_formal_lock (
    input wire       clk,
    input wire       rst_n,
    input wire       restart,
    input wire       lf_tr_valid,
    input wire       lf_tr_inphase,
    input wire       lf_tr_mid,
    input wire [7:0] lf_tr_err,
    input wire       nc_wrap,
    input wire       nc_mid,
    input wire [2:0] cf_code,
    input wire       cf_biphase,
    input wire [3:0] cf_kp_shift,
    input wire [1:0] cf_lock_window,
    input wire [7:0] cf_lock_count,
    input wire [7:0] cf_unlock_count,
    input wire [8:0] cf_dropout_bits
);
  `include "bs_defs.vh"

  // The specification's pull-in span, in transitions after an acquisition restart.
  localparam [10:0] FV_PULLIN_SPAN = 11'd32;
  // The specification's mean limit per transition of the window, in sample units, from its table:
  // up to kp 5, 16 for the NRZ codes and RNRZ-L and 8 for Bi-phase, whose fold lies 1/4 bit away;
  // from kp 6, 8 times that.
  localparam [7:0] FV_MEAN_PER_TR_NRZ = 8'd16;
  localparam [7:0] FV_MEAN_PER_TR_BIPH = 8'd8;
  localparam [7:0] FV_MEAN_PER_TR_NRZ_WIDE = 8'd128;
  localparam [7:0] FV_MEAN_PER_TR_BIPH_WIDE = 8'd64;
  localparam [3:0] FV_KP_WIDE = 4'd6;
  // From this kp, lock also needs the window judged before, since the same restart, to qualify.
  localparam [3:0] FV_KP_TWO_WINDOWS = 4'd4;

  wire        lk_restart;
  wire        lk_flip;
  wire        stat_lock;
  wire [15:0] stat_lock_losses;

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

  // High from the second edge after reset: $past is defined from then on.
  reg                fv_up_q;
  // A loss, or a dropout while acquiring, found at the last edge: this edge restarts acquisition.
  reg                fv_event_q;
  // The open window: transitions, in-phase ones, the two Bi-phase classes and the sum of the
  // error samples, kept wide enough that W samples of -128 to 127 never wrap it.
  reg         [ 7:0] fv_seen_q;
  reg         [ 7:0] fv_inphase_q;
  reg         [ 7:0] fv_boundary_q;
  reg         [ 7:0] fv_mid_q;
  reg signed  [17:0] fv_err_sum_q;
  // Windows ended since the last sampling edge, saturating at 7: the judged window's number.
  reg         [ 2:0] fv_windows_q;
  // The window that ended at the last edge, judged at this one.
  reg                fv_ended_q;
  reg         [ 7:0] fv_win_inphase_q;
  reg         [ 7:0] fv_win_boundary_q;
  reg         [ 7:0] fv_win_mid_q;
  reg signed  [17:0] fv_win_err_sum_q;
  // Counted events (wraps for Bi-phase-L, mid events otherwise) since the last transition,
  // restart or dropout.
  reg         [ 8:0] fv_quiet_q;
  // Cover bookkeeping: a mid event with no transition in its clock since the count was cleared.
  reg                fv_mid_between_q;
  // What this edge must show, worked out at the last one.
  reg                fv_state_q;
  reg                fv_loss_q;
  reg                fv_flip_q;
  // The last edge judged a window inside the mean limit; one after the pull-in span; one with
  // the half proven (or not Bi-phase); one half a bit off.
  reg                fv_mean_judged_q;
  reg                fv_span_judged_q;
  reg                fv_half_judged_q;
  reg                fv_off_judged_q;
  // The port values of the last clock.
  reg                fv_lock_prev_q;
  reg                fv_restart_prev_q;
  reg         [15:0] fv_losses_prev_q;
  // Transitions counted since the last sampling edge, as the windows count them, held at 64: the
  // span's boundary needs no more.
  reg         [ 6:0] fv_counted_q;
  // The last edge judged an acquiring window whose error sum is exactly L or -L; one judged with
  // exactly 32 transitions counted since the sampling edge.
  reg                fv_at_limit_q;
  reg                fv_span_end_q;
  // Whether the window judged last since the sampling edge qualified (none judged: 0).
  reg                fv_prev_ok_q;
  // The last edge judged a window that needed no predecessor (kp below 4) or whose predecessor
  // since the restart qualified.
  reg                fv_pair_judged_q;

  wire               fv_restart;
  wire        [ 7:0] fv_window;
  wire               fv_last;
  wire               fv_judge;
  wire        [ 7:0] fv_always;
  wire        [ 7:0] fv_other;
  wire signed [10:0] fv_lead;
  wire signed [10:0] fv_margin;
  wire        [ 7:0] fv_out_phase;
  wire signed [10:0] fv_out_bound;
  wire        [10:0] fv_ended_count;
  wire               fv_pullin;
  wire        [10:0] fv_since;
  wire        [ 5:0] fv_since_held;
  wire               fv_proven;
  wire               fv_misaligned;
  wire               fv_unproven;
  wire signed [17:0] fv_err_sample;
  wire signed [17:0] fv_err_sum_next;
  wire signed [17:0] fv_mean_limit;
  wire signed [17:0] fv_err_floor;
  wire signed [17:0] fv_err_ceiling;
  wire signed [17:0] fv_win_err_floor;
  wire signed [17:0] fv_win_err_ceiling;
  wire               fv_count_met;
  wire               fv_mean_ok;
  wire               fv_qualify;
  wire               fv_two_windows;
  wire               fv_pair_ok;
  wire               fv_good;
  wire               fv_poor;
  wire               fv_settled;
  wire               fv_flip_due;
  wire               fv_counted_event;
  wire               fv_event_counted;
  wire               fv_dropout;
  wire               fv_loss;
  wire               fv_state_next;
  reg         [ 7:0] fv_table_per_tr;
  wire               fv_at_limit;

  // The sampling edges: restart high, the first edge after the release, and the edge after a loss
  // or a dropout while acquiring ("Lock detection": the edge after the one that finds it).
  assign fv_restart      = restart || !fv_up_q || fv_event_q;
  assign fv_window       = 8'd16 << cf_lock_window;
  // A transition at a sampling edge is not counted: the restart clears the window there.
  assign fv_last         = !fv_restart && lf_tr_valid && (fv_seen_q + 8'd1 == fv_window);
  assign fv_judge        = fv_ended_q && !fv_restart;
  // The class that always carries a transition: mid-cell for Bi-phase-L, the boundary for -M, -S.
  // The lead is its count less the other's; the half-bit margin is W/4. With o = W - the in-phase
  // count, a lead of at least the margin and at least 2 o + 2 proves the half, one of at most
  // minus the margin and at most -(2 o + 2) finds the NCO half a bit off, and any other leaves
  // the half unproven (no flip, no lock, no loss). The out-of-phase bound: only an out-of-phase
  // transition is classed against the wrong half, moving the lead by 2 (a stray by 1), so data
  // that gives both halves alike keeps |lead| <= 2 o + 1.
  assign fv_always       = (cf_code == BS_CODE_BIPHL) ? fv_win_mid_q : fv_win_boundary_q;
  assign fv_other        = (cf_code == BS_CODE_BIPHL) ? fv_win_boundary_q : fv_win_mid_q;
  assign fv_lead         = $signed({3'b000, fv_always}) - $signed({3'b000, fv_other});
  assign fv_margin       = $signed({3'b000, fv_window / 8'd4});
  assign fv_out_phase    = fv_window - fv_win_inphase_q;
  assign fv_out_bound    = $signed({2'b00, fv_out_phase, 1'b0}) + 11'sd2;
  assign fv_proven       = fv_lead >= fv_margin && fv_lead >= fv_out_bound;
  assign fv_misaligned   = cf_biphase && fv_lead <= -fv_margin && -fv_lead >= fv_out_bound;
  assign fv_unproven     = cf_biphase && !fv_proven && !fv_misaligned;
  // The pull-in span: the first 32 transitions after a sampling edge, counted as the windows
  // count them. A window whose W-th transition is among them, the judged window's number times W
  // being at most 32, is a pull-in window: it never gives lock (W = 16: the first two windows,
  // W = 32: the first, W >= 64: none). It may flip, and in lock the span plays no part.
  assign fv_ended_count  = {3'b000, fv_window} * {8'd0, fv_windows_q};
  assign fv_pullin       = fv_ended_count <= FV_PULLIN_SPAN;
  // Each transition's error sample is a signed 8-bit number; the window sums them. Its mean is
  // within the limit when -L < sum < L, L = W times the table's figure per transition (a mean
  // error within 1/16 bit for the NRZ codes and RNRZ-L, 1/64 bit for Bi-phase, up to kp 5). The
  // family and kp are the judging edge's, which are the window's: the configuration changes only
  // at a sampling edge, and that clears the window.
  assign fv_err_sample   = $signed(lf_tr_err);
  assign fv_err_sum_next = fv_err_sum_q + fv_err_sample;
  always @(*) begin
    if (cf_kp_shift >= FV_KP_WIDE) begin
      fv_table_per_tr = cf_biphase ? FV_MEAN_PER_TR_BIPH_WIDE : FV_MEAN_PER_TR_NRZ_WIDE;
    end else begin
      fv_table_per_tr = cf_biphase ? FV_MEAN_PER_TR_BIPH : FV_MEAN_PER_TR_NRZ;
    end
  end
  assign fv_mean_limit = $signed({10'd0, fv_window} * {10'd0, fv_table_per_tr});
  assign fv_mean_ok = fv_win_err_sum_q > -fv_mean_limit && fv_win_err_sum_q < fv_mean_limit;
  assign fv_at_limit = fv_win_err_sum_q == fv_mean_limit || fv_win_err_sum_q == -fv_mean_limit;
  // A settled window has the in-phase count for lock: only such a window has its classes read for
  // a flip, whatever its error sum and the pull-in span. A window qualifies when it is settled,
  // inside the mean limit and, for Bi-phase, has the half proven. Lock needs a qualifying window
  // past the pull-in span and, from kp 4, the window judged before it since the same restart
  // qualified too (that one may be a pull-in window; the first window has none before it).
  assign fv_count_met = fv_win_inphase_q >= cf_lock_count;
  assign fv_settled = fv_count_met;
  assign fv_qualify = fv_settled && fv_mean_ok && (!cf_biphase || fv_proven);
  assign fv_two_windows = cf_kp_shift >= FV_KP_TWO_WINDOWS;
  assign fv_pair_ok = !fv_two_windows || fv_prev_ok_q;
  assign fv_good = fv_qualify && !fv_pullin && fv_pair_ok;
  assign fv_poor = fv_win_inphase_q < cf_unlock_count || fv_misaligned;
  // The flip: a settled acquiring window half a bit off; the error sum plays no part in it.
  assign fv_flip_due = fv_judge && stat_lock == BS_ACQUIRE && fv_misaligned && fv_settled;
  // Dropout: D counted events with no transition between them, the counted event being the one
  // half a bit from the code's transitions in lock: the wrap for Bi-phase-L, the mid event for
  // every other code. An event is counted at the edge that ends its clock (V + 1), a transition
  // clears the count at the edge that ends its lf_tr_valid clock (E + 5 for the capture edge E);
  // in one clock the transition wins and the event is not counted. The dropout is found at the
  // D-th counted event.
  assign fv_counted_event = (cf_code == BS_CODE_BIPHL) ? nc_wrap : nc_mid;
  assign fv_event_counted = fv_counted_event && !lf_tr_valid;
  assign fv_dropout = !fv_restart && fv_event_counted && fv_quiet_q + 9'd1 == cf_dropout_bits;
  assign fv_loss = !fv_restart && stat_lock == BS_LOCKED && ((fv_judge && fv_poor) || fv_dropout);
  assign fv_state_next = (fv_restart || fv_loss) ? BS_ACQUIRE :
      (stat_lock == BS_ACQUIRE && fv_judge && fv_good && !fv_dropout) ? BS_LOCKED : stat_lock;
  // What W samples can sum to: -128 to 127 each, so the 16-bit sums of the rule never wrap.
  assign fv_err_floor = -$signed({3'd0, fv_seen_q, 7'd0});
  assign fv_err_ceiling = $signed({3'd0, fv_seen_q, 7'd0}) - $signed({10'd0, fv_seen_q});
  assign fv_win_err_floor = -$signed({3'd0, fv_window, 7'd0});
  assign fv_win_err_ceiling = $signed({3'd0, fv_window, 7'd0}) - $signed({10'd0, fv_window});
  // Transitions counted since the last sampling edge (the windows ended, W each, and the open
  // one's), as the detector's 6-bit count keeps it: held at 33, once past the span.
  assign fv_since = fv_ended_count + {3'b000, fv_seen_q};
  assign fv_since_held = (fv_since > FV_PULLIN_SPAN) ? 6'(FV_PULLIN_SPAN + 11'd1) : fv_since[5:0];

  // The first clock is in reset; after it rst_n is free (reset in operation).
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @* if (fv_first) assume (!rst_n);

  // The sampled configuration as bs_config gives it: code 7 read as 0, the Bi-phase flag from the
  // code, a dropout of 1 to 256 events, changed only by the edge of a sampling edge's clock.
  always @(*) begin
    assume (cf_code != BS_CODE_RESERVED);
    assume (cf_biphase == (cf_code == BS_CODE_BIPHL || cf_code == BS_CODE_BIPHM ||
                           cf_code == BS_CODE_BIPHS));
    assume (cf_dropout_bits != 9'd0 && cf_dropout_bits <= 9'd256);
  end
  always @(posedge clk) begin
    if (fv_up_q && !$past(lk_restart)) begin
      assume (cf_code == $past(cf_code));
      assume (cf_kp_shift == $past(cf_kp_shift));
      assume (cf_lock_window == $past(cf_lock_window));
      assume (cf_lock_count == $past(cf_lock_count));
      assume (cf_unlock_count == $past(cf_unlock_count));
      assume (cf_dropout_bits == $past(cf_dropout_bits));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_up_q           <= 1'b0;
      fv_event_q        <= 1'b0;
      fv_seen_q         <= 8'd0;
      fv_inphase_q      <= 8'd0;
      fv_boundary_q     <= 8'd0;
      fv_mid_q          <= 8'd0;
      fv_err_sum_q      <= 18'sd0;
      fv_windows_q      <= 3'd0;
      fv_ended_q        <= 1'b0;
      fv_win_inphase_q  <= 8'd0;
      fv_win_boundary_q <= 8'd0;
      fv_win_mid_q      <= 8'd0;
      fv_win_err_sum_q  <= 18'sd0;
      fv_quiet_q        <= 9'd0;
      fv_mid_between_q  <= 1'b0;
      fv_state_q        <= BS_ACQUIRE;
      fv_loss_q         <= 1'b0;
      fv_flip_q         <= 1'b0;
      fv_mean_judged_q  <= 1'b0;
      fv_span_judged_q  <= 1'b0;
      fv_half_judged_q  <= 1'b0;
      fv_off_judged_q   <= 1'b0;
      fv_lock_prev_q    <= BS_ACQUIRE;
      fv_restart_prev_q <= 1'b0;
      fv_losses_prev_q  <= 16'd0;
      fv_counted_q      <= 7'd0;
      fv_at_limit_q     <= 1'b0;
      fv_span_end_q     <= 1'b0;
      fv_prev_ok_q      <= 1'b0;
      fv_pair_judged_q  <= 1'b0;
    end else begin
      fv_up_q           <= 1'b1;
      fv_event_q        <= fv_loss || (fv_dropout && stat_lock == BS_ACQUIRE);
      fv_state_q        <= fv_state_next;
      fv_loss_q         <= fv_loss;
      fv_flip_q         <= fv_flip_due;
      fv_mean_judged_q  <= fv_judge && fv_mean_ok;
      fv_span_judged_q  <= fv_judge && !fv_pullin;
      fv_half_judged_q  <= fv_judge && (!cf_biphase || fv_proven);
      fv_off_judged_q   <= fv_judge && fv_misaligned;
      fv_lock_prev_q    <= stat_lock;
      fv_restart_prev_q <= restart;
      fv_losses_prev_q  <= stat_lock_losses;
      fv_ended_q        <= fv_last;
      fv_at_limit_q     <= fv_judge && stat_lock == BS_ACQUIRE && fv_at_limit;
      fv_span_end_q     <= fv_judge && stat_lock == BS_ACQUIRE && fv_counted_q == 7'd32;
      fv_pair_judged_q  <= fv_judge && fv_pair_ok;
      // Each judged window, in either state, becomes the one before the next; a sampling edge
      // forgets it (a window ended there is not judged).
      if (fv_restart) fv_prev_ok_q <= 1'b0;
      else if (fv_judge) fv_prev_ok_q <= fv_qualify;
      if (fv_restart) fv_counted_q <= 7'd0;
      else if (lf_tr_valid && fv_counted_q != 7'd64) fv_counted_q <= fv_counted_q + 7'd1;
      if (fv_restart) fv_windows_q <= 3'd0;
      else if (fv_last && fv_windows_q != 3'd7) fv_windows_q <= fv_windows_q + 3'd1;
      if (fv_restart || fv_last) begin
        fv_seen_q     <= 8'd0;
        fv_inphase_q  <= 8'd0;
        fv_boundary_q <= 8'd0;
        fv_mid_q      <= 8'd0;
        fv_err_sum_q  <= 18'sd0;
      end else if (lf_tr_valid) begin
        fv_seen_q     <= fv_seen_q + 8'd1;
        fv_inphase_q  <= fv_inphase_q + {7'd0, lf_tr_inphase};
        fv_boundary_q <= fv_boundary_q + {7'd0, !lf_tr_mid};
        fv_mid_q      <= fv_mid_q + {7'd0, lf_tr_mid};
        fv_err_sum_q  <= fv_err_sum_next;
      end
      // The sum is cleared and captured exactly where the in-phase count is.
      if (fv_last) begin
        fv_win_inphase_q  <= fv_inphase_q + {7'd0, lf_tr_inphase};
        fv_win_boundary_q <= fv_boundary_q + {7'd0, !lf_tr_mid};
        fv_win_mid_q      <= fv_mid_q + {7'd0, lf_tr_mid};
        fv_win_err_sum_q  <= fv_err_sum_next;
      end
      if (fv_restart || lf_tr_valid || fv_dropout) fv_quiet_q <= 9'd0;
      else if (fv_event_counted) fv_quiet_q <= fv_quiet_q + 9'd1;
      if (fv_restart || lf_tr_valid || fv_dropout) fv_mid_between_q <= 1'b0;
      else if (nc_mid) fv_mid_between_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_sampling_edge : assert (lk_restart == fv_restart);
      // ACQUIRE to LOCKED only at a judged qualifying window past the pull-in span (from kp 4 its
      // predecessor since the restart qualifying too); LOCKED to ACQUIRE at a restart, a poor
      // window or a dropout.
      a_state : assert (stat_lock == fv_state_q);
      // One flip, in the clock after a settled acquiring window found the NCO half a bit off.
      a_flip : assert (lk_flip == fv_flip_q);
    end
    if (rst_n && fv_up_q) begin
      // No lock from a window whose error sum lies outside -L .. L (exclusive).
      a_lock_needs_mean :
      assert (!(fv_lock_prev_q == BS_ACQUIRE && stat_lock == BS_LOCKED) || fv_mean_judged_q);
      // Nor from a pull-in window, whose W-th transition is among the first 32 after the restart.
      a_lock_needs_span :
      assert (!(fv_lock_prev_q == BS_ACQUIRE && stat_lock == BS_LOCKED) || fv_span_judged_q);
      // Bi-phase: nor without a lead of at least W/4 and at least 2 (W - in-phase count) + 2.
      a_lock_needs_half :
      assert (!(fv_lock_prev_q == BS_ACQUIRE && stat_lock == BS_LOCKED) || fv_half_judged_q);
      // From kp 4: nor unless the window judged before it since the same restart qualified.
      a_lock_two_windows :
      assert (!(fv_lock_prev_q == BS_ACQUIRE && stat_lock == BS_LOCKED) || fv_pair_judged_q);
      // A flip only after a window with a lead of at most -W/4 and at most -(2 o + 2).
      a_flip_needs_off : assert (!lk_flip || fv_off_judged_q);
      a_restart_drops_lock : assert (!fv_restart_prev_q || stat_lock == BS_ACQUIRE);
      // Losses: LOCKED to ACQUIRE other than by restart, once each, saturating, never down.
      a_loss_counted :
      assert (stat_lock_losses == fv_losses_prev_q + {15'd0, fv_lock_prev_q == BS_LOCKED &&
                                                      stat_lock == BS_ACQUIRE &&
                                                      !fv_restart_prev_q &&
                                                      fv_losses_prev_q != BS_COUNT_MAX});
      a_loss_at_loss :
      assert (stat_lock_losses == fv_losses_prev_q +
              {15'd0, fv_loss_q && fv_losses_prev_q != BS_COUNT_MAX});
      a_losses_saturate :
      assert (fv_losses_prev_q != BS_COUNT_MAX || stat_lock_losses == BS_COUNT_MAX);
      // The mean limit's own boundary, L from the table: a window whose error sum is exactly L or
      // exactly -L is not within -L < sum < L, so it never gives lock, whatever else holds, in
      // either family, at any kp and W (all free here).
      a_no_lock_at_limit : assert (!fv_at_limit_q || stat_lock == BS_ACQUIRE);
      // The pull-in span's boundary: the window judged with exactly 32 transitions counted since
      // the restart (W = 16: the second, W = 32: the first) is a pull-in window, and never gives
      // lock, whatever else holds.
      a_no_lock_at_span_end : assert (!fv_span_end_q || stat_lock == BS_ACQUIRE);
    end
    // Lemmas: the window and dropout counts and the restart sources of the specification, held by
    // the design's own registers (named by hierarchy), and the counts' bounds: they make the
    // state checks above inductive for k-induction.
    if (rst_n) begin
      a_window_seen : assert (u_lock.lk_count_q == fv_seen_q);
      a_window_inphase : assert (u_lock.lk_inphase_q == fv_inphase_q);
      a_window_boundary : assert (u_lock.lk_boundary_q == fv_boundary_q);
      a_window_mid : assert (u_lock.lk_mid_q == fv_mid_q);
      a_window_err_sum : assert (u_lock.lk_err_sum_q == fv_err_sum_q[15:0]);
      a_window_err_bound : assert (fv_err_sum_q >= fv_err_floor && fv_err_sum_q <= fv_err_ceiling);
      a_window_ended : assert (u_lock.lk_win_done_q == fv_ended_q);
      a_window_judged :
      assert (!fv_ended_q || (u_lock.lk_win_inphase_q == fv_win_inphase_q &&
                              u_lock.lk_win_boundary_q == fv_win_boundary_q &&
                              u_lock.lk_win_mid_q == fv_win_mid_q &&
                              u_lock.lk_win_err_sum_q == fv_win_err_sum_q[15:0]));
      a_window_judged_err_bound :
      assert (!fv_ended_q || (fv_win_err_sum_q >= fv_win_err_floor &&
                              fv_win_err_sum_q <= fv_win_err_ceiling));
      a_window_short : assert (fv_seen_q < fv_window);
      // Every transition is boundary or mid: a window's two classes add up to its count.
      a_window_classes :
      assert ({1'b0, fv_boundary_q} + {1'b0, fv_mid_q} == {1'b0, fv_seen_q} &&
              fv_inphase_q <= fv_seen_q);
      a_window_judged_classes :
      assert (!fv_ended_q || ({1'b0, fv_win_boundary_q} + {1'b0, fv_win_mid_q} ==
                              {1'b0, fv_window} && fv_win_inphase_q <= fv_window));
      a_quiet : assert (u_lock.lk_quiet_q == fv_quiet_q);
      a_quiet_short : assert (fv_quiet_q < cf_dropout_bits);
      a_first_edge : assert (u_lock.lk_first_q == !fv_up_q);
      // The detector's count of transitions since the restart, held at 33 (the span, the windows
      // ended and the open one), and the judged window's own count.
      a_pullin_count : assert (u_lock.lk_since_q == fv_since_held);
      a_window_number : assert (!fv_ended_q || (fv_windows_q != 3'd0 && fv_seen_q == 8'd0));
      a_restart_due : assert (u_lock.lk_event_q == fv_event_q);
      // Whether the window judged last since the restart qualified, held by the detector; and
      // none before the first window after a restart: nothing judged yet, or the first judged now.
      a_prev_ok : assert (u_lock.lk_prev_ok_q == fv_prev_ok_q);
      a_prev_none :
      assert (!(fv_windows_q == 3'd0 || (fv_windows_q == 3'd1 && fv_ended_q)) || !fv_prev_ok_q);
      // The harness's own count of transitions since the sampling edge agrees with its windows:
      // a window is judged with a whole number of windows counted (W = 16: 16, 32, 48, ...), so
      // none is judged with 33 counted; the least past the span is 48 (W = 16), 64 (W = 32, 64)
      // or 128.
      a_counted : assert (fv_counted_q == ((fv_since >= 11'd64) ? 7'd64 : fv_since[6:0]));
      a_judged_whole_windows :
      assert (!fv_ended_q || fv_counted_q == 7'd64 ||
              (fv_counted_q != 7'd0 && ({1'b0, fv_counted_q} & (fv_window - 8'd1)) == 8'd0));
      // From kp 6 the NRZ limit is 128 W: W samples of at most 127 sum to at most 127 W, so no
      // window reaches L - 1 and every sum but -128 W lies within the limit.
      a_nrz_kp6_below_limit :
      assert (!fv_ended_q || cf_biphase || cf_kp_shift < 4'd6 ||
              fv_win_err_sum_q < fv_mean_limit - 18'sd1);
    end
    if (!rst_n) begin
      a_reset_state : assert (stat_lock == BS_ACQUIRE && stat_lock_losses == 16'd0 && !lk_flip);
    end
  end

  // Cover points, in two tasks. Task cover: the points an acquisition reaches within its first
  // windows, every input free. Task cover_lock (FV_LOCK_PATH): the points that need lock or a
  // window past the pull-in span (at least 48 transitions, over 50 steps), on the path below.
`ifndef FV_LOCK_PATH
  always @(posedge clk) begin
    if (rst_n && fv_up_q) begin
      c_flip : cover (lk_flip);
      c_dropout_acquire : cover ($past(fv_dropout) && $past(stat_lock) == BS_ACQUIRE);
      // The half-bit margin and the out-of-phase bound for a flip: a lead just short of -W/4 gives
      // no flip; a settled window with a lead beyond -W/4 but 2 short of -(2 o + 2) (the largest
      // such lead, leads being even: the two classes add up to W) gives none; one of exactly
      // -(2 o + 2), beyond -W/4, flips; and a pull-in window flips.
      c_half_unproven_no_flip :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && fv_unproven && fv_lead == 11'sd2 - fv_margin
      ) && !lk_flip);
      c_out_bound_no_flip :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && fv_count_met &&
                   fv_lead <= -fv_margin && -fv_lead == fv_out_bound - 11'sd2
      ) && !lk_flip);
      c_flip_at_out_bound :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && -fv_lead > fv_margin && -fv_lead == fv_out_bound
      ) && lk_flip);
      c_flip_pullin : cover ($past(fv_judge && stat_lock == BS_ACQUIRE && fv_pullin) && lk_flip);
      // The half-bit margin met exactly: a settled acquiring window with a lead of exactly -W/4
      // flips, with the out-of-phase bound below it (o = 0 at W = 16) and at it (-W/4 equal to
      // -(2 o + 2): o = 1 at W = 16, 3 at W = 32).
      c_flip_at_margin :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && fv_count_met &&
                   fv_lead == -fv_margin && -fv_lead > fv_out_bound
      ) && lk_flip);
      c_flip_at_margin_and_bound :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && fv_count_met &&
                   fv_lead == -fv_margin && -fv_lead == fv_out_bound
      ) && lk_flip);
      // An acquiring window half a bit off, one in-phase transition short of the lock count: no
      // flip, no lock.
      c_off_unsettled_no_flip :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && fv_misaligned && !fv_dropout &&
                   cf_lock_count != 8'd0 && fv_win_inphase_q == cf_lock_count - 8'd1
      ) && !lk_flip && stat_lock == BS_ACQUIRE);
      // A transition whose lf_tr_valid clock ends at a sampling edge (its E + 5) is not summed;
      // one whose li_edge clock ends there (its E + 4) is the first of the new window's sum.
      c_sum_cleared_at_restart :
      cover ($past(
          fv_restart && lf_tr_valid && lf_tr_err != 8'd0 && fv_err_sum_q != 18'sd0
      ) && fv_err_sum_q == 18'sd0);
      c_sum_first_after_restart :
      cover ($past(
          fv_restart, 2
      ) && $past(
          !fv_restart && lf_tr_valid && lf_tr_err != 8'd0
      ) && fv_err_sum_q == $signed(
          $past(lf_tr_err)
      ));
      // An acquiring window half a bit off with the in-phase count for lock and its sum outside
      // the mean limit: a flip all the same.
      c_flip_mean_outside :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && fv_misaligned && fv_count_met && !fv_mean_ok
      ) && lk_flip);
    end
  end
`else
  // The lock path, in task cover_lock only: until the first lock the reset stays released, the
  // restart port low, and every clock but a judgement's carries a transition, so that the
  // windows fill at once and the solver need not search the others. They only shorten the
  // search: a cover point reached under them is reached without them. The prove task and task
  // cover have none of them.
  reg fv_locked_seen_q = 1'b0;
  always @(posedge clk) if (stat_lock == BS_LOCKED) fv_locked_seen_q <= 1'b1;
  always @* begin
    if (!fv_first && !fv_locked_seen_q) begin
      assume (rst_n);
      assume (!restart);
      if (!fv_ended_q) assume (lf_tr_valid);
    end
  end

  always @(posedge clk) begin
    if (rst_n && fv_up_q) begin
      c_lock : cover ($past(stat_lock) == BS_ACQUIRE && stat_lock == BS_LOCKED);
      c_lock_biphase :
      cover ($past(stat_lock) == BS_ACQUIRE && stat_lock == BS_LOCKED && cf_biphase);
      c_lock_at_count :
      cover (fv_lock_prev_q == BS_ACQUIRE && stat_lock == BS_LOCKED && cf_lock_count != 8'd0 &&
             fv_win_inphase_q == cf_lock_count);
      c_loss_window : cover (stat_lock_losses == 16'd1 && $past(fv_judge));
      c_loss_dropout : cover (stat_lock_losses == 16'd1 && $past(fv_dropout));
      // A dropout while acquiring at the edge of a window that would give lock: no lock.
      c_dropout_over_lock :
      cover ($past(fv_dropout && fv_judge && fv_good) && $past(stat_lock) == BS_ACQUIRE);
      c_restart_in_lock : cover ($past(restart) && $past(stat_lock) == BS_LOCKED);
      // The half-bit margin: a window with enough in phase, inside the mean limit and past the
      // pull-in span, with a lead just short of W/4 gives no lock; a lead of exactly W/4 gives
      // lock. A window's lead is even (its two classes add up to W), so just short is 2 short.
      // In each refusal below the window before is no reason: below kp 4, or it qualified.
      c_half_unproven :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && fv_unproven && !fv_dropout && fv_mean_ok &&
                   !fv_pullin && fv_pair_ok && fv_win_inphase_q >= cf_lock_count &&
                   fv_lead == fv_margin - 11'sd2
      ) && stat_lock == BS_ACQUIRE);
      c_half_at_margin :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && fv_lead == fv_margin
      ) && stat_lock == BS_LOCKED);
      // The out-of-phase bound: a lead beyond W/4 but 2 short of 2 o + 2 gives no lock from a
      // window otherwise good; in lock, the opposite lead keeps lock in a window with the unlock
      // count; a lead of exactly 2 o + 2, above W/4, gives lock.
      c_out_bound_no_lock :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && fv_count_met && fv_mean_ok &&
                   !fv_pullin && !fv_dropout && fv_pair_ok && fv_lead >= fv_margin &&
                   fv_lead == fv_out_bound - 11'sd2
      ) && stat_lock == BS_ACQUIRE);
      c_out_bound_keeps_lock :
      cover ($past(
          fv_judge && stat_lock == BS_LOCKED && cf_biphase && !fv_dropout &&
                   fv_win_inphase_q >= cf_unlock_count && fv_lead <= -fv_margin &&
                   -fv_lead == fv_out_bound - 11'sd2
      ) && stat_lock == BS_LOCKED);
      c_lock_at_out_bound :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && fv_lead > fv_margin &&
                   fv_lead == fv_out_bound
      ) && stat_lock == BS_LOCKED);
      // The pull-in span: a settled window inside the mean limit, with the half proven for
      // Bi-phase, refused as a pull-in window (W = 16: the second window, W = 32: the first);
      // lock at the first window after the span (W = 16: the third, W = 32: the second) and at
      // W = 64 from the first.
      c_pullin_refused_w16 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_lock_window == 2'd0 && fv_windows_q == 3'd2 &&
                   fv_qualify && fv_pair_ok && !fv_dropout
      ) && stat_lock == BS_ACQUIRE);
      c_pullin_refused_w32 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_lock_window == 2'd1 && fv_windows_q == 3'd1 &&
                   fv_qualify && fv_pair_ok && !fv_dropout
      ) && stat_lock == BS_ACQUIRE);
      c_lock_after_span_w16 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_lock_window == 2'd0 && fv_windows_q == 3'd3
      ) && stat_lock == BS_LOCKED);
      c_lock_after_span_w32 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_lock_window == 2'd1 && fv_windows_q == 3'd2
      ) && stat_lock == BS_LOCKED);
      c_lock_first_w64 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_lock_window == 2'd2 && fv_windows_q == 3'd1
      ) && stat_lock == BS_LOCKED);
      // A dropout in lock at the D-th counted event, D of 2 or more.
      c_dropout_at_dth :
      cover ($past(
          fv_dropout && stat_lock == BS_LOCKED && cf_dropout_bits >= 9'd2
      ) && stat_lock == BS_ACQUIRE);
      // A transition in the clock of the event that would have been the D-th: the count is
      // cleared, lock kept.
      c_transition_wins :
      cover ($past(
          lf_tr_valid && fv_counted_event && !fv_restart && stat_lock == BS_LOCKED &&
                   fv_quiet_q != 9'd0 && fv_quiet_q + 9'd1 == cf_dropout_bits
      ) && stat_lock == BS_LOCKED && fv_quiet_q == 9'd0);
      // A Bi-phase-L dropout in lock counted in wraps, D of 2 or more, with mid events between
      // them that are not counted: the D-th wrap finds it on an edge without a mid event.
      c_dropout_biphase_l_wraps :
      cover ($past(
          fv_dropout && cf_code == BS_CODE_BIPHL && !nc_mid && stat_lock == BS_LOCKED &&
                   cf_dropout_bits >= 9'd2 && fv_mid_between_q
      ) && stat_lock == BS_ACQUIRE);
      // The mean limit, exclusive, per family: an acquiring window past the pull-in span with the
      // in-phase count (and, Bi-phase, the half proven) whose sum is exactly L (NRZ, kp 5: L =
      // 16 W, the window before qualifying) or -L (Bi-phase, kp 3 or below: L = 8 W) gives no
      // lock; one at L - 1 (kp 3 or below: L = 16 W NRZ, 8 W Bi-phase) or -L + 1 (kp 4: the
      // same L, the window before qualifying too) gives lock, in each family.
      c_mean_refused_nrz :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && !cf_biphase && fv_count_met && !fv_dropout &&
                   !fv_pullin && fv_prev_ok_q && cf_kp_shift == 4'd5 &&
                   fv_win_err_sum_q == fv_mean_limit
      ) && stat_lock == BS_ACQUIRE);
      c_mean_refused_biphase :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && fv_count_met && fv_proven &&
                   !fv_dropout && !fv_pullin && cf_kp_shift <= 4'd3 &&
                   fv_win_err_sum_q == -fv_mean_limit
      ) && stat_lock == BS_ACQUIRE);
      c_lock_mean_high_nrz :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && !cf_biphase && cf_kp_shift <= 4'd3 &&
                   fv_win_err_sum_q == fv_mean_limit - 18'sd1
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_high_biphase :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && cf_kp_shift <= 4'd3 &&
                   fv_win_err_sum_q == fv_mean_limit - 18'sd1
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_low_nrz :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && !cf_biphase && cf_kp_shift == 4'd4 &&
                   fv_win_err_sum_q == 18'sd1 - fv_mean_limit
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_low_biphase :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && cf_kp_shift == 4'd4 &&
                   fv_win_err_sum_q == 18'sd1 - fv_mean_limit
      ) && stat_lock == BS_LOCKED);
      // From kp 6 on the NRZ limit is 128 W: only a window of samples all -128 (every error at
      // -1/2 bit) reaches -L, and is refused. The Bi-phase limit, 64 W, still binds: a window
      // whose sum is -64 W, its samples not all -128, is refused. In both the window before
      // qualified.
      c_mean_refused_kp6 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && !cf_biphase && fv_count_met && !fv_dropout &&
                   !fv_pullin && fv_prev_ok_q && cf_kp_shift >= 4'd6 &&
                   fv_win_err_sum_q == -fv_mean_limit
      ) && stat_lock == BS_ACQUIRE);
      // The mean limit at kp 3, 4, 5 and 6 in each family, L from the table (16 W NRZ, 8 W
      // Bi-phase up to kp 5; 128 W and 64 W from kp 6): a window at L - 1 and one at -(L - 1)
      // give lock, from kp 4 after a window before it that qualified (the points above hold kp 3
      // and below at L - 1 and kp 4 at -(L - 1)). NRZ at kp 6 has no window at L - 1
      // (a_nrz_kp6_below_limit): its highest sum, 127 W, every sample 127, gives lock.
      c_lock_mean_high_nrz_kp4 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && !cf_biphase && cf_kp_shift == 4'd4 &&
                   fv_win_err_sum_q == fv_mean_limit - 18'sd1
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_high_nrz_kp5 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && !cf_biphase && cf_kp_shift == 4'd5 &&
                   fv_win_err_sum_q == fv_mean_limit - 18'sd1
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_ceiling_nrz_kp6 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && !cf_biphase && cf_kp_shift == 4'd6 &&
                   fv_win_err_sum_q == fv_win_err_ceiling
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_high_biphase_kp4 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && cf_kp_shift == 4'd4 &&
                   fv_win_err_sum_q == fv_mean_limit - 18'sd1
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_high_biphase_kp5 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && cf_kp_shift == 4'd5 &&
                   fv_win_err_sum_q == fv_mean_limit - 18'sd1
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_high_biphase_kp6 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && cf_kp_shift == 4'd6 &&
                   fv_win_err_sum_q == fv_mean_limit - 18'sd1
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_low_nrz_kp3 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && !cf_biphase && cf_kp_shift == 4'd3 &&
                   fv_win_err_sum_q == 18'sd1 - fv_mean_limit
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_low_nrz_kp5 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && !cf_biphase && cf_kp_shift == 4'd5 &&
                   fv_win_err_sum_q == 18'sd1 - fv_mean_limit
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_low_nrz_kp6 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && !cf_biphase && cf_kp_shift == 4'd6 &&
                   fv_win_err_sum_q == 18'sd1 - fv_mean_limit
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_low_biphase_kp3 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && cf_kp_shift == 4'd3 &&
                   fv_win_err_sum_q == 18'sd1 - fv_mean_limit
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_low_biphase_kp5 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && cf_kp_shift == 4'd5 &&
                   fv_win_err_sum_q == 18'sd1 - fv_mean_limit
      ) && stat_lock == BS_LOCKED);
      c_lock_mean_low_biphase_kp6 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && cf_kp_shift == 4'd6 &&
                   fv_win_err_sum_q == 18'sd1 - fv_mean_limit
      ) && stat_lock == BS_LOCKED);
      // In lock, the half-bit margin against the out-of-phase bound: a window with the unlock
      // count and a lead of exactly -W/4, short of -(2 o + 2), keeps lock; one whose lead is
      // exactly -W/4 and -(2 o + 2) both, or exactly -(2 o + 2) beyond -W/4, is half a bit off
      // and loses it, counted.
      c_keeps_lock_at_margin :
      cover ($past(
          fv_judge && stat_lock == BS_LOCKED && cf_biphase && !fv_dropout &&
                   fv_win_inphase_q >= cf_unlock_count && fv_lead == -fv_margin &&
                   -fv_lead < fv_out_bound
      ) && stat_lock == BS_LOCKED);
      c_loss_at_margin_and_bound :
      cover ($past(
          fv_judge && stat_lock == BS_LOCKED && cf_biphase && !fv_dropout &&
                   fv_win_inphase_q >= cf_unlock_count && fv_lead == -fv_margin &&
                   -fv_lead == fv_out_bound
      ) && stat_lock == BS_ACQUIRE && stat_lock_losses != fv_losses_prev_q);
      c_loss_at_out_bound :
      cover ($past(
          fv_judge && stat_lock == BS_LOCKED && cf_biphase && !fv_dropout &&
                   fv_win_inphase_q >= cf_unlock_count && -fv_lead > fv_margin &&
                   -fv_lead == fv_out_bound
      ) && stat_lock == BS_ACQUIRE && stat_lock_losses != fv_losses_prev_q);
      c_mean_refused_kp6_biphase :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && fv_proven && fv_count_met &&
                   !fv_dropout && !fv_pullin && fv_prev_ok_q && cf_kp_shift >= 4'd6 &&
                   fv_win_err_sum_q == -fv_mean_limit &&
                   fv_win_err_sum_q != fv_win_err_floor
      ) && stat_lock == BS_ACQUIRE);
      // From kp 4, two windows: at kp 4 a lock from the first window past the span (W = 16: the
      // third), its predecessor a pull-in window that qualified; at kp 5 the same at W = 32 (the
      // second); at kp 4 a qualifying window past the span whose predecessor did not qualify
      // gives no lock (W = 16: the third), and the window after it, qualifying, locks (the
      // fourth); and the first window after a restart, with none before it, gives no lock at
      // kp 4 though it qualifies past the span (W = 64).
      c_lock_two_windows_kp4 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_kp_shift == 4'd4 && cf_lock_window == 2'd0 &&
                   fv_windows_q == 3'd3 && fv_prev_ok_q && fv_qualify
      ) && stat_lock == BS_LOCKED);
      c_lock_two_windows_kp5 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_kp_shift == 4'd5 && cf_lock_window == 2'd1 &&
                   fv_windows_q == 3'd2 && fv_prev_ok_q && fv_qualify
      ) && stat_lock == BS_LOCKED);
      c_prev_unqualified_no_lock :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_kp_shift == 4'd4 && cf_lock_window == 2'd0 &&
                   fv_windows_q == 3'd3 && !fv_prev_ok_q && fv_qualify && !fv_dropout
      ) && stat_lock == BS_ACQUIRE);
      c_lock_after_refused :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_kp_shift == 4'd4 && cf_lock_window == 2'd0 &&
                   fv_windows_q == 3'd4 && fv_prev_ok_q && fv_qualify
      ) && stat_lock == BS_LOCKED);
      c_first_window_no_lock_kp4 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_kp_shift == 4'd4 && cf_lock_window == 2'd2 &&
                   fv_windows_q == 3'd1 && fv_qualify && !fv_dropout
      ) && stat_lock == BS_ACQUIRE);
    end
  end
`endif

endmodule
