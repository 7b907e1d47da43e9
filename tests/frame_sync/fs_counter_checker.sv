// fs_counter_checker.sv: bound checker of the status counters of fs_frame_fsm, written from the
// specification ("Status counters", "Checkers"): never down, at most one step a clock, held at
// 65,535, changed only with their event. Verilator builds only.

// verilator coverage_off
module fs_counter_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] fm_state,
    input logic        fm_dec,
    input logic        fm_found,
    input logic [15:0] stat_frames_locked,
    input logic [15:0] stat_lock_losses,
    input logic [15:0] stat_slips
);
  localparam logic [1:0] SEARCH = 2'd0;
  localparam logic [1:0] LOCK = 2'd2;
  localparam logic [1:0] FLYWHEEL = 2'd3;
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;

  a_locked_step :
  assert property (@(posedge clk) disable iff (!rst_n) stat_frames_locked == $past(
      stat_frames_locked
  ) || stat_frames_locked == $past(
      stat_frames_locked
  ) + 16'd1);
  a_losses_step :
  assert property (@(posedge clk) disable iff (!rst_n) stat_lock_losses == $past(
      stat_lock_losses
  ) || stat_lock_losses == $past(
      stat_lock_losses
  ) + 16'd1);
  a_slips_step :
  assert property (@(posedge clk) disable iff (!rst_n) stat_slips == $past(
      stat_slips
  ) || stat_slips == $past(
      stat_slips
  ) + 16'd1);

  a_locked_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      stat_frames_locked
  ) == COUNT_MAX |-> stat_frames_locked == COUNT_MAX);
  a_losses_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      stat_lock_losses
  ) == COUNT_MAX |-> stat_lock_losses == COUNT_MAX);
  a_slips_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      stat_slips
  ) == COUNT_MAX |-> stat_slips == COUNT_MAX);

  a_locked_event :
  assert property (@(posedge clk) disable iff (!rst_n) stat_frames_locked != $past(
      stat_frames_locked
  ) |-> fm_dec && fm_found);
  a_losses_event :
  assert property (@(posedge clk) disable iff (!rst_n) stat_lock_losses != $past(
      stat_lock_losses
  ) |-> fm_state == SEARCH && $past(
      fm_state
  ) == FLYWHEEL);
  a_slips_event :
  assert property (@(posedge clk) disable iff (!rst_n) stat_slips != $past(
      stat_slips
  ) |-> fm_dec && fm_found && fm_state == LOCK && $past(
      fm_state
  ) == LOCK);

endmodule
