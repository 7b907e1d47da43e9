// fs_subframe_checker.sv: bound checker of fs_subframe, written from the specification
// ("Subframe sync", "Checkers"): index below M, no lock in SEARCH or with the mode off, lock
// rising only at an ID word (ID mode) or a sync decision (complemented-sync mode). Verilator only.

// verilator coverage_off
module fs_subframe_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       fm_cfg_load,
    input logic [1:0] fm_state,
    input logic       fm_dec,
    input logic       out_valid,
    input logic [9:0] out_word_index,
    input logic       sf_id_mode_q,
    input logic       sf_comp_mode_q,
    input logic [9:0] sf_id_pos_q,
    input logic [7:0] sf_id_max_q,
    input logic [7:0] sf_index_q,
    input logic       sf_lock_q
);
  localparam logic [1:0] SEARCH = 2'd0;

  // A sample loads a new M at once; the index is cleared in the clock after (SEARCH).
  a_index_below_m :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      fm_cfg_load
  ) |-> sf_index_q <= sf_id_max_q);

  a_no_lock_in_search :
  assert property (@(posedge clk) disable iff (!rst_n) $past(fm_state) == SEARCH |-> !sf_lock_q);

  a_no_lock_mode_off :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      !sf_id_mode_q && !sf_comp_mode_q
  ) |-> !sf_lock_q);

  a_lock_rise_cause :
  assert property (@(posedge clk) disable iff (!rst_n) sf_lock_q && !$past(
      sf_lock_q
  ) |-> $past(
      sf_id_mode_q && out_valid && out_word_index == sf_id_pos_q
  ) || $past(
      sf_comp_mode_q && fm_dec
  ));

endmodule
