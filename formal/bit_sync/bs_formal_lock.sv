// bs_formal_lock.sv: formal harness for bs_lock from reset, every input free: the classed
// transitions, the wrap and mid events and the sampled configuration, which changes only after a
// sampling edge (bs_formal_config proves that). The harness keeps its own windows, half-bit lead
// and dropout count from the specification ("Lock detection", "Bi-phase half-bit ambiguity",
// "Reset and restart") and checks the lock state, the sampling edges, the flip and the losses.
module bs_formal_lock (
    input wire       clk,
    input wire       rst_n,
    input wire       restart,
    input wire       lf_tr_valid,
    input wire       lf_tr_inphase,
    input wire       lf_tr_mid,
    input wire       nc_wrap,
    input wire       nc_mid,
    input wire [2:0] cf_code,
    input wire       cf_biphase,
    input wire [1:0] cf_lock_window,
    input wire [7:0] cf_lock_count,
    input wire [7:0] cf_unlock_count,
    input wire [8:0] cf_dropout_bits
);
  `include "bs_defs.vh"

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
      .nc_wrap         (nc_wrap),
      .nc_mid          (nc_mid),
      .cf_code         (cf_code),
      .cf_biphase      (cf_biphase),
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
  // The open window: transitions, in-phase ones and the two Bi-phase classes.
  reg         [ 7:0] fv_seen_q;
  reg         [ 7:0] fv_inphase_q;
  reg         [ 7:0] fv_boundary_q;
  reg         [ 7:0] fv_mid_q;
  // The window that ended at the last edge, judged at this one.
  reg                fv_ended_q;
  reg         [ 7:0] fv_win_inphase_q;
  reg         [ 7:0] fv_win_boundary_q;
  reg         [ 7:0] fv_win_mid_q;
  // Counted events (wraps for Bi-phase-L, mid events otherwise) since the last transition,
  // restart or dropout.
  reg         [ 8:0] fv_quiet_q;
  // Cover bookkeeping: a mid event with no transition in its clock since the count was cleared.
  reg                fv_mid_between_q;
  // What this edge must show, worked out at the last one.
  reg                fv_state_q;
  reg                fv_loss_q;
  reg                fv_flip_q;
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
  wire signed [ 9:0] fv_lead;
  wire signed [ 9:0] fv_margin;
  wire               fv_proven;
  wire               fv_misaligned;
  wire               fv_unproven;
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
  // The lead is its count less the other's; the half-bit margin is W/4. A lead of at least the
  // margin proves the half, one of at most minus the margin finds the NCO half a bit off, and
  // one in between leaves the half unproven (no flip, no lock, no loss).
  assign fv_always = (cf_code == BS_CODE_BIPHL) ? fv_win_mid_q : fv_win_boundary_q;
  assign fv_other = (cf_code == BS_CODE_BIPHL) ? fv_win_boundary_q : fv_win_mid_q;
  assign fv_lead = $signed({2'b00, fv_always}) - $signed({2'b00, fv_other});
  assign fv_margin = $signed({2'b00, fv_window / 8'd4});
  assign fv_proven = fv_lead >= fv_margin;
  assign fv_misaligned = cf_biphase && fv_lead <= -fv_margin;
  assign fv_unproven = cf_biphase && !fv_proven && !fv_misaligned;
  // The in-phase count for lock: a settled loop, whose classes a flip may be taken from.
  assign fv_settled = fv_win_inphase_q >= cf_lock_count;
  assign fv_good = fv_settled && (!cf_biphase || fv_proven);
  assign fv_poor = fv_win_inphase_q < cf_unlock_count || fv_misaligned;
  // The flip: an acquiring window half a bit off, with the in-phase count for lock.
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
      fv_ended_q        <= 1'b0;
      fv_win_inphase_q  <= 8'd0;
      fv_win_boundary_q <= 8'd0;
      fv_win_mid_q      <= 8'd0;
      fv_quiet_q        <= 9'd0;
      fv_mid_between_q  <= 1'b0;
      fv_state_q        <= BS_ACQUIRE;
      fv_loss_q         <= 1'b0;
      fv_flip_q         <= 1'b0;
      fv_lock_prev_q    <= BS_ACQUIRE;
      fv_restart_prev_q <= 1'b0;
      fv_losses_prev_q  <= 16'd0;
    end else begin
      fv_up_q           <= 1'b1;
      fv_event_q        <= fv_loss || (fv_dropout && stat_lock == BS_ACQUIRE);
      fv_state_q        <= fv_state_next;
      fv_loss_q         <= fv_loss;
      fv_flip_q         <= fv_flip_due;
      fv_lock_prev_q    <= stat_lock;
      fv_restart_prev_q <= restart;
      fv_losses_prev_q  <= stat_lock_losses;
      fv_ended_q        <= fv_last;
      if (fv_restart || fv_last) begin
        fv_seen_q     <= 8'd0;
        fv_inphase_q  <= 8'd0;
        fv_boundary_q <= 8'd0;
        fv_mid_q      <= 8'd0;
      end else if (lf_tr_valid) begin
        fv_seen_q     <= fv_seen_q + 8'd1;
        fv_inphase_q  <= fv_inphase_q + {7'd0, lf_tr_inphase};
        fv_boundary_q <= fv_boundary_q + {7'd0, !lf_tr_mid};
        fv_mid_q      <= fv_mid_q + {7'd0, lf_tr_mid};
      end
      if (fv_last) begin
        fv_win_inphase_q  <= fv_inphase_q + {7'd0, lf_tr_inphase};
        fv_win_boundary_q <= fv_boundary_q + {7'd0, !lf_tr_mid};
        fv_win_mid_q      <= fv_mid_q + {7'd0, lf_tr_mid};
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
      // ACQUIRE to LOCKED only at a judged window with the lock count (and the half proven);
      // LOCKED to ACQUIRE at a restart, a poor window or a dropout.
      a_state : assert (stat_lock == fv_state_q);
      // One flip, in the clock after an acquiring window with the in-phase count for lock found
      // the NCO half a bit off.
      a_flip : assert (lk_flip == fv_flip_q);
    end
    if (rst_n && fv_up_q) begin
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
      a_window_ended : assert (u_lock.lk_win_done_q == fv_ended_q);
      a_window_judged :
      assert (!fv_ended_q || (u_lock.lk_win_inphase_q == fv_win_inphase_q &&
                              u_lock.lk_win_boundary_q == fv_win_boundary_q &&
                              u_lock.lk_win_mid_q == fv_win_mid_q));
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
      a_restart_due : assert (u_lock.lk_event_q == fv_event_q);
    end
    if (!rst_n) begin
      a_reset_state : assert (stat_lock == BS_ACQUIRE && stat_lock_losses == 16'd0 && !lk_flip);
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
      c_flip : cover (lk_flip);
      c_loss_window : cover (stat_lock_losses == 16'd1 && $past(fv_judge));
      c_loss_dropout : cover (stat_lock_losses == 16'd1 && $past(fv_dropout));
      c_dropout_acquire : cover ($past(fv_dropout) && $past(stat_lock) == BS_ACQUIRE);
      // A dropout while acquiring at the edge of a window that would give lock: no lock.
      c_dropout_over_lock :
      cover ($past(fv_dropout && fv_judge && fv_good) && $past(stat_lock) == BS_ACQUIRE);
      c_restart_in_lock : cover ($past(restart) && $past(stat_lock) == BS_LOCKED);
      // The half-bit margin: a window with enough in phase and a lead just short of W/4 gives no
      // lock, one with a lead just short of -W/4 no flip; a lead of exactly W/4 gives lock. A
      // window's lead is even (its two classes add up to W), so just short is 2 short.
      c_half_unproven :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && fv_unproven && !fv_dropout &&
                   fv_win_inphase_q >= cf_lock_count && fv_lead == fv_margin - 10'sd2
      ) && stat_lock == BS_ACQUIRE);
      c_half_unproven_no_flip :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && fv_unproven && fv_lead == 10'sd2 - fv_margin
      ) && !lk_flip);
      c_half_at_margin :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && cf_biphase && fv_lead == fv_margin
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
      // An acquiring window half a bit off, one in-phase transition short of the lock count: no
      // flip, no lock.
      c_off_unsettled_no_flip :
      cover ($past(
          fv_judge && stat_lock == BS_ACQUIRE && fv_misaligned && !fv_dropout &&
                   cf_lock_count != 8'd0 && fv_win_inphase_q == cf_lock_count - 8'd1
      ) && !lk_flip && stat_lock == BS_ACQUIRE);
      // A Bi-phase-L dropout in lock counted in wraps, D of 2 or more, with mid events between
      // them that are not counted: the D-th wrap finds it on an edge without a mid event.
      c_dropout_biphase_l_wraps :
      cover ($past(
          fv_dropout && cf_code == BS_CODE_BIPHL && !nc_mid && stat_lock == BS_LOCKED &&
                   cf_dropout_bits >= 9'd2 && fv_mid_between_q
      ) && stat_lock == BS_ACQUIRE);
    end
  end

endmodule
