// ff_sequencer_checker.sv: bound checker of ff_sequencer, written from the specification: the
// slot index below the frame length, committed settings within their legal ranges and
// unchanged between commits, one word load for each take. Verilator builds only.
module ff_sequencer_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        sq_commit,
    input logic        sq_stop,
    input logic        sq_run_q,
    input logic [ 9:0] sq_idx_q,
    input logic [ 2:0] sq_sync_len_q,
    input logic [ 9:0] sq_last_idx_q,
    input logic [15:0] sq_period_m_q,
    input logic [ 1:0] sq_code_q,
    input logic        sq_word_load,
    input logic        sr_take
);
  `include "ff_defs.vh"

  // Low at the first edge only: declared with a value, so that flops which the reset has not
  // reached yet (random initial state) are not checked there.
  logic qc_armed_q = 1'b0;
  logic qc_off;

  always @(posedge clk) qc_armed_q <= 1'b1;
  assign qc_off = !rst_n || !qc_armed_q;


  // Committed once since reset: the data flops hold a frame's settings from then on.
  logic qc_committed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) qc_committed_q <= 1'b0;
    else if (sq_commit) qc_committed_q <= 1'b1;
  end

  a_index_in_frame :
  assert property (@(posedge clk) disable iff (qc_off) sq_run_q |-> sq_idx_q <= sq_last_idx_q)
  else $error("ff_sequencer_checker: a_index_in_frame: slot index at or above the frame length");

  a_settings_legal :
  assert property (@(posedge clk) disable iff (qc_off) qc_committed_q |-> sq_sync_len_q >= 3'd2 &&
      sq_sync_len_q <= 3'd4 && {1'b0, sq_last_idx_q} >= {8'd0, sq_sync_len_q} + 11'd1 &&
      sq_period_m_q != 16'd0 && (sq_code_q != FF_CODE_BIPHL || sq_period_m_q[0]))
  else $error("ff_sequencer_checker: a_settings_legal: committed setting out of its legal range");

  a_settings_held :
  assert property (@(posedge clk) disable iff (qc_off) qc_committed_q && !sq_commit |=> $stable(
      {sq_sync_len_q, sq_last_idx_q, sq_period_m_q, sq_code_q}
  ))
  else $error("ff_sequencer_checker: a_settings_held: committed settings changed between commits");

  a_load_after_take :
  assert property (@(posedge clk) disable iff (qc_off) sr_take && !sq_stop |=> sq_word_load)
  else $error("ff_sequencer_checker: a_load_after_take: no word load after a take");

  a_load_has_cause :
  assert property (@(posedge clk) disable iff (qc_off) sq_word_load |-> $past(sr_take || sq_commit))
  else $error("ff_sequencer_checker: a_load_has_cause: word load without a take or commit");

endmodule
