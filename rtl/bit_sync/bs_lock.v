// bs_lock.v: PCM bit synchronizer lock detector.
// Counts in-phase transitions over a window of transitions, resolves the
// Bi-phase half-bit ambiguity from the transition classes, times dropouts in
// cell events half a bit from the code's transitions, keeps the lock state and
// the lock-loss counter, and issues each acquisition restart, at which the
// configuration is sampled.

module bs_lock (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        restart,
    // Classed transitions and cell events
    input  wire        lf_tr_valid,
    input  wire        lf_tr_inphase,
    input  wire        lf_tr_mid,
    input  wire        nc_wrap,
    input  wire        nc_mid,
    // Sampled configuration
    input  wire [ 2:0] cf_code,
    input  wire        cf_biphase,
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

  reg                   lk_first_q;
  reg                   lk_event_q;
  reg                   lk_state_q;
  reg                   lk_flip_q;
  reg  [BS_COUNT_W-1:0] lk_losses_q;
  reg  [  BS_WIN_W-1:0] lk_count_q;
  reg  [  BS_WIN_W-1:0] lk_inphase_q;
  reg  [  BS_WIN_W-1:0] lk_boundary_q;
  reg  [  BS_WIN_W-1:0] lk_mid_q;
  reg                   lk_win_done_q;
  reg  [  BS_WIN_W-1:0] lk_win_inphase_q;
  reg  [  BS_WIN_W-1:0] lk_win_boundary_q;
  reg  [  BS_WIN_W-1:0] lk_win_mid_q;
  reg  [ BS_DROP_W-1:0] lk_quiet_q;

  wire                  lk_restart_c;
  wire [  BS_WIN_W-1:0] lk_window_c;
  wire [  BS_WIN_W-1:0] lk_count_next_c;
  wire [  BS_WIN_W-1:0] lk_inphase_next_c;
  wire [  BS_WIN_W-1:0] lk_boundary_next_c;
  wire [  BS_WIN_W-1:0] lk_mid_next_c;
  wire                  lk_last_c;
  wire [  BS_WIN_W-1:0] lk_always_c;
  wire [  BS_WIN_W-1:0] lk_other_c;
  wire [  BS_WIN_W-1:0] lk_margin_c;
  wire                  lk_misaligned_c;
  wire                  lk_aligned_c;
  wire                  lk_settled_c;
  wire                  lk_good_c;
  wire                  lk_poor_c;
  wire                  lk_quiet_event_c;
  wire [ BS_DROP_W-1:0] lk_quiet_next_c;
  wire                  lk_dropout_c;
  wire                  lk_judge_c;
  wire                  lk_loss_c;

  // Every source of a fresh acquisition: the port at once, reset release and
  // the loop's own events a clock after they are found.
  assign lk_restart_c = restart | lk_first_q | lk_event_q;

  assign lk_window_c = BS_WIN_BASE << cf_lock_window;
  assign lk_count_next_c = lk_count_q + 8'd1;
  assign lk_inphase_next_c = lk_inphase_q + {7'd0, lf_tr_inphase};
  assign lk_boundary_next_c = lk_boundary_q + {7'd0, ~lf_tr_mid};
  assign lk_mid_next_c = lk_mid_q + {7'd0, lf_tr_mid};
  assign lk_last_c = lf_tr_valid & (lk_count_next_c == lk_window_c);

  // The half that always carries a transition: mid-cell for Bi-phase-L, the
  // boundary for -M and -S. Random data puts about twice as many transitions
  // there as in the other half; data that gives both halves alike (Bi-phase-L
  // all ones, say) puts as many in each. A half is proven, or found half a bit
  // off, only by a lead of W/4 transitions, which a stray transition or one
  // classed at the quarter-bit border (each moving the lead by 2) cannot make.
  assign lk_always_c = (cf_code == BS_CODE_BIPHL) ? lk_win_mid_q : lk_win_boundary_q;
  assign lk_other_c = (cf_code == BS_CODE_BIPHL) ? lk_win_boundary_q : lk_win_mid_q;
  assign lk_margin_c = BS_HALF_MARGIN << cf_lock_window;
  // Counts are at most W = 128 and the margin at most 32: no carry out of 8 bits.
  assign lk_misaligned_c = cf_biphase & (lk_other_c >= lk_always_c + lk_margin_c);
  assign lk_aligned_c = ~cf_biphase | (lk_always_c >= lk_other_c + lk_margin_c);
  // The classes are read only from a settled loop (the in-phase count for
  // lock): while it pulls in, transitions near the quarter-bit border are
  // classed either way, and a flip taken then could be a wrong one.
  assign lk_settled_c = (lk_win_inphase_q >= cf_lock_count);
  assign lk_good_c = lk_settled_c & lk_aligned_c;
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
      lk_event_q        <= 1'b0;
      lk_state_q        <= BS_ACQUIRE;
      lk_flip_q         <= 1'b0;
      lk_losses_q       <= {BS_COUNT_W{1'b0}};
      lk_count_q        <= {BS_WIN_W{1'b0}};
      lk_inphase_q      <= {BS_WIN_W{1'b0}};
      lk_boundary_q     <= {BS_WIN_W{1'b0}};
      lk_mid_q          <= {BS_WIN_W{1'b0}};
      lk_win_done_q     <= 1'b0;
      lk_win_inphase_q  <= {BS_WIN_W{1'b0}};
      lk_win_boundary_q <= {BS_WIN_W{1'b0}};
      lk_win_mid_q      <= {BS_WIN_W{1'b0}};
      lk_quiet_q        <= {BS_DROP_W{1'b0}};
    end else begin
      lk_first_q    <= 1'b0;
      // A loss in lock, or a dropout while acquiring, restarts acquisition at the
      // next edge.
      lk_event_q    <= lk_loss_c | (lk_dropout_c & (lk_state_q == BS_ACQUIRE) & ~lk_restart_c);
      lk_flip_q     <= lk_judge_c & (lk_state_q == BS_ACQUIRE) & lk_settled_c & lk_misaligned_c;

      // Window counts; the W-th transition closes the window and is judged in
      // the next clock.
      lk_win_done_q <= lk_last_c & ~lk_restart_c;
      if (lk_restart_c | lk_last_c) begin
        lk_count_q    <= {BS_WIN_W{1'b0}};
        lk_inphase_q  <= {BS_WIN_W{1'b0}};
        lk_boundary_q <= {BS_WIN_W{1'b0}};
        lk_mid_q      <= {BS_WIN_W{1'b0}};
      end else if (lf_tr_valid) begin
        lk_count_q    <= lk_count_next_c;
        lk_inphase_q  <= lk_inphase_next_c;
        lk_boundary_q <= lk_boundary_next_c;
        lk_mid_q      <= lk_mid_next_c;
      end
      if (lk_last_c) begin
        lk_win_inphase_q  <= lk_inphase_next_c;
        lk_win_boundary_q <= lk_boundary_next_c;
        lk_win_mid_q      <= lk_mid_next_c;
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
