// fs_frame_fsm.v: PCM frame synchronizer state machine.
// SEARCH, CHECK, LOCK and FLYWHEEL, one event per received bit: the frame bit
// counter, the alternate candidate that CHECK keeps, the slip window, the held
// polarity, the sampled frame settings and the status counters.

module fs_frame_fsm (
    input  wire        clk,
    input  wire        rst_n,
    // Control and configuration, sampled at fm_cfg_load
    input  wire        restart,
    input  wire [ 2:0] cfg_sync_len,
    input  wire [10:0] cfg_frame_len,
    input  wire [ 2:0] cfg_search_tol,
    input  wire [ 2:0] cfg_check_tol,
    input  wire [ 2:0] cfg_lock_tol,
    input  wire [ 2:0] cfg_check_frames,
    input  wire [ 3:0] cfg_flywheel_frames,
    input  wire [ 1:0] cfg_polarity,
    input  wire        cfg_slip_window,
    input  wire [ 1:0] cfg_sf_mode,
    output wire        fm_cfg_load,
    output wire        fm_flush,
    output wire [ 1:0] fm_sync_len_m1,
    // Correlator results of one bit
    input  wire        co_valid,
    input  wire [ 5:0] co_err_norm,
    input  wire [ 5:0] co_err_comp,
    // To the word output and subframe units
    output wire [ 1:0] fm_state,
    output wire        fm_word_end,
    output wire        fm_frame_start,
    output wire        fm_dec,
    output wire        fm_found,
    output wire        fm_comp,
    output wire [ 5:0] fm_errors,
    output wire        fm_inverted,
    // Status counters
    output wire [15:0] stat_frames_locked,
    output wire [15:0] stat_lock_losses,
    output wire [15:0] stat_slips
);

  `include "fs_defs.vh"

  // Sampled settings
  reg  [            1:0] fm_sync_len_m1_q;
  reg  [ FS_INDEX_W-1:0] fm_frame_last_q;
  reg  [   FS_TOL_W-1:0] fm_search_tol_q;
  reg  [   FS_TOL_W-1:0] fm_check_tol_q;
  reg  [   FS_TOL_W-1:0] fm_lock_tol_q;
  reg  [  FS_HITS_W-1:0] fm_check_frames_q;
  reg  [FS_MISSES_W-1:0] fm_flywheel_q;
  reg                    fm_pol_auto_q;
  reg                    fm_pol_fixed_q;
  reg                    fm_slip_q;
  reg                    fm_comp_mode_q;
  reg                    fm_started_q;
  // Bits received since reset or restart, saturating at the longest sync
  reg  [  FS_FILL_W-1:0] fm_fill_q;

  // State, frame position of the last event, counts
  reg  [ FS_STATE_W-1:0] fm_state_q;
  reg  [ FS_INDEX_W-1:0] fm_word_q;
  reg  [   FS_BIT_W-1:0] fm_bit_q;
  reg  [  FS_HITS_W-1:0] fm_hits_q;
  reg  [FS_MISSES_W-1:0] fm_misses_q;
  reg                    fm_pol_q;
  // Alternate candidate of CHECK
  reg                    fm_alt_valid_q;
  reg  [ FS_INDEX_W-1:0] fm_alt_word_q;
  reg  [   FS_BIT_W-1:0] fm_alt_bit_q;
  reg                    fm_alt_pol_q;
  // Slip window
  reg                    fm_early_hit_q;
  reg  [   FS_TOL_W-1:0] fm_early_err_q;
  reg                    fm_early_comp_q;
  reg                    fm_late_wait_q;
  reg  [   FS_ERR_W-1:0] fm_ontime_err_q;
  // Fields of the latest delivered frame
  reg                    fm_dec_q;
  reg                    fm_found_q;
  reg                    fm_comp_q;
  reg  [   FS_ERR_W-1:0] fm_errors_q;
  reg                    fm_inverted_q;
  // Status counters
  reg  [ FS_COUNT_W-1:0] fm_frames_locked_q;
  reg  [ FS_COUNT_W-1:0] fm_lock_losses_q;
  reg  [ FS_COUNT_W-1:0] fm_slips_q;

  // Next values
  reg  [ FS_STATE_W-1:0] fm_state_d;
  reg  [ FS_INDEX_W-1:0] fm_word_d;
  reg  [   FS_BIT_W-1:0] fm_bit_d;
  reg  [  FS_HITS_W-1:0] fm_hits_d;
  reg  [FS_MISSES_W-1:0] fm_misses_d;
  reg                    fm_pol_d;
  reg                    fm_alt_valid_d;
  reg  [ FS_INDEX_W-1:0] fm_alt_word_d;
  reg  [   FS_BIT_W-1:0] fm_alt_bit_d;
  reg                    fm_alt_pol_d;
  reg                    fm_early_hit_d;
  reg  [   FS_TOL_W-1:0] fm_early_err_d;
  reg                    fm_early_comp_d;
  reg                    fm_late_wait_d;
  reg  [   FS_ERR_W-1:0] fm_ontime_err_d;
  reg                    fm_dec_d;
  reg                    fm_found_d;
  reg                    fm_comp_d;
  reg  [   FS_ERR_W-1:0] fm_errors_d;
  reg                    fm_search_entry;
  reg                    fm_locked_inc;
  reg                    fm_loss_inc;
  reg                    fm_slip_inc;

  // Clamped settings at the sample
  reg  [            1:0] fm_cfg_sync_m1;
  reg  [ FS_INDEX_W-1:0] fm_cfg_frame_last;
  wire [  FS_FLEN_W-1:0] fm_cfg_frame_min;

  wire                   fm_event;
  wire [ FS_INDEX_W-1:0] fm_sync_last_word;
  wire [ FS_INDEX_W-1:0] fm_start_word;
  wire [ FS_INDEX_W-1:0] fm_cnt_word;
  wire [   FS_BIT_W-1:0] fm_cnt_bit;
  wire [ FS_INDEX_W-1:0] fm_alt_cnt_word;
  wire [   FS_BIT_W-1:0] fm_alt_cnt_bit;
  wire                   fm_at_early;
  wire                   fm_at_ontime;

  wire                   fm_word_wrap;
  wire                   fm_alt_word_wrap;
  wire [ FS_INDEX_W-1:0] fm_word_inc;
  wire [ FS_INDEX_W-1:0] fm_alt_word_inc;
  wire                   fm_srch_norm;
  wire                   fm_srch_fixed;
  wire                   fm_srch_both;
  wire                   fm_srch_inv;
  wire                   fm_srch_match;
  wire                   fm_srch_hit;
  wire                   fm_srch_pol;
  wire                   fm_win_full;
  wire [   FS_TOL_W-1:0] fm_tol;
  wire [   FS_ERR_W-1:0] fm_err_true;
  wire [   FS_ERR_W-1:0] fm_err_cmpl;
  wire                   fm_true_ok;
  wire                   fm_cmpl_ok;
  wire                   fm_hit;
  wire [   FS_ERR_W-1:0] fm_hit_err;

  // ---------------------------------------------------------------------------
  // Configuration sample: at entry to search, at restart, first edge after reset.
  assign fm_cfg_load      = fm_search_entry | restart | ~fm_started_q;
  assign fm_flush         = restart;
  // At least the sync and one more word, so word 0 has a delivery slot.
  assign fm_cfg_frame_min = {9'd0, fm_cfg_sync_m1} + 11'd2;

  always @* begin
    if (cfg_sync_len <= 3'd1) begin
      fm_cfg_sync_m1 = 2'd0;
    end else if (cfg_sync_len >= 3'd4) begin
      fm_cfg_sync_m1 = 2'd3;
    end else begin
      fm_cfg_sync_m1 = cfg_sync_len[1:0] - 2'd1;
    end
  end

  always @* begin
    if (cfg_frame_len < fm_cfg_frame_min) begin
      fm_cfg_frame_last = fm_cfg_frame_min[FS_INDEX_W-1:0] - 10'd1;
    end else if (cfg_frame_len > FS_MAX_FRAME_WORDS[FS_FLEN_W-1:0]) begin
      fm_cfg_frame_last = FS_MAX_FRAME_WORDS[FS_INDEX_W-1:0] - 10'd1;
    end else begin
      fm_cfg_frame_last = cfg_frame_len[FS_INDEX_W-1:0] - 10'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame position of this event: one bit after the last event's.
  assign fm_event          = co_valid & ~restart;
  assign fm_sync_last_word = {8'd0, fm_sync_len_m1_q};
  assign fm_start_word     = fm_sync_last_word + 10'd1;
  assign fm_cnt_bit        = fm_bit_q + 3'd1;
  assign fm_alt_cnt_bit    = fm_alt_bit_q + 3'd1;
  assign fm_word_wrap      = fm_word_q == fm_frame_last_q;
  assign fm_alt_word_wrap  = fm_alt_word_q == fm_frame_last_q;
  assign fm_word_inc       = fm_word_wrap ? {FS_INDEX_W{1'b0}} : fm_word_q + 10'd1;
  assign fm_alt_word_inc   = fm_alt_word_wrap ? {FS_INDEX_W{1'b0}} : fm_alt_word_q + 10'd1;
  assign fm_cnt_word       = (fm_bit_q == FS_BIT_LAST) ? fm_word_inc : fm_word_q;
  assign fm_alt_cnt_word   = (fm_alt_bit_q == FS_BIT_LAST) ? fm_alt_word_inc : fm_alt_word_q;
  assign fm_at_ontime      = (fm_cnt_word == fm_sync_last_word) & (fm_cnt_bit == FS_BIT_LAST);
  assign fm_at_early       = (fm_cnt_word == fm_sync_last_word) & (fm_cnt_bit == FS_BIT_EARLY);

  // The window holds only received bits from the event of the 8 x S-th bit
  // since reset or restart on; before it, zeros never received would take part.
  assign fm_win_full       = fm_fill_q >= {fm_sync_len_m1_q, 3'b111};

  // Search test: either polarity in auto (normal first), else the fixed one;
  // in complemented-sync mode both forms are syncs.
  assign fm_srch_norm      = co_err_norm <= {3'd0, fm_search_tol_q};
  assign fm_srch_inv       = co_err_comp <= {3'd0, fm_search_tol_q};
  assign fm_srch_fixed     = fm_pol_fixed_q ? fm_srch_inv : fm_srch_norm;
  assign fm_srch_both      = fm_pol_auto_q | fm_comp_mode_q;
  assign fm_srch_match     = fm_srch_both ? (fm_srch_norm | fm_srch_inv) : fm_srch_fixed;
  assign fm_srch_hit       = fm_srch_match & fm_win_full;
  assign fm_srch_pol       = fm_pol_auto_q ? ~fm_srch_norm : fm_pol_fixed_q;

  // Check, lock and flywheel test in the held polarity; the true form wins.
  assign fm_tol            = (fm_state_q == FS_CHECK) ? fm_check_tol_q : fm_lock_tol_q;
  assign fm_err_true       = fm_pol_q ? co_err_comp : co_err_norm;
  assign fm_err_cmpl       = fm_pol_q ? co_err_norm : co_err_comp;
  assign fm_true_ok        = fm_err_true <= {3'd0, fm_tol};
  assign fm_cmpl_ok        = fm_comp_mode_q & (fm_err_cmpl <= {3'd0, fm_tol});
  assign fm_hit            = fm_true_ok | fm_cmpl_ok;
  assign fm_hit_err        = fm_true_ok ? fm_err_true : fm_err_cmpl;

  // ---------------------------------------------------------------------------
  always @* begin
    fm_state_d      = fm_state_q;
    fm_word_d       = fm_word_q;
    fm_bit_d        = fm_bit_q;
    fm_hits_d       = fm_hits_q;
    fm_misses_d     = fm_misses_q;
    fm_pol_d        = fm_pol_q;
    fm_alt_valid_d  = fm_alt_valid_q;
    fm_alt_word_d   = fm_alt_word_q;
    fm_alt_bit_d    = fm_alt_bit_q;
    fm_alt_pol_d    = fm_alt_pol_q;
    fm_early_hit_d  = fm_early_hit_q;
    fm_early_err_d  = fm_early_err_q;
    fm_early_comp_d = fm_early_comp_q;
    fm_late_wait_d  = fm_late_wait_q;
    fm_ontime_err_d = fm_ontime_err_q;
    fm_dec_d        = 1'b0;
    fm_found_d      = fm_found_q;
    fm_comp_d       = fm_comp_q;
    fm_errors_d     = fm_errors_q;
    fm_search_entry = 1'b0;
    fm_locked_inc   = 1'b0;
    fm_loss_inc     = 1'b0;
    fm_slip_inc     = 1'b0;

    if (fm_event) begin
      if (fm_state_q != FS_SEARCH) begin
        fm_word_d = fm_cnt_word;
        fm_bit_d  = fm_cnt_bit;
      end
      case (fm_state_q)
        FS_SEARCH: begin
          if (fm_srch_hit) begin
            fm_state_d     = FS_CHECK;
            fm_word_d      = fm_sync_last_word;
            fm_bit_d       = FS_BIT_LAST;
            fm_hits_d      = {FS_HITS_W{1'b0}};
            fm_pol_d       = fm_srch_pol;
            fm_alt_valid_d = 1'b0;
          end
        end

        FS_CHECK: begin
          fm_alt_word_d = fm_alt_cnt_word;
          fm_alt_bit_d  = fm_alt_cnt_bit;
          if (fm_at_ontime) begin
            if (fm_hit) begin
              fm_alt_valid_d = 1'b0;
              if (fm_hits_q + 3'd1 == fm_check_frames_q) begin
                fm_state_d    = FS_LOCK;
                fm_dec_d      = 1'b1;
                fm_found_d    = 1'b1;
                fm_comp_d     = ~fm_true_ok;
                fm_errors_d   = fm_hit_err;
                fm_locked_inc = 1'b1;
              end else begin
                fm_hits_d = fm_hits_q + 3'd1;
              end
            end else if (fm_alt_valid_q) begin
              // The earliest search hit since the candidate was set takes over;
              // its next predicted bit is still ahead.
              fm_word_d      = fm_alt_cnt_word;
              fm_bit_d       = fm_alt_cnt_bit;
              fm_hits_d      = {FS_HITS_W{1'b0}};
              fm_pol_d       = fm_alt_pol_q;
              fm_alt_valid_d = 1'b0;
            end else if (fm_srch_hit) begin
              fm_hits_d = {FS_HITS_W{1'b0}};
              fm_pol_d  = fm_srch_pol;
            end else begin
              fm_state_d      = FS_SEARCH;
              fm_search_entry = 1'b1;
            end
          end else if (!fm_alt_valid_q && fm_srch_hit) begin
            fm_alt_valid_d = 1'b1;
            fm_alt_word_d  = fm_sync_last_word;
            fm_alt_bit_d   = FS_BIT_LAST;
            fm_alt_pol_d   = fm_srch_pol;
          end
        end

        FS_LOCK: begin
          if (fm_late_wait_q) begin
            // The bit after a missed on-time sync: the late position.
            fm_late_wait_d = 1'b0;
            fm_dec_d       = 1'b1;
            if (fm_hit) begin
              fm_word_d     = fm_sync_last_word;
              fm_bit_d      = FS_BIT_LAST;
              fm_found_d    = 1'b1;
              fm_comp_d     = ~fm_true_ok;
              fm_errors_d   = fm_hit_err;
              fm_slip_inc   = 1'b1;
              fm_locked_inc = 1'b1;
            end else begin
              fm_state_d  = FS_FLYWHEEL;
              fm_misses_d = {{(FS_MISSES_W - 1) {1'b0}}, 1'b1};
              fm_found_d  = 1'b0;
              fm_comp_d   = 1'b0;
              fm_errors_d = fm_ontime_err_q;
            end
          end else if (fm_slip_q && fm_at_early) begin
            fm_early_hit_d  = fm_hit;
            fm_early_err_d  = fm_hit_err[FS_TOL_W-1:0];
            fm_early_comp_d = ~fm_true_ok;
          end else if (fm_at_ontime) begin
            fm_early_hit_d = 1'b0;
            if (fm_hit) begin
              fm_dec_d      = 1'b1;
              fm_found_d    = 1'b1;
              fm_comp_d     = ~fm_true_ok;
              fm_errors_d   = fm_hit_err;
              fm_locked_inc = 1'b1;
            end else if (fm_slip_q && fm_early_hit_q) begin
              // One bit was lost: this bit is already the first after the sync.
              fm_word_d     = fm_start_word;
              fm_bit_d      = {FS_BIT_W{1'b0}};
              fm_dec_d      = 1'b1;
              fm_found_d    = 1'b1;
              fm_comp_d     = fm_early_comp_q;
              fm_errors_d   = {3'd0, fm_early_err_q};
              fm_slip_inc   = 1'b1;
              fm_locked_inc = 1'b1;
            end else if (fm_slip_q) begin
              fm_late_wait_d  = 1'b1;
              fm_ontime_err_d = fm_err_true;
            end else begin
              fm_state_d  = FS_FLYWHEEL;
              fm_misses_d = {{(FS_MISSES_W - 1) {1'b0}}, 1'b1};
              fm_dec_d    = 1'b1;
              fm_found_d  = 1'b0;
              fm_comp_d   = 1'b0;
              fm_errors_d = fm_err_true;
            end
          end
        end

        default: begin  // FS_FLYWHEEL
          if (fm_at_ontime) begin
            if (fm_hit) begin
              fm_state_d    = FS_LOCK;
              fm_dec_d      = 1'b1;
              fm_found_d    = 1'b1;
              fm_comp_d     = ~fm_true_ok;
              fm_errors_d   = fm_hit_err;
              fm_locked_inc = 1'b1;
            end else if (fm_misses_q >= fm_flywheel_q) begin
              fm_state_d      = FS_SEARCH;
              fm_search_entry = 1'b1;
              fm_loss_inc     = 1'b1;
            end else begin
              fm_misses_d = fm_misses_q + 4'd1;
              fm_dec_d    = 1'b1;
              fm_found_d  = 1'b0;
              fm_comp_d   = 1'b0;
              fm_errors_d = fm_err_true;
            end
          end
        end
      endcase
    end

    // Restart wins over any event: the event of this clock is not processed.
    if (restart) begin
      fm_state_d     = FS_SEARCH;
      fm_alt_valid_d = 1'b0;
      fm_late_wait_d = 1'b0;
      fm_early_hit_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fm_sync_len_m1_q  <= 2'd0;
      fm_frame_last_q   <= 10'd1;
      fm_search_tol_q   <= {FS_TOL_W{1'b0}};
      fm_check_tol_q    <= {FS_TOL_W{1'b0}};
      fm_lock_tol_q     <= {FS_TOL_W{1'b0}};
      fm_check_frames_q <= {{(FS_HITS_W - 1) {1'b0}}, 1'b1};
      fm_flywheel_q     <= {{(FS_MISSES_W - 1) {1'b0}}, 1'b1};
      fm_pol_auto_q     <= 1'b0;
      fm_pol_fixed_q    <= 1'b0;
      fm_slip_q         <= 1'b0;
      fm_comp_mode_q    <= 1'b0;
      fm_started_q      <= 1'b0;
      fm_fill_q         <= {FS_FILL_W{1'b0}};
    end else begin
      fm_started_q <= 1'b1;
      // The correlator keeps its history across restart, but the bits in it
      // from before are not counted.
      if (restart) begin
        fm_fill_q <= {FS_FILL_W{1'b0}};
      end else if (fm_event && (fm_fill_q != FS_FILL_MAX)) begin
        fm_fill_q <= fm_fill_q + 1'b1;
      end
      if (fm_cfg_load) begin
        fm_sync_len_m1_q  <= fm_cfg_sync_m1;
        fm_frame_last_q   <= fm_cfg_frame_last;
        fm_search_tol_q   <= cfg_search_tol;
        fm_check_tol_q    <= cfg_check_tol;
        fm_lock_tol_q     <= cfg_lock_tol;
        fm_check_frames_q <= (cfg_check_frames == 3'd0) ? 3'd1 : cfg_check_frames;
        fm_flywheel_q     <= (cfg_flywheel_frames == 4'd0) ? 4'd1 : cfg_flywheel_frames;
        // Complemented-sync subframe marks and auto polarity would both claim the
        // complemented pattern: in that mode auto is read as normal.
        fm_pol_auto_q     <= cfg_polarity[1] & (cfg_sf_mode != FS_SF_COMP);
        fm_pol_fixed_q    <= (cfg_polarity == FS_POL_INVERTED);
        fm_slip_q         <= cfg_slip_window;
        fm_comp_mode_q    <= (cfg_sf_mode == FS_SF_COMP);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fm_state_q         <= FS_SEARCH;
      fm_word_q          <= {FS_INDEX_W{1'b0}};
      fm_bit_q           <= {FS_BIT_W{1'b0}};
      fm_hits_q          <= {FS_HITS_W{1'b0}};
      fm_misses_q        <= {FS_MISSES_W{1'b0}};
      fm_pol_q           <= 1'b0;
      fm_alt_valid_q     <= 1'b0;
      fm_alt_word_q      <= {FS_INDEX_W{1'b0}};
      fm_alt_bit_q       <= {FS_BIT_W{1'b0}};
      fm_alt_pol_q       <= 1'b0;
      fm_early_hit_q     <= 1'b0;
      fm_early_err_q     <= {FS_TOL_W{1'b0}};
      fm_early_comp_q    <= 1'b0;
      fm_late_wait_q     <= 1'b0;
      fm_ontime_err_q    <= {FS_ERR_W{1'b0}};
      fm_dec_q           <= 1'b0;
      fm_found_q         <= 1'b0;
      fm_comp_q          <= 1'b0;
      fm_errors_q        <= {FS_ERR_W{1'b0}};
      fm_inverted_q      <= 1'b0;
      fm_frames_locked_q <= {FS_COUNT_W{1'b0}};
      fm_lock_losses_q   <= {FS_COUNT_W{1'b0}};
      fm_slips_q         <= {FS_COUNT_W{1'b0}};
    end else begin
      fm_state_q      <= fm_state_d;
      fm_word_q       <= fm_word_d;
      fm_bit_q        <= fm_bit_d;
      fm_hits_q       <= fm_hits_d;
      fm_misses_q     <= fm_misses_d;
      fm_pol_q        <= fm_pol_d;
      fm_alt_valid_q  <= fm_alt_valid_d;
      fm_alt_word_q   <= fm_alt_word_d;
      fm_alt_bit_q    <= fm_alt_bit_d;
      fm_alt_pol_q    <= fm_alt_pol_d;
      fm_early_hit_q  <= fm_early_hit_d;
      fm_early_err_q  <= fm_early_err_d;
      fm_early_comp_q <= fm_early_comp_d;
      fm_late_wait_q  <= fm_late_wait_d;
      fm_ontime_err_q <= fm_ontime_err_d;
      fm_dec_q        <= fm_dec_d;
      fm_found_q      <= fm_found_d;
      fm_comp_q       <= fm_comp_d;
      fm_errors_q     <= fm_errors_d;
      if (fm_dec_d) begin
        fm_inverted_q <= fm_pol_q;
      end
      if (fm_locked_inc && (fm_frames_locked_q != FS_COUNT_MAX)) begin
        fm_frames_locked_q <= fm_frames_locked_q + 16'd1;
      end
      if (fm_loss_inc && (fm_lock_losses_q != FS_COUNT_MAX)) begin
        fm_lock_losses_q <= fm_lock_losses_q + 16'd1;
      end
      if (fm_slip_inc && (fm_slips_q != FS_COUNT_MAX)) begin
        fm_slips_q <= fm_slips_q + 16'd1;
      end
    end
  end

  // Word boundaries of a kept frame timing; word 0 of a frame leaves at (S, 7).
  assign fm_word_end        = fm_event & (fm_state_q != FS_SEARCH) & (fm_cnt_bit == FS_BIT_LAST);
  assign fm_frame_start     = fm_word_end & (fm_cnt_word == fm_start_word);

  assign fm_sync_len_m1     = fm_sync_len_m1_q;
  assign fm_state           = fm_state_q;
  assign fm_dec             = fm_dec_q;
  assign fm_found           = fm_found_q;
  assign fm_comp            = fm_comp_q;
  assign fm_errors          = fm_errors_q;
  assign fm_inverted        = fm_inverted_q;
  assign stat_frames_locked = fm_frames_locked_q;
  assign stat_lock_losses   = fm_lock_losses_q;
  assign stat_slips         = fm_slips_q;

endmodule
