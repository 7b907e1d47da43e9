// fs_cover.sv: cover properties of the specification's "Cover points" table, one label each,
// seen from the frame state machine, the bit input, the subframe unit and the ports of
// pcm_frame_sync. Bound by fs_cover_bind.sv; a point counts when it is hit in any test
// (tests/coverage_report.sh). Verilator builds only.
module fs_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        rs_rst_n,
    input logic        restart,
    input logic [ 2:0] cfg_sync_len,
    input logic [10:0] cfg_frame_len,
    input logic [ 2:0] cfg_check_frames,
    input logic [ 3:0] cfg_flywheel_frames,
    input logic [ 2:0] cfg_sf_check_frames,
    input logic [ 8:0] cfg_subframe_len,
    input logic        out_valid,
    input logic [ 9:0] out_word_index,
    input logic [15:0] stat_frames_locked,
    input logic [15:0] stat_slips,
    // Frame state machine
    input logic        fm_event,
    input logic        fm_cfg_load,
    input logic [ 1:0] fm_state_q,
    input logic [ 1:0] fm_state_d,
    input logic        fm_at_ontime,
    input logic        fm_hit,
    input logic        fm_true_ok,
    input logic        fm_srch_hit,
    input logic        fm_alt_valid_q,
    input logic [ 2:0] fm_hits_q,
    input logic [ 3:0] fm_misses_q,
    input logic [ 2:0] fm_check_frames_q,
    input logic [ 3:0] fm_flywheel_q,
    input logic [ 1:0] fm_sync_len_m1_q,
    input logic [ 9:0] fm_frame_last_q,
    input logic [ 2:0] fm_search_tol_q,
    input logic [ 2:0] fm_check_tol_q,
    input logic [ 2:0] fm_lock_tol_q,
    input logic        fm_pol_auto_q,
    input logic        fm_pol_fixed_q,
    input logic        fm_comp_mode_q,
    input logic        fm_pol_q,
    input logic        fm_slip_q,
    input logic        fm_early_hit_q,
    input logic        fm_late_wait_q,
    input logic [ 5:0] fm_err_true,
    input logic [ 5:0] co_err_norm,
    // Bit input and subframe unit
    input logic [ 2:0] bi_code_q,
    input logic        sf_id_mode_q,
    input logic        sf_comp_mode_q,
    input logic [ 9:0] sf_id_pos_q,
    input logic [ 7:0] sf_id_max_q,
    input logic        sf_lock_q
);
  localparam logic [1:0] SEARCH = 2'd0;
  localparam logic [1:0] CHECK = 2'd1;
  localparam logic [1:0] LOCK = 2'd2;
  localparam logic [1:0] FLYWHEEL = 2'd3;
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;

  logic        cv_on_time;
  logic        cv_search_plain;
  logic        cv_early_slip;
  logic        cv_late_slip;
  logic        cv_lock_entry;
  logic        cv_mid_delivery;
  // Tolerance t tested with exactly t errors (bit 2t) and with t + 1 (bit 2t + 1), per state.
  // Never cleared, so tests before a reset still count.
  logic [15:0] cv_tol_search_q;
  logic [15:0] cv_tol_check_q;
  logic [15:0] cv_tol_lock_q;
  logic        cv_early_slip_q;
  logic        cv_early_and_late_q;
  logic [ 1:0] cv_state_q;
  logic        cv_rst_prev_q;
  logic        cv_sf_lock_prev_q;
  logic        cv_in_frame_q;
  logic [ 9:0] cv_last_index_q;
  // Events since reset or restart, saturating at 31, and the count the sync length needs first.
  logic [ 4:0] cv_fill_q;
  logic [ 4:0] cv_fill_last;

  assign cv_on_time = fm_event && fm_at_ontime;
  // SEARCH with a fixed normal polarity and no complemented form: err_norm is the whole test.
  assign cv_search_plain = fm_event && fm_state_q == SEARCH && !fm_pol_auto_q && !fm_pol_fixed_q &&
      !fm_comp_mode_q;
  assign cv_early_slip = cv_on_time && fm_state_q == LOCK && fm_slip_q && !fm_hit && fm_early_hit_q;
  assign cv_late_slip = fm_event && fm_state_q == LOCK && fm_late_wait_q && fm_hit;
  assign cv_lock_entry = fm_event && fm_state_q == CHECK && fm_state_d == LOCK;
  assign cv_mid_delivery = cv_in_frame_q && cv_last_index_q != fm_frame_last_q;
  assign cv_fill_last = {fm_sync_len_m1_q, 3'b111};

  initial begin
    cv_tol_search_q     = '0;
    cv_tol_check_q      = '0;
    cv_tol_lock_q       = '0;
    cv_early_and_late_q = 1'b0;
  end

  always @(posedge clk) begin
    if (rs_rst_n) begin
      if (cv_search_plain && co_err_norm == {3'd0, fm_search_tol_q})
        cv_tol_search_q[2*fm_search_tol_q] <= 1'b1;
      if (cv_search_plain && co_err_norm == {3'd0, fm_search_tol_q} + 6'd1)
        cv_tol_search_q[2*fm_search_tol_q+1] <= 1'b1;
      if (cv_on_time && fm_state_q == CHECK && fm_err_true == {3'd0, fm_check_tol_q})
        cv_tol_check_q[2*fm_check_tol_q] <= 1'b1;
      if (cv_on_time && fm_state_q == CHECK && fm_err_true == {3'd0, fm_check_tol_q} + 6'd1)
        cv_tol_check_q[2*fm_check_tol_q+1] <= 1'b1;
      if (cv_on_time && fm_state_q == LOCK && fm_err_true == {3'd0, fm_lock_tol_q})
        cv_tol_lock_q[2*fm_lock_tol_q] <= 1'b1;
      if (cv_on_time && fm_state_q == LOCK && fm_err_true == {3'd0, fm_lock_tol_q} + 6'd1)
        cv_tol_lock_q[2*fm_lock_tol_q+1] <= 1'b1;
      // The event after an early slip tests the late window: would it have hit too?
      if (fm_event) cv_early_slip_q <= cv_early_slip;
      if (fm_event && cv_early_slip_q && fm_state_q == LOCK && fm_true_ok)
        cv_early_and_late_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    cv_rst_prev_q <= rst_n;
    if (rst_n) cv_state_q <= fm_state_q;
  end

  always @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      cv_sf_lock_prev_q <= 1'b0;
      cv_in_frame_q     <= 1'b0;
      cv_last_index_q   <= 10'd0;
      cv_fill_q         <= 5'd0;
    end else begin
      if (restart) cv_fill_q <= 5'd0;
      else if (fm_event && cv_fill_q != 5'd31) cv_fill_q <= cv_fill_q + 5'd1;
      cv_sf_lock_prev_q <= sf_lock_q;
      if (restart || fm_state_q == SEARCH) cv_in_frame_q <= 1'b0;
      if (out_valid) begin
        cv_in_frame_q   <= 1'b1;
        cv_last_index_q <= out_word_index;
      end
    end
  end

  // Cover point: every transition of the state diagram.
  cp_search_to_check :
  cover property (@(posedge clk) fm_event && fm_state_q == SEARCH && fm_state_d == CHECK);
  cp_check_hit_continue :
  cover property (@(posedge clk) cv_on_time && fm_state_q == CHECK && fm_hit &&
      fm_hits_q + 3'd1 < fm_check_frames_q);
  cp_check_to_lock :
  cover property (@(posedge clk) cv_lock_entry);
  cp_check_to_search :
  cover property (@(posedge clk) fm_event && fm_state_q == CHECK && fm_state_d == SEARCH);
  cp_lock_hit :
  cover property (@(posedge clk) cv_on_time && fm_state_q == LOCK && fm_hit);
  cp_lock_to_flywheel :
  cover property (@(posedge clk) fm_event && fm_state_q == LOCK && fm_state_d == FLYWHEEL);
  cp_flywheel_hold :
  cover property (@(posedge clk) cv_on_time && fm_state_q == FLYWHEEL && !fm_hit &&
      fm_misses_q < fm_flywheel_q);
  cp_flywheel_to_lock :
  cover property (@(posedge clk) fm_event && fm_state_q == FLYWHEEL && fm_state_d == LOCK);
  cp_flywheel_to_search :
  cover property (@(posedge clk) fm_event && fm_state_q == FLYWHEEL && fm_state_d == SEARCH);

  // Cover point: each tolerance t and t + 1 in each state.
  cp_tolerance_search :
  cover property (@(posedge clk) &cv_tol_search_q);
  cp_tolerance_check :
  cover property (@(posedge clk) &cv_tol_check_q);
  cp_tolerance_lock :
  cover property (@(posedge clk) &cv_tol_lock_q);

  // Cover point: C = 1 and 7; W = 1 and 15.
  cp_lock_c1 :
  cover property (@(posedge clk) cv_lock_entry && fm_check_frames_q == 3'd1);
  cp_lock_c7 :
  cover property (@(posedge clk) cv_lock_entry && fm_check_frames_q == 3'd7);
  cp_flywheel_w1_exhausted :
  cover property (@(posedge clk) fm_event && fm_state_q == FLYWHEEL && fm_state_d == SEARCH &&
      fm_flywheel_q == 4'd1);
  cp_flywheel_w15_exhausted :
  cover property (@(posedge clk) fm_event && fm_state_q == FLYWHEEL && fm_state_d == SEARCH &&
      fm_flywheel_q == 4'd15);

  // Cover point: S = 1, 2, 3, 4; N = S + 1 and 1,024.
  cp_lock_s1 :
  cover property (@(posedge clk) cv_lock_entry && fm_sync_len_m1_q == 2'd0);
  cp_lock_s2 :
  cover property (@(posedge clk) cv_lock_entry && fm_sync_len_m1_q == 2'd1);
  cp_lock_s3 :
  cover property (@(posedge clk) cv_lock_entry && fm_sync_len_m1_q == 2'd2);
  cp_lock_s4 :
  cover property (@(posedge clk) cv_lock_entry && fm_sync_len_m1_q == 2'd3);
  cp_lock_n_shortest :
  cover property (@(posedge clk) cv_lock_entry &&
      fm_frame_last_q == {8'd0, fm_sync_len_m1_q} + 10'd1);
  cp_lock_n_1024 :
  cover property (@(posedge clk) cv_lock_entry && fm_frame_last_q == 10'd1023);

  // Cover point: alternate taken on a check miss; search hit at the predicted bit after a miss.
  cp_alternate_taken :
  cover property (@(posedge clk) cv_on_time && fm_state_q == CHECK && !fm_hit && fm_alt_valid_q);
  cp_search_hit_at_predicted :
  cover property (@(posedge clk) cv_on_time && fm_state_q == CHECK && !fm_hit &&
      !fm_alt_valid_q && fm_srch_hit);

  // Cover point: early slip; late slip; early and late both hitting.
  cp_slip_early :
  cover property (@(posedge clk) cv_early_slip);
  cp_slip_late :
  cover property (@(posedge clk) cv_late_slip);
  cp_slip_early_and_late :
  cover property (@(posedge clk) cv_early_and_late_q);

  // Cover point: inverted polarity found by auto.
  cp_auto_inverted_lock :
  cover property (@(posedge clk) cv_lock_entry && fm_pol_auto_q && fm_pol_q);

  // Cover point: each line code (codes 3, 4, 5 and 7 read as NRZ-L); RNRZ-L also inverted.
  cp_lock_nrzl :
  cover property (@(posedge clk) cv_lock_entry && bi_code_q == 3'd0);
  cp_lock_nrzm :
  cover property (@(posedge clk) cv_lock_entry && bi_code_q == 3'd1);
  cp_lock_nrzs :
  cover property (@(posedge clk) cv_lock_entry && bi_code_q == 3'd2);
  cp_lock_code3 :
  cover property (@(posedge clk) cv_lock_entry && bi_code_q == 3'd3);
  cp_lock_code4 :
  cover property (@(posedge clk) cv_lock_entry && bi_code_q == 3'd4);
  cp_lock_code5 :
  cover property (@(posedge clk) cv_lock_entry && bi_code_q == 3'd5);
  cp_lock_rnrzl :
  cover property (@(posedge clk) cv_lock_entry && bi_code_q == 3'd6);
  cp_lock_rnrzl_inverted :
  cover property (@(posedge clk) cv_lock_entry && bi_code_q == 3'd6 && fm_pol_auto_q && fm_pol_q);
  cp_lock_code7 :
  cover property (@(posedge clk) cv_lock_entry && bi_code_q == 3'd7);

  // Cover point: subframe lock and loss by ID; ID in word 0 and in the last word; M = 1, 256.
  cp_sf_id_lock :
  cover property (@(posedge clk) rs_rst_n && sf_id_mode_q && sf_lock_q && !cv_sf_lock_prev_q);
  cp_sf_id_loss :
  cover property (@(posedge clk) rs_rst_n && sf_id_mode_q && !sf_lock_q && cv_sf_lock_prev_q &&
      fm_state_q != SEARCH);
  cp_sf_id_word0_lock :
  cover property (@(posedge clk) rs_rst_n && sf_id_mode_q && sf_lock_q && !cv_sf_lock_prev_q &&
      sf_id_pos_q == 10'd0);
  cp_sf_id_last_word_lock :
  cover property (@(posedge clk) rs_rst_n && sf_id_mode_q && sf_lock_q && !cv_sf_lock_prev_q &&
      sf_id_pos_q == fm_frame_last_q);
  cp_sf_id_m1_lock :
  cover property (@(posedge clk) rs_rst_n && sf_id_mode_q && sf_lock_q && !cv_sf_lock_prev_q &&
      sf_id_max_q == 8'd0);
  cp_sf_id_m256_lock :
  cover property (@(posedge clk) rs_rst_n && sf_id_mode_q && sf_lock_q && !cv_sf_lock_prev_q &&
      sf_id_max_q == 8'd255);

  // Cover point: subframe lock and loss by marks.
  cp_sf_mark_lock :
  cover property (@(posedge clk) rs_rst_n && sf_comp_mode_q && sf_lock_q && !cv_sf_lock_prev_q);
  cp_sf_mark_loss :
  cover property (@(posedge clk) rs_rst_n && sf_comp_mode_q && !sf_lock_q && cv_sf_lock_prev_q &&
      fm_state_q != SEARCH);

  // Cover point: restart in each state; restart mid-delivery.
  cp_restart_search :
  cover property (@(posedge clk) rs_rst_n && restart && fm_state_q == SEARCH);
  cp_restart_check :
  cover property (@(posedge clk) rs_rst_n && restart && fm_state_q == CHECK);
  cp_restart_lock :
  cover property (@(posedge clk) rs_rst_n && restart && fm_state_q == LOCK);
  cp_restart_flywheel :
  cover property (@(posedge clk) rs_rst_n && restart && fm_state_q == FLYWHEEL);
  cp_restart_mid_delivery :
  cover property (@(posedge clk) rs_rst_n && restart && cv_mid_delivery);

  // Cover point: search test refused for a window not yet full (counts within t_s), and the
  // first hit at the event that fills it.
  cp_window_refused :
  cover property (@(posedge clk) cv_search_plain && cv_fill_q < cv_fill_last &&
      co_err_norm <= {3'd0, fm_search_tol_q});
  cp_window_first_hit :
  cover property (@(posedge clk) fm_event && fm_state_q == SEARCH && fm_state_d == CHECK &&
      cv_fill_q == cv_fill_last);

  // Cover point: reset in each state (the state in the clock before rst_n fell).
  cp_reset_search :
  cover property (@(posedge clk) !rst_n && cv_rst_prev_q && cv_state_q == SEARCH);
  cp_reset_check :
  cover property (@(posedge clk) !rst_n && cv_rst_prev_q && cv_state_q == CHECK);
  cp_reset_lock :
  cover property (@(posedge clk) !rst_n && cv_rst_prev_q && cv_state_q == LOCK);
  cp_reset_flywheel :
  cover property (@(posedge clk) !rst_n && cv_rst_prev_q && cv_state_q == FLYWHEEL);

  // Cover point: each field clamped, at a sampling edge.
  cp_clamp_sync_len_low :
  cover property (@(posedge clk) rs_rst_n && fm_cfg_load && cfg_sync_len == 3'd0);
  cp_clamp_sync_len_high :
  cover property (@(posedge clk) rs_rst_n && fm_cfg_load && cfg_sync_len > 3'd4);
  cp_clamp_frame_len_low :
  cover property (@(posedge clk) rs_rst_n && fm_cfg_load &&
      cfg_frame_len < {8'd0, cfg_sync_len} + 11'd1);
  cp_clamp_frame_len_high :
  cover property (@(posedge clk) rs_rst_n && fm_cfg_load && cfg_frame_len > 11'd1024);
  cp_clamp_check_frames :
  cover property (@(posedge clk) rs_rst_n && fm_cfg_load && cfg_check_frames == 3'd0);
  cp_clamp_flywheel_frames :
  cover property (@(posedge clk) rs_rst_n && fm_cfg_load && cfg_flywheel_frames == 4'd0);
  cp_clamp_sf_check_frames :
  cover property (@(posedge clk) rs_rst_n && fm_cfg_load && cfg_sf_check_frames == 3'd0);
  cp_clamp_subframe_len_low :
  cover property (@(posedge clk) rs_rst_n && fm_cfg_load && cfg_subframe_len == 9'd0);
  cp_clamp_subframe_len_high :
  cover property (@(posedge clk) rs_rst_n && fm_cfg_load && cfg_subframe_len > 9'd256);

  // Cover point: each status counter saturated (two of three).
  cp_frames_locked_saturated :
  cover property (@(posedge clk) rs_rst_n && stat_frames_locked == COUNT_MAX);
  cp_slips_saturated :
  cover property (@(posedge clk) rs_rst_n && stat_slips == COUNT_MAX);

endmodule
