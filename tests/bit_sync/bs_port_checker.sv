// bs_port_checker.sv: bound checker of pcm_bit_sync's outputs and lock detector, written from the
// specification: the strobe two edges after each wrap and one per out_clk rise, out_bit and
// out_data loaded only with it, out_clk low from each strobe to two edges after the mid event, the
// strobe interval, the lock state against the checker's own windows, leads, error sums, pull-in
// count and dropout count, the losses once per loss and saturating; the formal harnesses'
// properties as SVA. Verilator builds only.

// verilator coverage_off
module bs_port_checker (
    input logic        clk,
    input logic        rs_rst_n,
    input logic        out_strobe,
    input logic        out_bit,
    input logic        out_clk,
    input logic        out_data,
    input logic        stat_lock,
    input logic [15:0] stat_lock_losses,
    input logic [31:0] cf_inc,
    input logic [ 3:0] cf_kp_shift,
    input logic        cf_biphase,
    input logic        lk_restart,
    input logic        restart,
    input logic        lf_tr_valid,
    input logic        lf_tr_inphase,
    input logic        lf_tr_mid,
    input logic        li_edge,
    input logic [31:0] nc_phase,
    input logic        nc_wrap,
    input logic        nc_mid,
    input logic [ 2:0] cf_code,
    input logic [ 1:0] cf_lock_window,
    input logic [ 7:0] cf_lock_count,
    input logic [ 7:0] cf_unlock_count,
    input logic [ 8:0] cf_dropout_bits,
    input logic        lk_flip
);
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;
  localparam logic ACQUIRE = 1'b0;
  localparam logic LOCKED = 1'b1;
  localparam logic [2:0] CODE_BIPHL = 3'd3;

  // Strobes since the last out_clk rise, counted from the first rise after reset.
  logic          ck_rise_seen;
  integer        ck_strobes;
  logic          ck_clk_prev;

  // ---------------------------------------------------------------- strobe interval
  // The strobe comes two edges after its wrap, so the interval from the strobe of the wrap W to
  // that of the next wrap W' is the cell's length L. A cell is checked when its steps and its
  // corrections all come from one sampled configuration: no sampling edge from W-2 to W'. The
  // step register takes a new increment into the NCO from the second edge after its sampling
  // edge, and the wrap residual at W is one step; a transition read in the clock that ends at a
  // sampling edge is measured with the old code's error range and its correction lands two edges
  // later, so one read at W-2 lands at W, the correction that starts the cell (one read at W-3
  // lands at W-1, before the wrap: it moves W, not the residual). lk_restart high in a clock
  // makes that clock's ending edge a sampling edge; ck_restart_hist[n] is lk_restart n+1 clocks
  // ago, so at a strobe [4], [3] and [2] are the edges W-2, W-1 and W of its wrap. The bound
  // takes the configuration and the lock state of the cell's own clocks, two clocks behind the
  // strobe: a sampling edge just after W' changes cf_* before it.
  logic   [ 4:0] ck_restart_hist;
  logic   [31:0] ck_inc_hist     [2];
  logic   [ 3:0] ck_kp_hist      [2];
  logic   [ 1:0] ck_biphase_hist;
  logic   [ 1:0] ck_lock_hist;
  logic   [63:0] ck_interval;
  logic          ck_strobe_seen;
  logic          ck_restarted;
  logic          ck_unlocked;
  logic          ck_rate_checked;
  // The bound, in exact 64-bit integers: s_min and s_max the least and most step, inc -+ inc/64
  // (the frequency term's clamp); P the largest proportional step, 2^-kp of the detector's range
  // (1/2 bit for the NRZ codes, 1/4 for Bi-phase) plus one unit of the ~e bias; K the most
  // corrections in one cell, two (NRZ) or three (Bi-phase) from transitions jittered by 1/8 bit
  // plus two from a two-sample glitch. The shortest cell has K + 1 corrections forward (one more
  // at the wrap that starts it) at s_max, the longest K back at s_min, each to one clock of
  // rounding: floor((2^32 - (K+1) P) / s_max) - 1 <= L <= floor((2^32 + K P) / s_min) + 1. A
  // Bi-phase cell with an unlocked clock may be cut by a half-bit flip: 2^31 in place of 2^32 in
  // the least. No other cell can be: a flip is requested only while acquiring a Bi-phase code,
  // and an acquisition restart drops one not yet applied. A least below 1 is no bound.
  longint        ck_inc_cell;
  longint        ck_step_min;
  longint        ck_step_max;
  longint        ck_pstep;
  longint        ck_corrections;
  longint        ck_least;
  longint        ck_most;

  always_comb begin
    // The history holds 0 only in the two clocks after reset, before any strobe: read as 1.
    ck_inc_cell = (ck_inc_hist[1] == 32'd0) ? 64'sd1 : longint'(ck_inc_hist[1]);
    ck_step_min = ck_inc_cell - (ck_inc_cell >>> 6);
    ck_step_max = ck_inc_cell + (ck_inc_cell >>> 6);
    ck_pstep = ((ck_biphase_hist[1] ? 64'sd1 <<< 30 : 64'sd1 <<< 31) >>> ck_kp_hist[1]) + 1;
    ck_corrections = ck_biphase_hist[1] ? 64'sd5 : 64'sd4;
    ck_least       = (((ck_biphase_hist[1] && ck_unlocked) ? 64'sd1 <<< 31 : 64'sd1 <<< 32) -
                      (ck_corrections + 1) * ck_pstep) / ck_step_max - 1;
    ck_most = ((64'sd1 <<< 32) + ck_corrections * ck_pstep) / ck_step_min + 1;
    ck_rate_checked = out_strobe && ck_strobe_seen && !ck_restarted && !ck_restart_hist[2];
  end

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      ck_rise_seen    <= 1'b0;
      ck_strobes      <= 0;
      ck_clk_prev     <= 1'b0;
      ck_restart_hist <= 5'd0;
      ck_inc_hist[0]  <= 32'd0;
      ck_inc_hist[1]  <= 32'd0;
      ck_kp_hist[0]   <= 4'd0;
      ck_kp_hist[1]   <= 4'd0;
      ck_biphase_hist <= 2'd0;
      ck_lock_hist    <= 2'd0;
      ck_interval     <= 64'd0;
      ck_strobe_seen  <= 1'b0;
      ck_restarted    <= 1'b0;
      ck_unlocked     <= 1'b0;
    end else begin
      ck_clk_prev <= out_clk;
      if (out_clk && !ck_clk_prev) begin
        ck_rise_seen <= 1'b1;
        ck_strobes   <= out_strobe ? 1 : 0;
      end else if (out_strobe) begin
        ck_strobes <= ck_strobes + 1;
      end
      ck_restart_hist <= {ck_restart_hist[3:0], lk_restart};
      ck_inc_hist[0]  <= cf_inc;
      ck_inc_hist[1]  <= ck_inc_hist[0];
      ck_kp_hist[0]   <= cf_kp_shift;
      ck_kp_hist[1]   <= ck_kp_hist[0];
      ck_biphase_hist <= {ck_biphase_hist[0], cf_biphase};
      ck_lock_hist    <= {ck_lock_hist[0], stat_lock};
      if (out_strobe) begin
        // The next cell starts at this strobe's wrap W: its clocks from W on, its sampling
        // edges from W-2 on.
        ck_strobe_seen <= 1'b1;
        ck_interval    <= 64'd1;
        ck_restarted   <= ck_restart_hist[4] || ck_restart_hist[3] || ck_restart_hist[2];
        ck_unlocked    <= !ck_lock_hist[1];
      end else begin
        ck_interval  <= ck_interval + 64'd1;
        ck_restarted <= ck_restarted || ck_restart_hist[2];
        ck_unlocked  <= ck_unlocked || !ck_lock_hist[1];
      end
    end
  end

  // A rise of out_clk comes after exactly one strobe since the rise before.
  a_one_strobe_per_rise :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_clk && !ck_clk_prev &&
                   ck_rise_seen |-> ck_strobes == 1);
  a_bit_with_strobe :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_bit != $past(out_bit) |-> out_strobe);
  a_data_with_strobe :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_data != $past(
      out_data
  ) |-> out_strobe);
  a_strobe_one_clock :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_strobe |=> !out_strobe);
  a_strobe_rate :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_rate_checked |->
                   longint'(ck_interval) <= ck_most &&
                   (ck_least < 1 || longint'(ck_interval) >= ck_least));
  a_losses_step :
  assert property (@(posedge clk) disable iff (!rs_rst_n) stat_lock_losses == $past(
      stat_lock_losses
  ) || stat_lock_losses == $past(
      stat_lock_losses
  ) + 16'd1);
  a_losses_saturate :
  assert property (@(posedge clk) disable iff (!rs_rst_n) $past(
      stat_lock_losses
  ) == COUNT_MAX |-> stat_lock_losses == COUNT_MAX);

  // ---------------------------------------------------------------- outputs and timing
  logic [1:0] ck_wrap_hist;
  logic [1:0] ck_mid_hist;
  logic       ck_out_up;

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      ck_wrap_hist <= 2'd0;
      ck_mid_hist  <= 2'd0;
      ck_out_up    <= 1'b0;
    end else begin
      ck_wrap_hist <= {ck_wrap_hist[0], nc_wrap};
      ck_mid_hist  <= {ck_mid_hist[0], nc_mid};
      ck_out_up    <= 1'b1;
    end
  end

  // One strobe per cell, on the outputs from W + 2; out_data the same bits as out_bit.
  a_strobe_after_wrap :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_strobe == ck_wrap_hist[1]);
  a_data_is_bit :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_data == out_bit);
  // out_clk low in each strobe clock, high two edges after the mid event, rising only then and
  // falling only with a strobe.
  a_clk_low_at_strobe :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_strobe |-> !out_clk);
  a_clk_rise :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_mid_hist[1] |-> out_clk);
  a_clk_rise_at_mid :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_out_up && out_clk && !ck_clk_prev |->
                   ck_mid_hist[1]);
  a_clk_fall_at_strobe :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_out_up && !out_clk && ck_clk_prev |->
                   out_strobe);

  // ---------------------------------------------------------------- lock detection
  // The checker's own windows, leads, error sums, pull-in count and dropout count from the
  // specification; the state, the sampling edges, the flip and the losses are checked at every
  // edge against them.
  localparam int PULLIN_TRANSITIONS = 32;
  localparam int SINCE_HOLD = 1000;
  logic              ck_lk_up;
  // A loss, or a dropout while acquiring, found at the last edge: this edge restarts acquisition.
  logic              ck_event;
  logic        [7:0] ck_seen;
  logic        [7:0] ck_inphase;
  logic        [7:0] ck_boundary;
  logic        [7:0] ck_mid;
  logic              ck_ended;
  logic        [7:0] ck_win_inphase;
  logic        [7:0] ck_win_boundary;
  logic        [7:0] ck_win_mid;
  logic        [8:0] ck_quiet;
  logic              ck_state;
  logic              ck_loss_prev;
  logic              ck_flip_exp;
  logic              ck_acq_restart;
  logic              ck_last;
  logic              ck_judge;
  logic        [7:0] ck_always;
  logic        [7:0] ck_other;
  logic signed [8:0] ck_lead;
  logic signed [8:0] ck_margin;
  // The out-of-phase count o = W - in-phase count and the lead no misclassing can make, 2 o + 2.
  int                ck_window;
  int                ck_out_phase;
  int                ck_lead_bound;
  logic              ck_proven;
  // Transitions counted since the last acquisition restart (held at SINCE_HOLD), and the ordinal
  // of the judged window's W-th transition among them: at most 32 makes it a pull-in window.
  int                ck_since;
  int                ck_win_ordinal;
  logic              ck_pullin;
  logic              ck_settled;
  // The judged window qualifies (in-phase count, mean within the limit, for Bi-phase the half
  // proven); whether the window judged before it since the same acquisition restart did, 0 when
  // none has been judged; from kp 4 lock needs both.
  logic              ck_qualify;
  logic              ck_prev_ok;
  logic              ck_two_windows;
  logic              ck_good;
  logic              ck_misaligned;
  logic              ck_poor;
  logic              ck_counted_event;
  logic              ck_dropout;
  logic              ck_loss;
  logic              ck_state_next;
  // Error samples and their window sum, kept as plain integers: the specification's 16-bit sum
  // cannot overflow (at most W = 128 samples of magnitude 128), so no wrap is modelled.
  longint            ck_err_phase;
  longint            ck_err_half_range;
  int                ck_err_now;
  int                ck_err_sample;
  int                ck_err_sum;
  int                ck_win_err_sum;
  int                ck_kp;
  // log2 of the factor that widens the limit from kp 6: 0 up to kp 5, 3 from kp 6.
  int                ck_mean_scale;
  int                ck_mean_limit;
  logic              ck_mean_ok;

  // floor(num / den) for den > 0: the error sample is truncated toward minus infinity.
  function automatic int floor_div(longint num, longint den);
    longint quotient = num / den;
    if (num % den != 0 && num < 0) quotient = quotient - 1;
    return int'(quotient);
  endfunction

  always_comb begin
    // Each transition's error sample, from the phase detector's error e at its li_edge clock with
    // the code in force in that clock: e is the phase as a signed number (NRZ codes, RNRZ-L,
    // half range 1/2 bit) or its bits 30 to 0 as a signed 31-bit number (Bi-phase, folded, half
    // range 1/4 bit), in units of 2^-32 bit, scaled so that the half range reads 128.
    ck_err_phase = cf_biphase ? longint'($signed(nc_phase[30:0])) : longint'($signed(nc_phase));
    ck_err_half_range = cf_biphase ? 64'sd1 <<< 30 : 64'sd1 <<< 31;
    ck_err_now = floor_div(ck_err_phase * 128, ck_err_half_range);
    // Lock needs the window's mean error strictly within 1/16 bit (NRZ codes, RNRZ-L) or 1/64 bit
    // (Bi-phase, whose fold lies 1/4 bit away): a mean sample within 16 or 8 of 128, the sum of W
    // samples within 16W or 8W either side, at every kp up to 5; from kp 6, above the recommended
    // gains, 8 times that (128W and 64W).
    ck_kp = (cf_kp_shift == 4'd0) ? 1 : int'(cf_kp_shift);
    ck_mean_scale = (ck_kp >= 6) ? 3 : 0;
    ck_mean_limit = ((cf_biphase ? 8 : 16) * (16 << cf_lock_window)) << ck_mean_scale;
    ck_mean_ok = ck_win_err_sum > -ck_mean_limit && ck_win_err_sum < ck_mean_limit;
    // The sampling edges: restart high, the first edge after the release, the edge after a loss
    // or a dropout while acquiring.
    ck_acq_restart = restart || !ck_lk_up || ck_event;
    // A transition at a sampling edge is not counted: the restart clears the window there.
    ck_last = !ck_acq_restart && lf_tr_valid && (ck_seen + 8'd1 == (8'd16 << cf_lock_window));
    ck_judge = ck_ended && !ck_acq_restart;
    // The class that always carries a transition: mid-cell for Bi-phase-L, the boundary for -M, -S.
    ck_always = (cf_code == CODE_BIPHL) ? ck_win_mid : ck_win_boundary;
    ck_other = (cf_code == CODE_BIPHL) ? ck_win_boundary : ck_win_mid;
    // The lead of the window and the half-bit margin W/4: the half is proven by a lead of at
    // least W/4 and half a bit off at a lead of at most -W/4, either also by at least 2 o + 2 in
    // magnitude (only an out-of-phase transition is classed against the wrong half, moving the
    // lead by 2, a stray by 1: data that gives both halves alike stays within 2 o + 1); in
    // between neither flip, nor lock, nor loss.
    ck_lead = $signed({1'b0, ck_always}) - $signed({1'b0, ck_other});
    ck_margin = $signed(9'd4 << cf_lock_window);
    ck_window = 16 << cf_lock_window;
    ck_out_phase = ck_window - int'(ck_win_inphase);
    ck_lead_bound = 2 * ck_out_phase + 2;
    ck_proven = ck_lead >= ck_margin && int'(ck_lead) >= ck_lead_bound;
    // A pull-in window: its W-th transition among the first 32 counted since the restart.
    ck_pullin = ck_win_ordinal <= PULLIN_TRANSITIONS;
    // A settled loop: the in-phase count for lock. Only such a window may ask for a flip (while
    // the loop pulls in, transitions near the quarter-bit border are classed either way); the
    // error sum plays no part in the flip.
    ck_settled = ck_win_inphase >= cf_lock_count;
    // A window qualifies with the in-phase count, the mean error near zero and, for Bi-phase, the
    // half proven: a loop whose frequency term still trails the line holds a standing phase error
    // that a lucky in-phase count can hide. Lock needs a qualifying window past the pull-in span
    // and, from kp 4, where the span is less than two time constants, the window judged before it
    // since the same restart qualifying too (a pull-in window may): a loop still sweeping through
    // the line's phase can ramp one window's errors through zero, not two. None is used in LOCKED.
    ck_qualify = ck_settled && ck_mean_ok && (!cf_biphase || ck_proven);
    ck_two_windows = ck_kp >= 4;
    ck_good = ck_qualify && !ck_pullin && (!ck_two_windows || ck_prev_ok);
    ck_misaligned = cf_biphase && ck_lead <= -ck_margin && -int'(ck_lead) >= ck_lead_bound;
    ck_poor = ck_win_inphase < cf_unlock_count || ck_misaligned;
    // Dropout: D counted events with no transition between them. The counted event lies half a
    // bit from the code's transitions in lock: the wrap for Bi-phase-L (a transition at every
    // mid-cell), the mid event for every other code. A transition (lf_tr_valid, the clock before
    // E+5) clears the count at the edge where an event of the same clock would be counted, and
    // that event is not; the D-th counted event finds the dropout.
    ck_counted_event = (cf_code == CODE_BIPHL) ? nc_wrap : nc_mid;
    ck_dropout = !ck_acq_restart && ck_counted_event && !lf_tr_valid &&
        ck_quiet + 9'd1 >= cf_dropout_bits;
    ck_loss = !ck_acq_restart && stat_lock == LOCKED && ((ck_judge && ck_poor) || ck_dropout);
    ck_state_next  = (ck_acq_restart || ck_loss) ? ACQUIRE :
        (stat_lock == ACQUIRE && ck_judge && ck_good && !ck_dropout) ? LOCKED : stat_lock;
  end

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      ck_lk_up        <= 1'b0;
      ck_event        <= 1'b0;
      ck_seen         <= 8'd0;
      ck_inphase      <= 8'd0;
      ck_boundary     <= 8'd0;
      ck_mid          <= 8'd0;
      ck_ended        <= 1'b0;
      ck_win_inphase  <= 8'd0;
      ck_win_boundary <= 8'd0;
      ck_win_mid      <= 8'd0;
      ck_quiet        <= 9'd0;
      ck_state        <= ACQUIRE;
      ck_loss_prev    <= 1'b0;
      ck_flip_exp     <= 1'b0;
      ck_err_sample   <= 0;
      ck_err_sum      <= 0;
      ck_win_err_sum  <= 0;
      ck_since        <= 0;
      ck_win_ordinal  <= 0;
      ck_prev_ok      <= 1'b0;
    end else begin
      ck_lk_up     <= 1'b1;
      ck_event     <= ck_loss || (ck_dropout && stat_lock == ACQUIRE);
      ck_state     <= ck_state_next;
      ck_loss_prev <= ck_loss;
      ck_flip_exp  <= ck_judge && stat_lock == ACQUIRE && ck_settled && ck_misaligned;
      ck_ended     <= ck_last;
      // The sample is read in the li_edge clock; the transition reaches the window in the next
      // (lf_tr_valid), where it is counted, or dropped by a sampling edge, with its classes.
      if (li_edge) ck_err_sample <= ck_err_now;
      // The pull-in count takes exactly the transitions the window counts.
      if (ck_acq_restart) ck_since <= 0;
      else if (lf_tr_valid && ck_since < SINCE_HOLD) ck_since <= ck_since + 1;
      if (ck_last) ck_win_ordinal <= ck_since + 1;
      // Every judged window, in either state, becomes the one before the next; a sampling edge
      // judges none and leaves none before the first window after it.
      if (ck_acq_restart) ck_prev_ok <= 1'b0;
      else if (ck_judge) ck_prev_ok <= ck_qualify;
      if (ck_acq_restart || ck_last) begin
        ck_seen     <= 8'd0;
        ck_inphase  <= 8'd0;
        ck_boundary <= 8'd0;
        ck_mid      <= 8'd0;
        ck_err_sum  <= 0;
      end else if (lf_tr_valid) begin
        ck_seen     <= ck_seen + 8'd1;
        ck_inphase  <= ck_inphase + {7'd0, lf_tr_inphase};
        ck_boundary <= ck_boundary + {7'd0, !lf_tr_mid};
        ck_mid      <= ck_mid + {7'd0, lf_tr_mid};
        ck_err_sum  <= ck_err_sum + ck_err_sample;
      end
      if (ck_last) begin
        ck_win_inphase  <= ck_inphase + {7'd0, lf_tr_inphase};
        ck_win_boundary <= ck_boundary + {7'd0, !lf_tr_mid};
        ck_win_mid      <= ck_mid + {7'd0, lf_tr_mid};
        ck_win_err_sum  <= ck_err_sum + ck_err_sample;
      end
      if (ck_acq_restart || lf_tr_valid || ck_dropout) ck_quiet <= 9'd0;
      else if (ck_counted_event) ck_quiet <= ck_quiet + 9'd1;
    end
  end

  a_sampling_edge :
  assert property (@(posedge clk) disable iff (!rs_rst_n) lk_restart == ck_acq_restart);
  // ACQUIRE to LOCKED only at a judged window past the pull-in span with the lock count, the error
  // sum within its limit (and the half proven), from kp 4 after a window that qualified too;
  // LOCKED to ACQUIRE at a restart, a poor window or a dropout.
  a_lock_state :
  assert property (@(posedge clk) disable iff (!rs_rst_n) stat_lock == ck_state);
  // Each lock on its own: from a judged window, never a pull-in window (at most 32 transitions
  // counted since the restart), always inside the mean limit and, for Bi-phase, with the half
  // proven beyond the out-of-phase bound; each flip from a window half a bit off beyond it.
  a_lock_at_judgement :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_lk_up && $past(
      stat_lock
  ) == ACQUIRE && stat_lock == LOCKED |-> $past(
      ck_judge
  ));
  a_no_lock_in_pullin :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_lk_up && $past(
      stat_lock
  ) == ACQUIRE && stat_lock == LOCKED |-> $past(
      ck_win_ordinal
  ) > PULLIN_TRANSITIONS);
  a_lock_needs_mean :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_lk_up && $past(
      stat_lock
  ) == ACQUIRE && stat_lock == LOCKED |-> $past(
      ck_mean_ok
  ));
  // From kp 4 a lock comes only from a window whose predecessor since the same restart qualified,
  // so never from the first window after a restart.
  a_lock_two_windows :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_lk_up && $past(
      stat_lock
  ) == ACQUIRE && stat_lock == LOCKED && $past(
      ck_two_windows
  ) |-> $past(
      ck_prev_ok
  ));
  // The lock harness's boundary properties: a window whose error sum is exactly L or -L, or one
  // judged with exactly 32 transitions counted since the restart, gives no lock; from kp 6 no NRZ
  // window reaches L - 1 (W samples of at most 127 against 128 W).
  a_no_lock_at_limit :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_lk_up && $past(
      ck_judge && stat_lock == ACQUIRE &&
          (ck_win_err_sum == ck_mean_limit || ck_win_err_sum == -ck_mean_limit)
  ) |-> stat_lock == ACQUIRE);
  a_no_lock_at_span_end :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_lk_up && $past(
      ck_judge && stat_lock == ACQUIRE && ck_win_ordinal == PULLIN_TRANSITIONS
  ) |-> stat_lock == ACQUIRE);
  a_nrz_kp6_below_limit :
  assert property (@(posedge clk) disable iff (!rs_rst_n)
      ck_judge && !cf_biphase && ck_kp >= 6 |-> ck_win_err_sum < ck_mean_limit - 1);
  a_lock_half_proven :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_lk_up && $past(
      stat_lock
  ) == ACQUIRE && stat_lock == LOCKED && $past(
      cf_biphase
  ) |-> $past(
      ck_proven
  ));
  a_flip_half_off :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_lk_up && lk_flip |-> $past(
      ck_misaligned
  ));
  // One flip, in the clock after an acquiring window with the in-phase count for lock found the
  // NCO half a bit off.
  a_flip :
  assert property (@(posedge clk) disable iff (!rs_rst_n) lk_flip == ck_flip_exp);
  a_restart_drops_lock :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_lk_up && $past(
      restart
  ) |-> stat_lock == ACQUIRE);
  // Losses: LOCKED to ACQUIRE other than by restart, once each.
  a_loss_counted :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_lk_up |-> stat_lock_losses == $past(
      stat_lock_losses
  ) + 16'($past(
      stat_lock
  ) == LOCKED && stat_lock == ACQUIRE && !$past(
      restart
  ) && $past(
      stat_lock_losses
  ) != COUNT_MAX));
  a_loss_at_loss :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_lk_up |-> stat_lock_losses == $past(
      stat_lock_losses
  ) + 16'(ck_loss_prev && $past(
      stat_lock_losses
  ) != COUNT_MAX));

endmodule
