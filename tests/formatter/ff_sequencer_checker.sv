// ff_sequencer_checker.sv: bound checker of ff_sequencer, written from the specification: the
// slot index below the frame length, the ID below its frame's subframe length, committed
// settings within their legal ranges and unchanged between commits, one word load for each
// take. Verilator builds only.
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
    input logic [ 2:0] sq_code_q,
    input logic        sq_word_load,
    input logic        sr_take,
    input logic [ 8:0] cfg_subframe_len,
    input logic        frame_start,
    input logic [ 7:0] frame_id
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

  // Subframe length of the frame committed last and of the frame on frame_id, clamped as the
  // specification's table (0 -> 1, above 256 -> 256).
  logic [8:0] qc_sub_c;
  logic [8:0] qc_sub_next_q;
  logic [8:0] qc_sub_now_q;
  logic       qc_started_q;

  assign qc_sub_c = (cfg_subframe_len == 9'd0) ? 9'd1 :
      (cfg_subframe_len > 9'd256) ? 9'd256 : cfg_subframe_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qc_started_q <= 1'b0;
    end else if (frame_start) begin
      qc_started_q <= 1'b1;
      qc_sub_now_q <= qc_sub_next_q;
    end
  end

  always @(posedge clk) if (sq_commit) qc_sub_next_q <= qc_sub_c;

  a_id_below_sub :
  assert property (@(posedge clk) disable iff (qc_off) qc_started_q || frame_start |->
      {1'b0, frame_id} < (frame_start ? qc_sub_next_q : qc_sub_now_q))
  else $error("ff_sequencer_checker: a_id_below_sub: frame_id not below the subframe length");

  a_index_in_frame :
  assert property (@(posedge clk) disable iff (qc_off) sq_run_q |-> sq_idx_q <= sq_last_idx_q)
  else $error("ff_sequencer_checker: a_index_in_frame: slot index at or above the frame length");

  a_settings_legal :
  assert property (@(posedge clk) disable iff (qc_off) qc_committed_q |-> sq_sync_len_q >= 3'd2 &&
      sq_sync_len_q <= 3'd4 && {1'b0, sq_last_idx_q} >= {8'd0, sq_sync_len_q} + 11'd1 &&
      sq_period_m_q != 16'd0 && sq_code_q != FF_CODE_RESERVED &&
      (!(sq_code_q == FF_CODE_BIPHL || sq_code_q == FF_CODE_BIPHM || sq_code_q == FF_CODE_BIPHS) ||
       sq_period_m_q[0]))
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
