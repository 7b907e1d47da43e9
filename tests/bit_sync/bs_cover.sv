// bs_cover.sv: cover properties of the bit synchronizer's test plan, one label each, written from
// the specification ("Test plan", "Lock detection", "Configuration", "Line input", "NCO and bit
// timing", "Phase detector", "Loop filter", "Bit decision", "Bi-phase half-bit ambiguity", "Reset
// and restart"), seen from the ports of pcm_bit_sync and the nets between its units. Bound by
// bs_cover_bind.sv in Verilator builds; a point counts when any test hits it (coverage_report.sh).
module bs_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        rs_rst_n,
    input logic        restart,
    input logic [ 2:0] cfg_line_code,
    input logic [31:0] cfg_nco_inc,
    input logic [ 3:0] cfg_kp_shift,
    input logic [ 3:0] cfg_ki_shift,
    input logic [ 1:0] cfg_lock_window,
    input logic [ 7:0] cfg_lock_count,
    input logic [ 7:0] cfg_unlock_count,
    input logic [ 7:0] cfg_dropout_bits,
    input logic        stat_lock,
    input logic [15:0] stat_lock_losses,
    input logic [31:0] stat_freq_offset,
    // Line input
    input logic        li_sync,
    input logic [ 1:0] li_hist_q,
    input logic        li_level,
    input logic        li_edge,
    // NCO and sampled configuration
    input logic [31:0] nc_phase,
    input logic [31:0] nc_step,
    input logic        nc_wrap,
    input logic        nc_mid,
    input logic        nc_flip,
    input logic [ 2:0] cf_code,
    input logic        cf_biphase,
    input logic [ 3:0] cf_kp_shift,
    input logic [31:0] cf_inc,
    input logic [31:0] cf_freq_limit,
    input logic [ 1:0] cf_lock_window,
    input logic [ 7:0] cf_lock_count,
    input logic [ 7:0] cf_unlock_count,
    input logic [ 8:0] cf_dropout_bits,
    // Lock detector: sampling edge, half-bit flip, the judged window's counts
    input logic        lk_restart,
    input logic        lk_flip,
    input logic        lk_win_done_q,
    input logic [ 7:0] lk_win_inphase_q,
    input logic [ 7:0] lk_win_boundary_q,
    input logic [ 7:0] lk_win_mid_q
);
  localparam logic [2:0] NRZL = 3'd0;
  localparam logic [2:0] NRZM = 3'd1;
  localparam logic [2:0] NRZS = 3'd2;
  localparam logic [2:0] BIPHL = 3'd3;
  localparam logic [2:0] BIPHM = 3'd4;
  localparam logic [2:0] BIPHS = 3'd5;
  localparam logic [2:0] RNRZL = 3'd6;
  localparam logic [2:0] RESERVED = 3'd7;
  localparam logic [31:0] INC_MIN = 32'h0000_2000;
  localparam logic [31:0] INC_MAX_NRZ = 32'h2000_0000;
  localparam logic [31:0] INC_MAX_BIPHASE = 32'h1000_0000;
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;
  // The test plan's long run, in bit times between the two transitions that bound it.
  localparam logic [31:0] LONG_RUN_BITS = 32'd64;
  localparam logic [8:0] QUIET_MAX = 9'd511;
  localparam logic [63:0] HALF_TURN = 64'h0000_0000_8000_0000;
  localparam integer CFG_W = 3 + 32 + 4 + 4 + 2 + 8 + 8 + 8;
  // Lock's limit on a window's error sum, L = 16 W error-sample units for the NRZ codes and
  // RNRZ-L, 8 W for Bi-phase (the detector's half range is 128), up to kp 5; 8 times that from kp
  // 6. The upper quarter of the range it allows starts at 3L/4.
  localparam integer MEAN_LIMIT_PER_TR_NRZ = 16;
  localparam integer MEAN_LIMIT_PER_TR_BIPHASE = 8;
  localparam logic [3:0] KP_WIDE_LIMIT = 4'd6;
  localparam logic [1:0] WIDE_LIMIT_SHIFT = 2'd3;
  // From kp 4 lock also needs the window judged before, since the same restart, to qualify; the
  // points on that rule take kp 4 and 5, the recommended gains where it applies.
  localparam logic [3:0] KP_TWO_WINDOWS = 4'd4;
  localparam logic [3:0] KP_RECOMMENDED_MAX = 4'd5;
  // The pull-in span: the first 32 transitions counted after an acquisition restart.
  localparam logic [5:0] PULLIN_TRANSITIONS = 6'd32;
  // In lock the integral shift is at least ceil((kp + 13) / 2); both shifts are capped at 31.
  localparam integer KI_FLOOR_BASE = 13;
  localparam integer SHIFT_CAP = 31;
  // The frequency term's clamp: +-inc/64.
  localparam integer FREQ_LIMIT_SHIFT = 6;

  // L: the leading zeros of the sampled increment (2^L < 2^32/inc <= 2^(L+1)).
  function automatic int lead_zeros(logic [31:0] value);
    lead_zeros = 32;
    for (int i = 0; i < 32; i++) if (value[i]) lead_zeros = 31 - i;
  endfunction

  // f := clamp(f + step, inc/64), the step the shifted ~e.
  function automatic logic [31:0] freq_next(logic [31:0] freq, logic [31:0] step, logic [31:0] inc);
    longint sum;
    longint limit;
    sum   = longint'($signed(freq)) + longint'($signed(step));
    limit = longint'({32'd0, inc >> FREQ_LIMIT_SHIFT});
    if (sum > limit) sum = limit;
    else if (sum < -limit) sum = -limit;
    freq_next = 32'(sum);
  endfunction

  logic [CFG_W-1:0] cv_cfg;
  logic [      8:0] cv_window;
  logic             cv_lock_rise;
  logic             cv_loss;
  logic             cv_judge;
  logic             cv_cfg_biphase;
  logic [     31:0] cv_run_bits;  // the run ended by this clock's transition, in bit times
  logic [      9:0] cv_always;  // the judged window's count of the half that always has one
  logic [      9:0] cv_other;
  logic [      9:0] cv_margin;  // the half-bit margin, W/4
  logic             cv_unproven;  // the judged window's lead strictly between -W/4 and W/4
  logic [      9:0] cv_bound;  // 2o + 2, o the judged window's transitions out of phase
  logic             cv_proven;  // its lead at least W/4 and at least 2o + 2: the half proven
  logic             cv_off_bound;  // its lead at most -W/4 and -(2o + 2): half a bit off
  logic             cv_pullin;  // it ends within the pull-in span: a pull-in window
  logic             cv_acq_judge;  // a Bi-phase window judged while acquiring
  logic             cv_settled;  // the judged window has the in-phase count for lock
  logic [      1:0] cv_mean_shift;  // log2 of the limit's widening, from the sampled kp
  logic             cv_mean_ok;  // the judged window's error sum strictly within -L..L
  logic             cv_mean_near;  // the judged window's error sum of magnitude 3L/4 or more
  logic             cv_mean_wide;  // ... of magnitude L at kp 3 or more: outside that limit
  logic             cv_half_ok;  // NRZ, or the judged Bi-phase window's half proven
  logic             cv_qualify;  // the judged window qualifies: in-phase count, sum, half
  logic             cv_pair_kp;  // the sampled kp is 4 or 5: lock takes two windows
  logic             cv_pair_met;  // kp below 4, or the window judged before qualified
  logic             cv_off;  // the judged window's lead at most -W/4
  logic             cv_count_event;  // the dropout's counted event: a wrap for Bi-phase-L, else mid
  logic [CFG_W-1:0] cv_cfg_q;  // the ports at the last sampling edge
  logic             cv_code7_q;  // code 7 at the last sampling edge
  logic             cv_up_q;  // an edge since the reset release
  logic             cv_lock_prev_q;
  logic             cv_restart_prev_q;
  logic [     15:0] cv_losses_prev_q;
  logic             cv_tr_q;  // li_edge at the last edge: the transition reaches the count now
  logic [      8:0] cv_quiet_q;  // counted events since the line's last transition, saturating
  logic [     63:0] cv_run_phase_q;  // NCO steps (inc plus f) since the line's last transition
  logic             cv_run_locked_q;  // stat_lock in every clock since the last transition
  logic             cv_run_began_q;  // stat_lock at the last transition
  logic             cv_run_dropped_q;  // a loss by dropout since the last transition
  logic [      8:0] cv_run_dropout_q;  // the dropout count at the last transition
  logic             cv_wrap_prev_q;  // nc_wrap and nc_mid at the edge before
  logic             cv_mid_prev_q;
  logic             cv_flip_first_q;  // a flip applied at the last edge, two after a wrap
  logic             cv_flip_second_q;  // a flip applied at the last edge, two after a mid event
  logic             cv_unproven_q;  // the last edge judged an unproven window, counts and mean in
  logic             cv_proven_q;  // the last edge judged a lead of W/4 and the rest for lock
  logic             cv_bound_q;  // ... a lead of 2o + 2 above W/4 and the rest for lock
  logic             cv_short_q;  // ... a lead from W/4 up to 2o + 1 and the rest for lock
  logic             cv_off_q;  // the last edge judged a lead of -W/4, 2o + 2 at most W/4
  logic             cv_off_short_q;  // ... a lead from -W/4 down to -(2o + 1), enough in phase
  logic             cv_off_unsettled_q;  // the last edge judged half a bit off, too few in phase
  logic             cv_flip_wait_q;  // a flip requested and not yet applied
  logic             cv_unproven_lock_q;  // the last edge judged an unproven window in lock
  logic             cv_line_seen_q;  // a transition since the last sampling edge
  logic             cv_flipped_q;  // a half-bit flip since the last sampling edge
  logic             cv_poor_judge_q;  // in lock, a window judged below the unlock count
  logic             cv_change_in_lock_q;  // a port changed while locked, over a cell end
  logic [      5:0] cv_since_q;  // transitions counted since the last sampling edge, up to 33
  logic             cv_prev_seen_q;  // a window judged since the last sampling edge
  logic             cv_prev_ok_q;  // ... and the last one judged qualified
  logic             cv_prev_pullin_q;  // ... and the last one judged was a pull-in window
  // Lock's error sum: each transition's error sample, summed over the window as the lock detector
  // counts it (cleared at each sampling edge and window end).
  byte              cv_err_sample;  // this clock's phase read as a transition's error sample
  byte              cv_err_q;  // the error sample of the transition in cv_tr_q
  logic [      8:0] cv_tr_count_q;  // transitions of the open window
  int               cv_err_acc_q;  // their error sum
  int               cv_win_err_q;  // the error sum of the last window to end
  int               cv_mean_limit;  // L
  int               cv_mean_near_limit;  // 3L/4
  int               cv_mean_per_tr;  // 16 for the NRZ codes and RNRZ-L, 8 for Bi-phase
  int               cv_mean_kp3_limit;  // L at kp 3: 16W NRZ, 8W Bi-phase
  logic             cv_refused_q;  // the last edge judged, acquiring, the counts with the sum out
  logic             cv_flip_wide_q;  // ... a Bi-phase window half a bit off with the sum out
  logic             cv_pullin_q;  // ... a pull-in window with the rest for lock
  logic             cv_pullin_flip_q;  // ... a pull-in window half a bit off, enough in phase
  logic             cv_near_q;  // ... a sum within but of magnitude 3L/4 or more
  logic             cv_kp_wide_q;  // ... at kp 6 or more, a sum within L, not within L at kp 3
  logic             cv_two_q;  // ... at kp 4 or 5, a window for lock after one that qualified
  logic             cv_first_of_two_q;  // ... one qualifying past the span after one that did not
  logic             cv_pair_pullin_q;  // ... the first window for lock, after a qualifying pull-in
  // Bi-phase bit decision: each half cell's sum over its counted band (bits 30 and 29 of the phase
  // at the middle of the clock differ) and over every sample, and whether a sample outside the
  // band was high or low.
  logic [     30:0] cv_centre;  // the phase at the middle of this clock, bits 30 to 0
  logic             cv_counted;  // this clock's sample lies in the counted band
  logic             cv_half_start;  // this clock's sample is the first of a new half cell
  int               cv_level;  // this clock's sample as +1 or -1
  int               cv_band_q;  // the open half: counted sum
  int               cv_full_q;  // ... sum over every sample
  logic             cv_out_high_q;  // ... a high sample outside the band
  logic             cv_out_low_q;  // ... a low sample outside the band
  logic             cv_half_lock_q;  // ... stat_lock in each of its clocks
  int               cv_h1_band_q;  // the first half of the current cell, closed at its mid event
  int               cv_h1_full_q;
  logic             cv_h1_high_q;
  logic             cv_h1_low_q;
  logic             cv_h1_lock_q;
  int               cv_h2_band_q;  // the second half of the cell before, closed at the wrap
  int               cv_h2_full_q;
  logic             cv_h2_high_q;
  logic             cv_h2_low_q;
  logic             cv_h2_lock_q;
  int               cv_b_band;  // the half that a decision at this wrap weighs against the first
  int               cv_b_full;
  logic             cv_b_high;
  logic             cv_b_low;
  logic             cv_b_lock;
  logic             cv_decide;  // the decision at this wrap, from the counted sums
  logic             cv_excluded_q;  // the last wrap decided in lock with a wrong sample left out
  logic             cv_band_decides_q;  // ... a clean transition that sums of every sample miss
  // Never cleared, so that the runs before each reset of a test still count.
  logic [      6:0] cv_fast_codes_q;  // codes locked at their fastest rate
  logic [      3:0] cv_windows_q;  // window sizes that gave lock
  logic [      2:0] cv_inc_clamps_q;  // below 2^13, above 2^29 (NRZ), above 2^28 (Bi-phase)
  logic [      3:0] cv_count_edges_q;
  logic             cv_rst_prev_q;
  logic             cv_lock_at_q;  // stat_lock at the last edge out of reset
  // Integral shift: k + L, k = ki acquiring and max(ki, ceil((kp + 13) / 2)) in lock, capped at 31,
  // following the sampled configuration by one clock; the shift clock (cv_tr_q, the clock after
  // E+4) picks one by stat_lock. Each transition's update is followed to the frequency term: its
  // shift clock, the clock after it (the update, f from then), the clock that shows the new f.
  logic [      3:0] cv_ki_q;  // cfg_ki_shift at the last sampling edge
  int               cv_lead_zeros;  // L, the leading zeros of the sampled increment
  int               cv_ki_floor;  // ceil((kp + 13) / 2) of the sampled kp
  int               cv_ki_locked;  // max(ki, floor)
  int               cv_acq_sum;  // ki + L, before the cap
  int               cv_lock_sum;  // max(ki, floor) + L, before the cap
  logic [      4:0] cv_acq_shift_q;  // the shifts of the configuration one clock before
  logic [      4:0] cv_lock_shift_q;
  logic             cv_floor_above_q;  // ... its floor above ki, ki + L below 31: they differ
  logic             cv_ki_at_floor_q;  // ... its ki at or above the floor: the two shifts equal
  logic             cv_lock_capped_q;  // ... its max(ki, floor) + L above 31: the cap holds it
  logic [     31:0] cv_int_err_q;  // e of the transition in cv_tr_q
  logic [     31:0] cv_acq_step;  // ~e >>> k + L, acquiring, this shift clock
  logic [     31:0] cv_lock_step;  // ... in lock
  logic             cv_sh_q;  // a shift clock at the last edge, no restart in it
  logic             cv_sh_locked_q;  // ... stat_lock in it: the in-lock shift taken
  logic [     31:0] cv_sh_step_q;  // ... the step of the shift taken
  logic [     31:0] cv_sh_other_q;  // ... the step of the other shift
  logic             cv_sh_above_q;  // ... the configuration's flags there
  logic             cv_sh_at_floor_q;
  logic             cv_sh_capped_q;
  logic             cv_up_done_q;  // an update at the last edge (no restart in either clock)
  logic             cv_up_locked_q;
  logic [     31:0] cv_up_freq_q;  // ... f as the shift taken gives it, clamped to +-inc/64
  logic [     31:0] cv_up_other_q;  // ... f as the other shift would have given it
  logic             cv_up_above_q;
  logic             cv_up_at_floor_q;
  logic             cv_up_capped_q;
  logic             cv_up_seen;  // this clock shows the new f of an update, as the rule gives it
  logic             cv_up_moved;  // ... and the other shift would have given another f
  logic             cv_wth_acq_q;  // lock rose with the W-th's update made by the acquiring shift
  logic             cv_left_lock_q;  // stat_lock fell, and no update since

  assign cv_cfg = {
    cfg_line_code,
    cfg_nco_inc,
    cfg_kp_shift,
    cfg_ki_shift,
    cfg_lock_window,
    cfg_lock_count,
    cfg_unlock_count,
    cfg_dropout_bits
  };
  assign cv_window = 9'd16 << cf_lock_window;
  assign cv_lock_rise = rs_rst_n && cv_up_q && stat_lock && !cv_lock_prev_q;
  // LOCKED to ACQUIRE at the last edge, other than by restart: a loss of lock.
  assign cv_loss = rs_rst_n && cv_up_q && cv_lock_prev_q && !stat_lock && !cv_restart_prev_q;
  // A window end judged at this edge (a sampling edge judges none).
  assign cv_judge = rs_rst_n && lk_win_done_q && !lk_restart;
  assign cv_cfg_biphase = cfg_line_code == BIPHL || cfg_line_code == BIPHM ||
      cfg_line_code == BIPHS;
  // A run's length in bit times: the NCO steps over its clocks, without the proportional steps,
  // rounded to whole turns. In lock the step is the line's rate, whatever its offset.
  assign cv_run_bits = 32'((cv_run_phase_q + HALF_TURN) >> 32);
  // The lead: the count of the half that always carries a transition (mid-cell for Bi-phase-L,
  // the boundary for -M and -S) less the other's, compared here without a sign.
  assign cv_always = {2'b00, (cf_code == BIPHL) ? lk_win_mid_q : lk_win_boundary_q};
  assign cv_other = {2'b00, (cf_code == BIPHL) ? lk_win_boundary_q : lk_win_mid_q};
  assign cv_margin = {1'b0, cv_window >> 2};
  assign cv_unproven = cv_always + cv_margin > cv_other && cv_other + cv_margin > cv_always;
  assign cv_acq_judge = cv_judge && cf_biphase && !stat_lock;
  assign cv_off = cv_other >= cv_always + cv_margin;
  // Only an out-of-phase transition can be classed against the wrong half (moving the lead by 2, a
  // stray by 1), so a lead proves the half, or finds it half a bit off, only when it is also at
  // least 2o + 2.
  assign cv_bound = {cv_window - {1'b0, lk_win_inphase_q}, 1'b0} + 10'd2;
  assign cv_proven = cv_always >= cv_other + cv_margin && cv_always >= cv_other + cv_bound;
  assign cv_off_bound = cv_other >= cv_always + cv_margin && cv_other >= cv_always + cv_bound;
  // A window whose W-th transition lies within the pull-in span never gives lock; it may flip.
  assign cv_pullin = cv_since_q <= PULLIN_TRANSITIONS;
  assign cv_settled = lk_win_inphase_q >= cf_lock_count;
  // Lock, beside the in-phase count and for Bi-phase the half proven, needs the window's error sum
  // strictly within -L..L: the loop on the line's rate, its mean error within 1/16 bit (NRZ) or
  // 1/64 bit (Bi-phase) up to kp 5, 8 times that from kp 6. The flip does not read the sum.
  assign cv_mean_shift = (cf_kp_shift >= KP_WIDE_LIMIT) ? WIDE_LIMIT_SHIFT : 2'd0;
  assign cv_mean_per_tr = cf_biphase ? MEAN_LIMIT_PER_TR_BIPHASE : MEAN_LIMIT_PER_TR_NRZ;
  assign cv_mean_kp3_limit = cv_mean_per_tr * $signed({23'd0, cv_window});
  assign cv_mean_limit = cv_mean_kp3_limit <<< cv_mean_shift;
  // L is a multiple of 4 (W at least 16).
  assign cv_mean_near_limit = 3 * (cv_mean_limit >>> 2);
  assign cv_mean_ok = cv_win_err_q > -cv_mean_limit && cv_win_err_q < cv_mean_limit;
  assign cv_mean_near = cv_win_err_q >= cv_mean_near_limit || cv_win_err_q <= -cv_mean_near_limit;
  assign cv_mean_wide = cv_win_err_q >= cv_mean_kp3_limit || cv_win_err_q <= -cv_mean_kp3_limit;
  assign cv_half_ok = !cf_biphase || cv_proven;
  // A window qualifies with the in-phase count, the sum within -L..L and the half proven; from kp
  // 4 lock also needs the window judged before it since the restart to have qualified (none
  // before the first). The refusals for the half, the mean and the pull-in span take only windows
  // where that is met, so that the condition they name alone refuses.
  assign cv_qualify = cv_settled && cv_mean_ok && cv_half_ok;
  assign cv_pair_kp = cf_kp_shift >= KP_TWO_WINDOWS && cf_kp_shift <= KP_RECOMMENDED_MAX;
  assign cv_pair_met = cf_kp_shift < KP_TWO_WINDOWS || cv_prev_ok_q;
  // The error sample: the phase's top 8 bits with the detector's half range at 128, bits 31 to 24
  // for the NRZ codes and RNRZ-L (+-1/2 bit), 30 to 23 for Bi-phase (the fold, +-1/4 bit), read
  // with the code in force in the li_edge clock.
  assign cv_err_sample = cf_biphase ? nc_phase[30:23] : nc_phase[31:24];
  // Bi-phase counts a sample in its half cell only when the phase at the middle of its clock (the
  // clock's phase plus half its step) lies 1/8 to 3/8 or 5/8 to 7/8 of the cell; the NRZ codes
  // count every sample. The sample of an event's clock opens the new half.
  assign cv_centre = nc_phase[30:0] + nc_step[31:1];
  assign cv_counted = !cf_biphase || cv_centre[30] != cv_centre[29];
  assign cv_half_start = nc_wrap || (nc_mid && cf_biphase);
  assign cv_level = li_level ? 32'sd1 : -32'sd1;
  // At a wrap the decision weighs the cell's first half against its second (Bi-phase-L, across
  // the mid-cell) or against the second half of the cell before (-M and -S, across the boundary).
  assign cv_b_band = (cf_code == BIPHL) ? cv_band_q : cv_h2_band_q;
  assign cv_b_full = (cf_code == BIPHL) ? cv_full_q : cv_h2_full_q;
  assign cv_b_high = (cf_code == BIPHL) ? cv_out_high_q : cv_h2_high_q;
  assign cv_b_low = (cf_code == BIPHL) ? cv_out_low_q : cv_h2_low_q;
  assign cv_b_lock = (cf_code == BIPHL) ? cv_half_lock_q : cv_h2_lock_q;
  // Ties decide 0: the first half is high only when its sum exceeds the other's.
  assign cv_decide = cv_h1_band_q > cv_b_band;
  // Bi-phase-L's transitions sit on every mid-cell, so its dropout counts wraps; every other
  // code's lie on boundaries (all of them for -M and -S), so it counts mid events.
  assign cv_count_event = (cf_code == BIPHL) ? nc_wrap : nc_mid;
  // The two integral shifts of the sampled configuration, and the steps this clock's shifts give;
  // ceil(x / 2) is (x + 1) / 2. A point takes an update only when f shows what the rule gives.
  assign cv_lead_zeros = lead_zeros(cf_inc);
  assign cv_ki_floor = (int'(cf_kp_shift) + KI_FLOOR_BASE + 1) / 2;
  assign cv_ki_locked = (int'(cv_ki_q) > cv_ki_floor) ? int'(cv_ki_q) : cv_ki_floor;
  assign cv_acq_sum = int'(cv_ki_q) + cv_lead_zeros;
  assign cv_lock_sum = cv_ki_locked + cv_lead_zeros;
  assign cv_acq_step = 32'($signed(~cv_int_err_q) >>> cv_acq_shift_q);
  assign cv_lock_step = 32'($signed(~cv_int_err_q) >>> cv_lock_shift_q);
  assign cv_up_seen = rs_rst_n && cv_up_done_q && stat_freq_offset == cv_up_freq_q;
  assign cv_up_moved = cv_up_freq_q != cv_up_other_q;

  initial begin
    cv_fast_codes_q  = '0;
    cv_windows_q     = '0;
    cv_inc_clamps_q  = '0;
    cv_count_edges_q = '0;
    cv_rst_prev_q    = 1'b0;
    cv_lock_at_q     = 1'b0;
  end

  always @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      cv_cfg_q            <= '0;
      cv_code7_q          <= 1'b0;
      cv_up_q             <= 1'b0;
      cv_lock_prev_q      <= 1'b0;
      cv_restart_prev_q   <= 1'b0;
      cv_losses_prev_q    <= '0;
      cv_tr_q             <= 1'b0;
      cv_quiet_q          <= '0;
      cv_run_phase_q      <= '0;
      cv_run_locked_q     <= 1'b0;
      cv_run_began_q      <= 1'b0;
      cv_run_dropped_q    <= 1'b0;
      cv_run_dropout_q    <= '0;
      cv_wrap_prev_q      <= 1'b0;
      cv_mid_prev_q       <= 1'b0;
      cv_flip_first_q     <= 1'b0;
      cv_flip_second_q    <= 1'b0;
      cv_unproven_q       <= 1'b0;
      cv_proven_q         <= 1'b0;
      cv_bound_q          <= 1'b0;
      cv_short_q          <= 1'b0;
      cv_off_q            <= 1'b0;
      cv_off_short_q      <= 1'b0;
      cv_off_unsettled_q  <= 1'b0;
      cv_flip_wait_q      <= 1'b0;
      cv_unproven_lock_q  <= 1'b0;
      cv_line_seen_q      <= 1'b0;
      cv_flipped_q        <= 1'b0;
      cv_poor_judge_q     <= 1'b0;
      cv_change_in_lock_q <= 1'b0;
      cv_err_q            <= '0;
      cv_tr_count_q       <= '0;
      cv_err_acc_q        <= '0;
      cv_win_err_q        <= '0;
      cv_refused_q        <= 1'b0;
      cv_flip_wide_q      <= 1'b0;
      cv_pullin_q         <= 1'b0;
      cv_pullin_flip_q    <= 1'b0;
      cv_since_q          <= '0;
      cv_prev_seen_q      <= 1'b0;
      cv_prev_ok_q        <= 1'b0;
      cv_prev_pullin_q    <= 1'b0;
      cv_near_q           <= 1'b0;
      cv_kp_wide_q        <= 1'b0;
      cv_two_q            <= 1'b0;
      cv_first_of_two_q   <= 1'b0;
      cv_pair_pullin_q    <= 1'b0;
      cv_band_q           <= '0;
      cv_full_q           <= '0;
      cv_out_high_q       <= 1'b0;
      cv_out_low_q        <= 1'b0;
      cv_half_lock_q      <= 1'b0;
      cv_h1_band_q        <= '0;
      cv_h1_full_q        <= '0;
      cv_h1_high_q        <= 1'b0;
      cv_h1_low_q         <= 1'b0;
      cv_h1_lock_q        <= 1'b0;
      cv_h2_band_q        <= '0;
      cv_h2_full_q        <= '0;
      cv_h2_high_q        <= 1'b0;
      cv_h2_low_q         <= 1'b0;
      cv_h2_lock_q        <= 1'b0;
      cv_excluded_q       <= 1'b0;
      cv_band_decides_q   <= 1'b0;
      cv_ki_q             <= '0;
      cv_acq_shift_q      <= '0;
      cv_lock_shift_q     <= '0;
      cv_floor_above_q    <= 1'b0;
      cv_ki_at_floor_q    <= 1'b0;
      cv_lock_capped_q    <= 1'b0;
      cv_int_err_q        <= '0;
      cv_sh_q             <= 1'b0;
      cv_sh_locked_q      <= 1'b0;
      cv_sh_step_q        <= '0;
      cv_sh_other_q       <= '0;
      cv_sh_above_q       <= 1'b0;
      cv_sh_at_floor_q    <= 1'b0;
      cv_sh_capped_q      <= 1'b0;
      cv_up_done_q        <= 1'b0;
      cv_up_locked_q      <= 1'b0;
      cv_up_freq_q        <= '0;
      cv_up_other_q       <= '0;
      cv_up_above_q       <= 1'b0;
      cv_up_at_floor_q    <= 1'b0;
      cv_up_capped_q      <= 1'b0;
      cv_wth_acq_q        <= 1'b0;
      cv_left_lock_q      <= 1'b0;
    end else begin
      cv_up_q           <= 1'b1;
      cv_lock_prev_q    <= stat_lock;
      cv_restart_prev_q <= restart;
      cv_losses_prev_q  <= stat_lock_losses;
      // A transition captured at E clears the dropout count at E+5 (li_edge is seen at E+4); a
      // counted event at V counts at V+1, and a transition at the same edge wins.
      cv_tr_q           <= li_edge;
      if (cv_tr_q) cv_quiet_q <= '0;
      else if (cv_count_event && cv_quiet_q != QUIET_MAX) cv_quiet_q <= cv_quiet_q + 9'd1;
      // The run from this transition: its clock is the run's first.
      if (li_edge) begin
        cv_run_phase_q   <= {32'd0, cf_inc} + {{32{stat_freq_offset[31]}}, stat_freq_offset};
        cv_run_locked_q  <= stat_lock;
        cv_run_began_q   <= stat_lock;
        cv_run_dropped_q <= 1'b0;
        cv_run_dropout_q <= cf_dropout_bits;
      end else begin
        cv_run_phase_q <= cv_run_phase_q + {32'd0, cf_inc} +
            {{32{stat_freq_offset[31]}}, stat_freq_offset};
        cv_run_locked_q <= cv_run_locked_q && stat_lock;
        if (cv_loss && cv_quiet_q >= cf_dropout_bits) cv_run_dropped_q <= 1'b1;
      end
      // Flip rule: a flip applied two edges after a wrap makes the mid event at its own edge, one
      // applied two edges after a mid event a wrap.
      cv_wrap_prev_q <= nc_wrap;
      cv_mid_prev_q <= nc_mid;
      cv_flip_first_q <= nc_flip && cv_wrap_prev_q && !nc_wrap && !nc_mid;
      cv_flip_second_q <= nc_flip && cv_mid_prev_q && !nc_wrap && !nc_mid;
      // Half-bit margin: a lead of W/4 (and 2o + 2) proves the half, -W/4 (and -(2o + 2)) is half
      // a bit off, one in between leaves it unproven.
      // The flip, like lock, reads the classes only from a window with the in-phase count for
      // lock; lock also needs the error sum within -L..L and a window past the pull-in span, so
      // the points on lock take only such windows, where the half alone decides.
      cv_unproven_q <= cv_acq_judge && cv_unproven && cv_settled && cv_mean_ok && !cv_pullin &&
          cv_pair_met;
      cv_proven_q <= cv_acq_judge && cv_always == cv_other + cv_margin && cv_margin >= cv_bound &&
          cv_settled && cv_mean_ok && !cv_pullin;
      cv_bound_q <= cv_acq_judge && cv_always == cv_other + cv_bound && cv_bound > cv_margin &&
          cv_settled && cv_mean_ok && !cv_pullin;
      cv_short_q <= cv_acq_judge && cv_always >= cv_other + cv_margin && !cv_proven &&
          cv_settled && cv_mean_ok && !cv_pullin && cv_pair_met;
      cv_off_q <= cv_acq_judge && cv_other == cv_always + cv_margin && cv_margin >= cv_bound &&
          cv_settled;
      cv_off_short_q <= cv_acq_judge && cv_off && !cv_off_bound && cv_settled;
      cv_off_unsettled_q <= cv_acq_judge && cv_off && !cv_settled;
      // A window's error samples are summed over the transitions that its in-phase count counts: a
      // transition that reaches the count in a sampling edge's clock (E+5) is dropped, one whose
      // li_edge clock ends at the sampling edge (E+4) opens the new window.
      if (li_edge) cv_err_q <= cv_err_sample;
      if (lk_restart) begin
        cv_tr_count_q <= '0;
        cv_err_acc_q  <= '0;
      end else if (cv_tr_q) begin
        if (cv_tr_count_q + 9'd1 == cv_window) begin
          cv_tr_count_q <= '0;
          cv_err_acc_q  <= '0;
          cv_win_err_q  <= cv_err_acc_q + 32'(cv_err_q);
        end else begin
          cv_tr_count_q <= cv_tr_count_q + 9'd1;
          cv_err_acc_q  <= cv_err_acc_q + 32'(cv_err_q);
        end
      end
      // While acquiring: a window with the in-phase count (and for Bi-phase the half proven) whose
      // sum lies outside -L..L; a Bi-phase window half a bit off with the in-phase count whose sum
      // lies outside; a pull-in window with all else for lock, and half a bit off; a sum in the
      // upper quarter of the range allowed; at kp 6 or more a sum allowed that the limit at kp 3
      // would refuse. A refusal is taken only where the window before met the two-window rule.
      cv_refused_q <= cv_judge && !stat_lock && cv_settled && cv_half_ok && !cv_mean_ok &&
          !cv_pullin && cv_pair_met;
      cv_flip_wide_q <= cv_acq_judge && cv_off_bound && cv_settled && !cv_mean_ok;
      cv_pullin_q <= cv_judge && !stat_lock && cv_settled && cv_half_ok && cv_mean_ok && cv_pullin &&
          cv_pair_met;
      cv_pullin_flip_q <= cv_acq_judge && cv_off_bound && cv_settled && cv_pullin;
      if (lk_restart) cv_since_q <= '0;
      else if (cv_tr_q && cv_since_q <= PULLIN_TRANSITIONS) cv_since_q <= cv_since_q + 6'd1;
      cv_near_q <= cv_judge && !stat_lock && cv_mean_ok && cv_mean_near;
      cv_kp_wide_q <= cv_judge && !stat_lock && cv_mean_ok && cv_mean_wide &&
          cf_kp_shift >= KP_WIDE_LIMIT;
      // Two windows, at kp 4 and 5: a qualifying window past the span after a qualifying one; one
      // after a window that did not qualify; the first past the span after a qualifying pull-in
      // window.
      cv_two_q <= cv_judge && !stat_lock && cv_pair_kp && cv_qualify && !cv_pullin && cv_prev_ok_q;
      cv_first_of_two_q <= cv_judge && !stat_lock && cv_pair_kp && cv_qualify && !cv_pullin &&
          cv_prev_seen_q && !cv_prev_ok_q;
      cv_pair_pullin_q <= cv_judge && !stat_lock && cv_pair_kp && cv_qualify && !cv_pullin &&
          cv_prev_ok_q && cv_prev_pullin_q;
      // The window judged before, in either state, since the last sampling edge (which judges
      // none).
      if (lk_restart) begin
        cv_prev_seen_q   <= 1'b0;
        cv_prev_ok_q     <= 1'b0;
        cv_prev_pullin_q <= 1'b0;
      end else if (cv_judge) begin
        cv_prev_seen_q   <= 1'b1;
        cv_prev_ok_q     <= cv_qualify;
        cv_prev_pullin_q <= cv_pullin;
      end
      // Half cells of the bit decision; the decision at a wrap, in lock over both halves it weighs.
      cv_excluded_q     <= 1'b0;
      cv_band_decides_q <= 1'b0;
      if (nc_wrap && cf_biphase && stat_lock && cv_h1_lock_q && cv_b_lock) begin
        cv_excluded_q <= (cv_decide ? cv_h1_low_q : cv_h1_high_q) ||
            (cv_decide ? cv_b_high : cv_b_low);
        cv_band_decides_q <= ((cv_h1_band_q > 0 && cv_b_band < 0) ||
            (cv_h1_band_q < 0 && cv_b_band > 0)) && cv_decide != (cv_h1_full_q > cv_b_full);
      end
      if (nc_wrap) begin
        cv_h2_band_q <= cv_band_q;
        cv_h2_full_q <= cv_full_q;
        cv_h2_high_q <= cv_out_high_q;
        cv_h2_low_q  <= cv_out_low_q;
        cv_h2_lock_q <= cv_half_lock_q;
      end else if (nc_mid && cf_biphase) begin
        cv_h1_band_q <= cv_band_q;
        cv_h1_full_q <= cv_full_q;
        cv_h1_high_q <= cv_out_high_q;
        cv_h1_low_q  <= cv_out_low_q;
        cv_h1_lock_q <= cv_half_lock_q;
      end
      if (cv_half_start) begin
        cv_band_q      <= cv_counted ? cv_level : 32'sd0;
        cv_full_q      <= cv_level;
        cv_out_high_q  <= !cv_counted && li_level;
        cv_out_low_q   <= !cv_counted && !li_level;
        cv_half_lock_q <= stat_lock;
      end else begin
        if (cv_counted) cv_band_q <= cv_band_q + cv_level;
        cv_full_q <= cv_full_q + cv_level;
        if (!cv_counted && li_level) cv_out_high_q <= 1'b1;
        if (!cv_counted && !li_level) cv_out_low_q <= 1'b1;
        cv_half_lock_q <= cv_half_lock_q && stat_lock;
      end
      // A flip request waits in the NCO for its edge; an acquisition restart drops it.
      cv_flip_wait_q <= (lk_flip || cv_flip_wait_q) && !nc_flip && !lk_restart;
      cv_unproven_lock_q <= cv_judge && cf_biphase && stat_lock && cv_unproven &&
          lk_win_inphase_q >= cf_unlock_count;
      cv_poor_judge_q <= cv_judge && stat_lock && lk_win_inphase_q < cf_unlock_count;
      // Integral updates. The shifts follow the sampled configuration by one clock, so that an
      // update whose shift clock is a sampling edge's next takes the configuration before it.
      cv_acq_shift_q <= (cv_acq_sum > SHIFT_CAP) ? 5'(SHIFT_CAP) : 5'(cv_acq_sum);
      cv_lock_shift_q <= (cv_lock_sum > SHIFT_CAP) ? 5'(SHIFT_CAP) : 5'(cv_lock_sum);
      cv_floor_above_q <= cv_ki_floor > int'(cv_ki_q) && cv_acq_sum < SHIFT_CAP;
      cv_ki_at_floor_q <= int'(cv_ki_q) >= cv_ki_floor;
      cv_lock_capped_q <= cv_lock_sum > SHIFT_CAP;
      if (li_edge) cv_int_err_q <= cf_biphase ? {nc_phase[30], nc_phase[30:0]} : nc_phase;
      // A restart in the shift clock loses the update, one in the clock after clears f instead.
      // The stages load only with a transition in them (fewer evaluations per clock).
      cv_sh_q      <= cv_tr_q && !lk_restart;
      cv_up_done_q <= cv_sh_q && !lk_restart;
      if (cv_tr_q) begin
        cv_sh_locked_q   <= stat_lock;
        cv_sh_step_q     <= stat_lock ? cv_lock_step : cv_acq_step;
        cv_sh_other_q    <= stat_lock ? cv_acq_step : cv_lock_step;
        cv_sh_above_q    <= cv_floor_above_q;
        cv_sh_at_floor_q <= cv_ki_at_floor_q;
        cv_sh_capped_q   <= cv_lock_capped_q;
      end
      if (cv_sh_q) begin
        cv_up_locked_q   <= cv_sh_locked_q;
        cv_up_freq_q     <= freq_next(stat_freq_offset, cv_sh_step_q, cf_inc);
        cv_up_other_q    <= freq_next(stat_freq_offset, cv_sh_other_q, cf_inc);
        cv_up_above_q    <= cv_sh_above_q;
        cv_up_at_floor_q <= cv_sh_at_floor_q;
        cv_up_capped_q   <= cv_sh_capped_q;
      end
      // Lock rises at the W-th transition's E+6, the clock that shows its update: that update
      // took the acquiring shift, and the next one made is the first in lock.
      if (cv_lock_rise && cv_up_seen && !cv_up_locked_q && cv_up_above_q && cv_up_moved)
        cv_wth_acq_q <= 1'b1;
      else if (cv_up_done_q || !stat_lock) cv_wth_acq_q <= 1'b0;
      // stat_lock falls at a restart in lock and at a loss (by the unlock count or a dropout);
      // every update made from then takes the acquiring shift.
      if (cv_up_q && cv_lock_prev_q && !stat_lock) cv_left_lock_q <= 1'b1;
      else if (cv_up_done_q || stat_lock) cv_left_lock_q <= 1'b0;
      if (lk_restart) begin
        cv_cfg_q            <= cv_cfg;
        cv_ki_q             <= cfg_ki_shift;
        cv_code7_q          <= cfg_line_code == RESERVED;
        cv_line_seen_q      <= 1'b0;
        cv_flipped_q        <= 1'b0;
        cv_change_in_lock_q <= 1'b0;
      end else begin
        if (li_edge) cv_line_seen_q <= 1'b1;
        if (lk_flip) cv_flipped_q <= 1'b1;
        if (stat_lock && nc_wrap && cv_cfg != cv_cfg_q) cv_change_in_lock_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cv_lock_rise && cf_code != RESERVED &&
        cf_inc == (cf_biphase ? INC_MAX_BIPHASE : INC_MAX_NRZ))
      cv_fast_codes_q[cf_code] <= 1'b1;
    if (cv_lock_rise) cv_windows_q[cf_lock_window] <= 1'b1;
    if (rs_rst_n && lk_restart) begin
      if (cfg_nco_inc < INC_MIN) cv_inc_clamps_q[0] <= 1'b1;
      if (!cv_cfg_biphase && cfg_nco_inc > INC_MAX_NRZ) cv_inc_clamps_q[1] <= 1'b1;
      if (cv_cfg_biphase && cfg_nco_inc > INC_MAX_BIPHASE) cv_inc_clamps_q[2] <= 1'b1;
    end
    // Lock count 0 gives lock (from a window whose error sum is within -L..L, past the pull-in
    // span); an unlock count above W loses it; a lock count above W refuses a window of W in-phase
    // transitions whose sum is within, past the pull-in span, so that the count alone refuses it;
    // unlock count 0 keeps lock through a poor window.
    if (cv_lock_rise && cf_lock_count == 8'd0) cv_count_edges_q[0] <= 1'b1;
    if (cv_loss && cv_poor_judge_q && {1'b0, cf_unlock_count} > cv_window)
      cv_count_edges_q[1] <= 1'b1;
    if (cv_judge && !stat_lock && {1'b0, lk_win_inphase_q} == cv_window &&
        {1'b0, cf_lock_count} > cv_window && cv_mean_ok && !cv_pullin)
      cv_count_edges_q[2] <= 1'b1;
    if (cv_judge && stat_lock && cf_unlock_count == 8'd0 && lk_win_inphase_q < cf_lock_count)
      cv_count_edges_q[3] <= 1'b1;
  end

  always @(posedge clk) begin
    cv_rst_prev_q <= rst_n;
    cv_lock_at_q  <= rst_n && stat_lock;
  end

  // Cover point: lock in each line code; code 7 read as NRZ-L.
  cp_lock_nrzl :
  cover property (@(posedge clk) cv_lock_rise && cf_code == NRZL && !cv_code7_q);
  cp_lock_nrzm :
  cover property (@(posedge clk) cv_lock_rise && cf_code == NRZM);
  cp_lock_nrzs :
  cover property (@(posedge clk) cv_lock_rise && cf_code == NRZS);
  cp_lock_biphase_l :
  cover property (@(posedge clk) cv_lock_rise && cf_code == BIPHL);
  cp_lock_biphase_m :
  cover property (@(posedge clk) cv_lock_rise && cf_code == BIPHM);
  cp_lock_biphase_s :
  cover property (@(posedge clk) cv_lock_rise && cf_code == BIPHS);
  cp_lock_rnrzl :
  cover property (@(posedge clk) cv_lock_rise && cf_code == RNRZL);
  cp_lock_code7 :
  cover property (@(posedge clk) cv_lock_rise && cv_code7_q && cf_code == NRZL);

  // Cover point: every code locked at its fastest rate (f_clk/8 NRZ and RNRZ-L, f_clk/16
  // Bi-phase).
  cp_lock_fastest_every_code :
  cover property (@(posedge clk) &cv_fast_codes_q);

  // Cover point: every window size gave lock.
  cp_lock_every_window :
  cover property (@(posedge clk) &cv_windows_q);

  // Cover point: loss of lock by dropout (no transition for the dropout's counted events), and by
  // a window below the unlock count.
  cp_loss_dropout :
  cover property (@(posedge clk) cv_loss && cv_quiet_q >= cf_dropout_bits);
  cp_loss_unlock_count :
  cover property (@(posedge clk) cv_loss && cv_poor_judge_q);

  // Cover point: a dropout while acquiring restarts acquisition (configuration sampled, no loss).
  cp_dropout_acquiring :
  cover property (@(posedge clk) rs_rst_n && cv_up_q && lk_restart && !restart &&
      !cv_lock_prev_q && !stat_lock && cv_quiet_q >= cf_dropout_bits);

  // Cover point: restart in lock, and while acquiring with the line running.
  cp_restart_locked :
  cover property (@(posedge clk) rs_rst_n && restart && stat_lock);
  cp_restart_acquiring :
  cover property (@(posedge clk) rs_rst_n && restart && !cv_restart_prev_q && !stat_lock &&
      cv_line_seen_q);

  // Cover point: the frequency term at its positive and at its negative clamp, +-inc/64.
  cp_freq_clamp_positive :
  cover property (@(posedge clk) rs_rst_n && cf_freq_limit != 32'd0 &&
      stat_freq_offset == cf_freq_limit);
  cp_freq_clamp_negative :
  cover property (@(posedge clk) rs_rst_n && cf_freq_limit != 32'd0 &&
      stat_freq_offset == -cf_freq_limit);

  // Cover point: Bi-phase half-bit flip, then lock on the right half.
  cp_biphase_flip_then_lock :
  cover property (@(posedge clk) cv_lock_rise && cf_biphase && cv_flipped_q);

  // Cover point: while acquiring, a Bi-phase window with a lead strictly between -W/4 and W/4,
  // enough in phase for lock, its error sum within -L..L and past the pull-in span: no lock and no
  // flip at its judgement.
  cp_biphase_half_unproven :
  cover property (@(posedge clk) rs_rst_n && cv_unproven_q && !stat_lock && !lk_flip);

  // Cover point: in lock, a Bi-phase window with the half unproven and enough in phase to keep
  // lock: no loss.
  cp_biphase_unproven_keeps_lock :
  cover property (@(posedge clk) rs_rst_n && cv_unproven_lock_q && stat_lock);

  // Cover point: the half proven at a lead of exactly W/4 (2o + 2 no more than that), with the
  // in-phase count, the error sum within -L..L and past the pull-in span: lock.
  cp_biphase_proven_at_margin :
  cover property (@(posedge clk) rs_rst_n && cv_proven_q && stat_lock);

  // Cover point: the half proven at a lead of exactly 2o + 2, above W/4, with all else for lock:
  // lock.
  cp_biphase_proven_at_bound :
  cover property (@(posedge clk) rs_rst_n && cv_bound_q && stat_lock);

  // Cover point: while acquiring, a lead of W/4 or more but below 2o + 2, with all else for lock:
  // the half unproven, no lock.
  cp_biphase_proof_below_bound :
  cover property (@(posedge clk) rs_rst_n && cv_short_q && !stat_lock && !lk_flip);

  // Cover point: half a bit off at a lead of exactly -W/4 (2o + 2 no more than W/4) while
  // acquiring, with the in-phase count for lock: a flip.
  cp_biphase_off_at_margin :
  cover property (@(posedge clk) rs_rst_n && cv_off_q && lk_flip);

  // Cover point: while acquiring, a lead of -W/4 or less but above -(2o + 2), with the in-phase
  // count for lock: not half a bit off, no flip.
  cp_biphase_off_below_bound :
  cover property (@(posedge clk) rs_rst_n && cv_off_short_q && !lk_flip);

  // Cover point: while acquiring, a window half a bit off (a lead of at most -W/4) without the
  // in-phase count for lock: no flip.
  cp_biphase_off_unsettled :
  cover property (@(posedge clk) rs_rst_n && cv_off_unsettled_q && !lk_flip);

  // Cover point: while acquiring, a window past the pull-in span with the in-phase count for lock
  // (and for Bi-phase the half proven) whose error sum lies outside -L..L: no lock at its
  // judgement (and no dropout found there).
  cp_lock_refused_mean :
  cover property (@(posedge clk) rs_rst_n && cv_refused_q && !stat_lock && !lk_restart);

  // Cover point: while acquiring, a Bi-phase window half a bit off with the in-phase count for
  // lock whose error sum lies outside -L..L: a flip, which reads no sum.
  cp_flip_mean_outside :
  cover property (@(posedge clk) rs_rst_n && cv_flip_wide_q && lk_flip);

  // Cover point: a pull-in window (its W-th transition among the first 32 counted after an
  // acquisition restart) with the in-phase count, the error sum within -L..L and for Bi-phase the
  // half proven: no lock (and no dropout found there).
  cp_lock_refused_pull_in :
  cover property (@(posedge clk) rs_rst_n && cv_pullin_q && !stat_lock && !lk_restart);

  // Cover point: a pull-in window of a Bi-phase acquisition half a bit off with the in-phase count
  // for lock: a flip, which a pull-in window may give.
  cp_flip_in_pull_in :
  cover property (@(posedge clk) rs_rst_n && cv_pullin_flip_q && lk_flip);

  // Cover point: lock from a window whose error sum has a magnitude of 3L/4 or more, the upper
  // quarter of the range that lock allows.
  cp_lock_mean_near_limit :
  cover property (@(posedge clk) rs_rst_n && cv_near_q && stat_lock);

  // Cover point: lock at kp 6 or more from a window whose error sum is beyond the limit up to kp
  // 5 (16W NRZ, 8W Bi-phase) and within the wider one.
  cp_lock_mean_kp_scaled :
  cover property (@(posedge clk) rs_rst_n && cv_kp_wide_q && stat_lock);

  // Cover point: at kp 4 or 5, lock from a window past the pull-in span whose predecessor since
  // the restart qualified.
  cp_lock_two_windows :
  cover property (@(posedge clk) rs_rst_n && cv_two_q && stat_lock);

  // Cover point: at kp 4 or 5, a qualifying window past the pull-in span after a judged window
  // that did not qualify: no lock (and no dropout found there).
  cp_lock_refused_first_of_two :
  cover property (@(posedge clk) rs_rst_n && cv_first_of_two_q && !stat_lock && !lk_restart);

  // Cover point: at kp 4 or 5, lock from the first window past the pull-in span, its predecessor
  // a pull-in window that qualified.
  cp_lock_after_pull_in_pair :
  cover property (@(posedge clk) rs_rst_n && cv_pair_pullin_q && stat_lock);

  // Cover point: in lock, a Bi-phase decision whose half cells held a sample outside the counted
  // band on the level opposite to the one decided for that half: the band kept a wrong sample out.
  cp_biphase_band_excluded :
  cover property (@(posedge clk) rs_rst_n && cv_excluded_q);

  // Cover point: in lock, a Bi-phase decision whose two half cells' counted sums have opposite
  // signs (the straddled transition seen clean) while sums of the same half cells over every sample
  // tie or decide the other way: the band made the decision.
  cp_biphase_band_decides :
  cover property (@(posedge clk) rs_rst_n && cv_band_decides_q);

  // Cover point: a flip requested and not yet applied when an acquisition restart comes, which
  // drops it: the restart's edge applies none.
  cp_flip_dropped_by_restart :
  cover property (@(posedge clk) rs_rst_n && lk_restart && (lk_flip || cv_flip_wait_q) && !nc_flip);

  // Cover point: a half-bit flip applied two edges after a wrap (it makes the mid event), and one
  // applied two edges after a mid event (it makes a wrap).
  cp_flip_after_wrap :
  cover property (@(posedge clk) rs_rst_n && cv_flip_first_q && nc_mid);
  cp_flip_after_mid :
  cover property (@(posedge clk) rs_rst_n && cv_flip_second_q && nc_wrap);

  // Cover point: a one-sample glitch in lock, removed by the majority filter.
  cp_glitch_filtered :
  cover property (@(posedge clk) rs_rst_n && stat_lock && li_hist_q[0] != li_hist_q[1] &&
      li_sync == li_hist_q[1] && li_level == li_sync);

  // Cover point: a run of 64 cells without a transition ends in lock.
  cp_long_run_in_lock :
  cover property (@(posedge clk) rs_rst_n && li_edge && stat_lock && cv_run_locked_q &&
      cv_run_bits >= LONG_RUN_BITS);

  // Cover point: a run of exactly D - 1 bit times without a transition (D the dropout count) ends
  // in lock, lock held through it; a run of exactly D bit times that began in lock lost it by
  // dropout.
  cp_dropout_run_short_of_d :
  cover property (@(posedge clk) rs_rst_n && li_edge && stat_lock && cv_run_locked_q &&
      cf_dropout_bits >= 9'd2 && cv_run_bits == {23'd0, cf_dropout_bits - 9'd1});
  cp_dropout_run_of_d :
  cover property (@(posedge clk) rs_rst_n && li_edge && cv_run_began_q && cv_run_dropped_q &&
      cv_run_bits == {23'd0, cv_run_dropout_q});

  // Cover point: a loss of lock with stat_lock_losses already at its ceiling.
  cp_losses_at_ceiling :
  cover property (@(posedge clk) cv_loss && cv_losses_prev_q == COUNT_MAX &&
      stat_lock_losses == COUNT_MAX);

  // Cover point: reset while locked (stat_lock at the edge before rst_n fell).
  cp_reset_locked :
  cover property (@(posedge clk) !rst_n && cv_rst_prev_q && cv_lock_at_q);

  // Cover point: a configuration port changed while locked, held over a cell end, and taken at
  // the next sampling edge.
  cp_cfg_change_waits_in_lock :
  cover property (@(posedge clk) rs_rst_n && lk_restart && cv_change_in_lock_q);

  // Cover point: each clamp of the increment at a sampling edge.
  cp_inc_clamps :
  cover property (@(posedge clk) &cv_inc_clamps_q);

  // Cover point: lock and unlock counts at their edges (0 and above W).
  cp_count_edges :
  cover property (@(posedge clk) &cv_count_edges_q);

  // Cover point: in lock, an integral update with the floor above ki: f moved by the in-lock
  // shift, to another value than the acquiring shift would have given.
  cp_ki_floor_in_lock :
  cover property (@(posedge clk) cv_up_seen && cv_up_locked_q && cv_up_above_q && cv_up_moved);

  // Cover point: in lock, an integral update with ki at or above the floor: the two shifts equal.
  cp_ki_at_floor_in_lock :
  cover property (@(posedge clk) cv_up_seen && cv_up_locked_q && cv_up_at_floor_q);

  // Cover point: with the floor above ki, the W-th transition of the window that gave lock
  // updated f by the acquiring shift, and the next update, the first after lock rose, by the
  // in-lock shift.
  cp_ki_floor_from_lock_rise :
  cover property (@(posedge clk) cv_wth_acq_q && cv_up_seen && cv_up_locked_q && cv_up_above_q &&
      cv_up_moved);

  // Cover point: the first update after stat_lock fell (a restart in lock, a loss by the unlock
  // count or by dropout) with the floor above ki: f moved by the acquiring shift again.
  cp_ki_acquiring_after_lock :
  cover property (@(posedge clk) cv_left_lock_q && cv_up_seen && !cv_up_locked_q &&
      cv_up_above_q && cv_up_moved);

  // Cover point: in lock, an integral update with max(ki, floor) + L above 31: the shift taken at
  // its cap of 31.
  cp_ki_lock_shift_cap :
  cover property (@(posedge clk) cv_up_seen && cv_up_locked_q && cv_up_capped_q);

endmodule
