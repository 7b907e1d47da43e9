// bs_formal_lock.sv: formal harness for bs_lock from reset, every input free: the classed
// transitions and their error samples, the cell events and the sampled configuration, changed only
// after a sampling edge (bs_formal_config proves that). Keeps its own windows, error sums, lead and
// dropout count, with the out-of-phase bound of the half-bit lead and the pull-in span, from the
// specification ("Lock detection", "Bi-phase half-bit ambiguity") and checks the lock state, the
// sampling edges, the flip and the losses.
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
  // The specification's mean limit per transition of the window at kp 3, in sample units: 16 for
  // the NRZ codes and RNRZ-L, 8 for Bi-phase, whose fold lies 1/4 bit away.
  localparam [4:0] FV_MEAN_PER_TR_NRZ = 5'd16;
  localparam [4:0] FV_MEAN_PER_TR_BIPH = 5'd8;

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
  wire        [ 1:0] fv_mean_shift;
  wire        [ 4:0] fv_mean_per_tr;
  wire        [17:0] fv_mean_base;
  wire signed [17:0] fv_mean_limit;
  wire signed [17:0] fv_err_floor;
  wire signed [17:0] fv_err_ceiling;
  wire signed [17:0] fv_win_err_floor;
  wire signed [17:0] fv_win_err_ceiling;
  wire               fv_count_met;
  wire               fv_mean_ok;
  wire               fv_good;
  wire               fv_poor;
  wire               fv_settled;
  wire               fv_flip_due;
  wire               fv_counted_event;
  wire               fv_event_counted;
  wire               fv_dropout;
  wire               fv_loss;
  wire               fv_state_next;

  // The sampling edges: restart high, the first edge after the release, and the edge after a loss
  // or a dropout while acquiring ("Lock detection": the edge after the one that finds it).
  assign fv_restart = restart || !fv_up_q || fv_event_q;
  assign fv_window = 8'd16 << cf_lock_window;
  // A transition at a sampling edge is not counted: the restart clears the window there.
  assign fv_last = !fv_restart && lf_tr_valid && (fv_seen_q + 8'd1 == fv_window);
  assign fv_judge = fv_ended_q && !fv_restart;
  // The class that always carries a transition: mid-cell for Bi-phase-L, the boundary for -M, -S.
  // The lead is its count less the other's; the half-bit margin is W/4. With o = W - the in-phase
  // count, a lead of at least the margin and at least 2 o + 2 proves the half, one of at most
  // minus the margin and at most -(2 o + 2) finds the NCO half a bit off, and any other leaves
  // the half unproven (no flip, no lock, no loss). The out-of-phase bound: only an out-of-phase
  // transition is classed against the wrong half, moving the lead by 2 (a stray by 1), so data
  // that gives both halves alike keeps |lead| <= 2 o + 1.
  assign fv_always = (cf_code == BS_CODE_BIPHL) ? fv_win_mid_q : fv_win_boundary_q;
  assign fv_other = (cf_code == BS_CODE_BIPHL) ? fv_win_boundary_q : fv_win_mid_q;
  assign fv_lead = $signed({3'b000, fv_always}) - $signed({3'b000, fv_other});
  assign fv_margin = $signed({3'b000, fv_window / 8'd4});
  assign fv_out_phase = fv_window - fv_win_inphase_q;
  assign fv_out_bound = $signed({2'b00, fv_out_phase, 1'b0}) + 11'sd2;
  assign fv_proven = fv_lead >= fv_margin && fv_lead >= fv_out_bound;
  assign fv_misaligned = cf_biphase && fv_lead <= -fv_margin && -fv_lead >= fv_out_bound;
  assign fv_unproven = cf_biphase && !fv_proven && !fv_misaligned;
  // The pull-in span: the first 32 transitions after a sampling edge, counted as the windows
  // count them. A window whose W-th transition is among them, the judged window's number times W
  // being at most 32, is a pull-in window: it never gives lock (W = 16: the first two windows,
  // W = 32: the first, W >= 64: none). It may flip, and in lock the span plays no part.
  assign fv_ended_count = {3'b000, fv_window} * {8'd0, fv_windows_q};
  assign fv_pullin = fv_ended_count <= FV_PULLIN_SPAN;
  // Each transition's error sample is a signed 8-bit number; the window sums them. Lock needs the
  // window's mean proportional step, Kp times its mean error, within 1/64 (NRZ codes, RNRZ-L) or
  // 1/128 (Bi-phase) of the detector's half range (128 sample units): a sum strictly within
  // -L .. L, L = 16 W 2^(kp-3) or 8 W 2^(kp-3), kp taken as 3 below 3 and as 6 above 6. The
  // family is the judging edge's, which is the window's: the configuration changes only at a
  // sampling edge, and that clears the window.
  assign fv_err_sample = $signed(lf_tr_err);
  assign fv_err_sum_next = fv_err_sum_q + fv_err_sample;
  assign fv_mean_shift = (cf_kp_shift <= 4'd3) ? 2'd0 : (cf_kp_shift >= 4'd6) ? 2'd3 :
      2'(cf_kp_shift - 4'd3);
  assign fv_mean_per_tr = cf_biphase ? FV_MEAN_PER_TR_BIPH : FV_MEAN_PER_TR_NRZ;
  assign fv_mean_base = {10'd0, fv_window} * {13'd0, fv_mean_per_tr};
  assign fv_mean_limit = $signed(fv_mean_base) <<< fv_mean_shift;
  assign fv_mean_ok = fv_win_err_sum_q > -fv_mean_limit && fv_win_err_sum_q < fv_mean_limit;
  // A settled window has the in-phase count for lock: only such a window has its classes read for
  // a flip, whatever its error sum and the pull-in span. Lock needs it settled, inside the mean
  // limit, past the pull-in span and, for Bi-phase, with the half proven.
  assign fv_count_met = fv_win_inphase_q >= cf_lock_count;
  assign fv_settled = fv_count_met;
  assign fv_good = fv_settled && fv_mean_ok && (!cf_biphase || fv_proven) && !fv_pullin;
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
      // ACQUIRE to LOCKED only at a judged settled window inside the mean limit (with the half
      // proven for Bi-phase); LOCKED to ACQUIRE at a restart, a poor window or a dropout.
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
      c_half_unproven :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && fv_unproven && !fv_dropout && fv_mean_ok &&
                   !fv_pullin && fv_win_inphase_q >= cf_lock_count && fv_lead == fv_margin - 11'sd2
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
                   !fv_pullin && !fv_dropout && fv_lead >= fv_margin &&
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
                   fv_count_met && fv_mean_ok && (!cf_biphase || fv_proven) && !fv_dropout
      ) && stat_lock == BS_ACQUIRE);
      c_pullin_refused_w32 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_lock_window == 2'd1 && fv_windows_q == 3'd1 &&
                   fv_count_met && fv_mean_ok && (!cf_biphase || fv_proven) && !fv_dropout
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
      // The mean limit, exclusive, per family and scaled with kp: an acquiring window past the
      // pull-in span with the in-phase count (and, Bi-phase, the half proven) whose sum is
      // exactly L (NRZ, kp 5: L = 64 W) or -L (Bi-phase, kp 3 or below: L = 8 W) gives no lock;
      // one at L - 1 (kp 3 or below: L = 16 W NRZ, 8 W Bi-phase) or -L + 1 (kp 4: L = 32 W NRZ,
      // 16 W Bi-phase) gives lock, in each family.
      c_mean_refused_nrz :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && !cf_biphase && fv_count_met && !fv_dropout &&
                   !fv_pullin && cf_kp_shift == 4'd5 && fv_win_err_sum_q == fv_mean_limit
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
      // whose sum is -64 W, its samples not all -128, is refused.
      c_mean_refused_kp6 :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && !cf_biphase && fv_count_met && !fv_dropout &&
                   !fv_pullin && cf_kp_shift >= 4'd6 && fv_win_err_sum_q == -fv_mean_limit
      ) && stat_lock == BS_ACQUIRE);
      c_mean_refused_kp6_biphase :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && fv_proven && fv_count_met &&
                   !fv_dropout && !fv_pullin && cf_kp_shift >= 4'd6 &&
                   fv_win_err_sum_q == -fv_mean_limit &&
                   fv_win_err_sum_q != fv_win_err_floor
      ) && stat_lock == BS_ACQUIRE);
    end
  end
`endif

endmodule
