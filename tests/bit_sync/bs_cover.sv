// bs_cover.sv: cover properties of the bit synchronizer's test plan, one label each, written from
// the specification ("Test plan", "Lock detection", "Configuration", "Line input", "NCO and bit
// timing", "Loop filter", "Bi-phase half-bit ambiguity", "Reset and restart"), seen from the ports
// of pcm_bit_sync and the nets between its units. Bound by bs_cover_bind.sv; a point counts when it
// is hit in any test (tests/coverage_report.sh). Verilator builds only.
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
    input logic        nc_wrap,
    input logic        nc_mid,
    input logic        nc_flip,
    input logic [ 2:0] cf_code,
    input logic        cf_biphase,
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
  logic             cv_acq_judge;  // a Bi-phase window judged while acquiring
  logic             cv_settled;  // the judged window has the in-phase count for lock
  logic             cv_off;  // the judged window's lead at most -W/4: half a bit off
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
  logic             cv_unproven_q;  // the last edge judged an unproven window with enough in phase
  logic             cv_proven_q;  // the last edge judged a lead of W/4 with enough in phase
  logic             cv_off_q;  // the last edge judged a lead of -W/4 with enough in phase
  logic             cv_off_unsettled_q;  // the last edge judged half a bit off, too few in phase
  logic             cv_flip_wait_q;  // a flip requested and not yet applied
  logic             cv_unproven_lock_q;  // the last edge judged an unproven window in lock
  logic             cv_line_seen_q;  // a transition since the last sampling edge
  logic             cv_flipped_q;  // a half-bit flip since the last sampling edge
  logic             cv_poor_judge_q;  // in lock, a window judged below the unlock count
  logic             cv_change_in_lock_q;  // a port changed while locked, over a cell end
  // Never cleared, so that the runs before each reset of a test still count.
  logic [      6:0] cv_fast_codes_q;  // codes locked at their fastest rate
  logic [      3:0] cv_windows_q;  // window sizes that gave lock
  logic [      2:0] cv_inc_clamps_q;  // below 2^13, above 2^29 (NRZ), above 2^28 (Bi-phase)
  logic [      3:0] cv_count_edges_q;
  logic             cv_rst_prev_q;
  logic             cv_lock_at_q;  // stat_lock at the last edge out of reset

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
  assign cv_settled = lk_win_inphase_q >= cf_lock_count;
  assign cv_off = cv_other >= cv_always + cv_margin;
  // Bi-phase-L's transitions sit on every mid-cell, so its dropout counts wraps; every other
  // code's lie on boundaries (all of them for -M and -S), so it counts mid events.
  assign cv_count_event = (cf_code == BIPHL) ? nc_wrap : nc_mid;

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
      cv_off_q            <= 1'b0;
      cv_off_unsettled_q  <= 1'b0;
      cv_flip_wait_q      <= 1'b0;
      cv_unproven_lock_q  <= 1'b0;
      cv_line_seen_q      <= 1'b0;
      cv_flipped_q        <= 1'b0;
      cv_poor_judge_q     <= 1'b0;
      cv_change_in_lock_q <= 1'b0;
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
      // Half-bit margin: a lead of W/4 proves the half, -W/4 is half a bit off, one in between
      // leaves it unproven.
      // The flip, like lock, reads the classes only from a window with the in-phase count for
      // lock.
      cv_unproven_q <= cv_acq_judge && cv_unproven && cv_settled;
      cv_proven_q <= cv_acq_judge && cv_always == cv_other + cv_margin && cv_settled;
      cv_off_q <= cv_acq_judge && cv_other == cv_always + cv_margin && cv_settled;
      cv_off_unsettled_q <= cv_acq_judge && cv_off && !cv_settled;
      // A flip request waits in the NCO for its edge; an acquisition restart drops it.
      cv_flip_wait_q <= (lk_flip || cv_flip_wait_q) && !nc_flip && !lk_restart;
      cv_unproven_lock_q <= cv_judge && cf_biphase && stat_lock && cv_unproven &&
          lk_win_inphase_q >= cf_unlock_count;
      cv_poor_judge_q <= cv_judge && stat_lock && lk_win_inphase_q < cf_unlock_count;
      if (lk_restart) begin
        cv_cfg_q            <= cv_cfg;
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
    // Lock count 0 gives lock; an unlock count above W loses it; a lock count above W refuses a
    // window of W in-phase transitions; unlock count 0 keeps lock through a poor window.
    if (cv_lock_rise && cf_lock_count == 8'd0) cv_count_edges_q[0] <= 1'b1;
    if (cv_loss && cv_poor_judge_q && {1'b0, cf_unlock_count} > cv_window)
      cv_count_edges_q[1] <= 1'b1;
    if (cv_judge && !stat_lock && {1'b0, lk_win_inphase_q} == cv_window &&
        {1'b0, cf_lock_count} > cv_window)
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

  // Cover point: while acquiring, a Bi-phase window with a lead strictly between -W/4 and W/4
  // and enough in phase for lock: no lock and no flip at its judgement.
  cp_biphase_half_unproven :
  cover property (@(posedge clk) rs_rst_n && cv_unproven_q && !stat_lock && !lk_flip);

  // Cover point: in lock, a Bi-phase window with the half unproven and enough in phase to keep
  // lock: no loss.
  cp_biphase_unproven_keeps_lock :
  cover property (@(posedge clk) rs_rst_n && cv_unproven_lock_q && stat_lock);

  // Cover point: the half proven at a lead of exactly W/4: lock.
  cp_biphase_proven_at_margin :
  cover property (@(posedge clk) rs_rst_n && cv_proven_q && stat_lock);

  // Cover point: half a bit off at a lead of exactly -W/4 while acquiring, with the in-phase count
  // for lock: a flip.
  cp_biphase_off_at_margin :
  cover property (@(posedge clk) rs_rst_n && cv_off_q && lk_flip);

  // Cover point: while acquiring, a window half a bit off (a lead of at most -W/4) without the
  // in-phase count for lock: no flip.
  cp_biphase_off_unsettled :
  cover property (@(posedge clk) rs_rst_n && cv_off_unsettled_q && !lk_flip);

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

endmodule
