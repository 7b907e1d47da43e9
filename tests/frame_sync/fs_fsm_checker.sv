// fs_fsm_checker.sv: bound checker of fs_frame_fsm, written from the specification ("The frame
// state machine", "Configuration", "Checkers"): state changes only at an event or a restart and
// only along the diagram, no search hit before the window is full, hit and miss counts, frame
// position, the late decision, the sampled settings. Verilator builds only.

// verilator coverage_off
module fs_fsm_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       restart,
    input logic       co_valid,
    input logic       fm_cfg_load,
    input logic [1:0] fm_state_q,
    input logic [2:0] fm_hits_q,
    input logic [3:0] fm_misses_q,
    input logic [9:0] fm_word_q,
    input logic [9:0] fm_frame_last_q,
    input logic       fm_late_wait_q,
    input logic       fm_slip_q,
    input logic [2:0] fm_check_frames_q,
    input logic [3:0] fm_flywheel_q,
    input logic [1:0] fm_sync_len_m1_q,
    input logic [2:0] fm_search_tol_q,
    input logic [2:0] fm_check_tol_q,
    input logic [2:0] fm_lock_tol_q,
    input logic       fm_pol_auto_q,
    input logic       fm_pol_fixed_q,
    input logic       fm_comp_mode_q
);
  localparam logic [1:0] SEARCH = 2'd0;
  localparam logic [1:0] CHECK = 2'd1;
  localparam logic [1:0] LOCK = 2'd2;
  localparam logic [1:0] FLYWHEEL = 2'd3;

  logic [31:0] kc_settings;
  // High once a sampling edge has loaded the settings after reset.
  logic        kc_sampled_q;
  // Events processed since reset or restart, saturating at 31 ("Window fill").
  logic [ 4:0] kc_fill_q;

  assign kc_settings = {
    fm_frame_last_q,
    fm_slip_q,
    fm_check_frames_q,
    fm_flywheel_q,
    fm_sync_len_m1_q,
    fm_search_tol_q,
    fm_check_tol_q,
    fm_lock_tol_q,
    fm_pol_auto_q,
    fm_pol_fixed_q,
    fm_comp_mode_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) kc_sampled_q <= 1'b0;
    else if (fm_cfg_load) kc_sampled_q <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) kc_fill_q <= 5'd0;
    else if (restart) kc_fill_q <= 5'd0;
    else if (co_valid && kc_fill_q != 5'd31) kc_fill_q <= kc_fill_q + 5'd1;
  end

  a_state_only_at_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !co_valid && !restart |=> fm_state_q == $past(
      fm_state_q
  ));

  a_diagram_transition :
  assert property (@(posedge clk) disable iff (!rst_n) fm_state_q != $past(
      fm_state_q
  ) |-> ($past(
      restart
  ) && fm_state_q == SEARCH) || ($past(
      fm_state_q
  ) == SEARCH && fm_state_q == CHECK) || ($past(
      fm_state_q
  ) == CHECK && (fm_state_q == LOCK || fm_state_q == SEARCH)) || ($past(
      fm_state_q
  ) == LOCK && fm_state_q == FLYWHEEL) || ($past(
      fm_state_q
  ) == FLYWHEEL && (fm_state_q == LOCK || fm_state_q == SEARCH)));

  // SEARCH to CHECK only at the event of the 8 x S-th bit since reset or restart, or later.
  a_search_needs_full_window :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      fm_state_q
  ) == SEARCH && fm_state_q == CHECK |-> $past(
      kc_fill_q
  ) >= {$past(
      fm_sync_len_m1_q
  ), 3'b111});

  a_restart_search :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> fm_state_q == SEARCH);

  a_hits_below_c :
  assert property (@(posedge clk) disable iff (!rst_n)
      kc_sampled_q && fm_state_q == CHECK |-> fm_hits_q < fm_check_frames_q);

  a_misses_in_flywheel :
  assert property (@(posedge clk) disable iff (!rst_n)
      kc_sampled_q && fm_state_q == FLYWHEEL |-> fm_misses_q >= 4'd1 &&
      fm_misses_q <= fm_flywheel_q);

  a_position_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      kc_sampled_q && fm_state_q != SEARCH |-> fm_word_q <= fm_frame_last_q);

  a_late_only_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      fm_late_wait_q |-> fm_state_q == LOCK && fm_slip_q);

  a_settings_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      kc_sampled_q && !fm_cfg_load |=> kc_settings == $past(
      kc_settings
  ));

  a_settings_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      kc_sampled_q |-> fm_check_frames_q != 3'd0 && fm_flywheel_q != 4'd0 &&
      fm_frame_last_q >= {8'd0, fm_sync_len_m1_q} + 10'd1 && !(fm_pol_auto_q && fm_pol_fixed_q));

endmodule
