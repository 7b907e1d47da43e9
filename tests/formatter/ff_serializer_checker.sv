// ff_serializer_checker.sv: bound checker of ff_serializer, written from the specification's
// microarchitecture: no word-register underrun inside a frame, no load into a full word
// register, the frame period and code changed only with a frame's first word, phase below P.
// Compiled in Verilator builds only.
module ff_serializer_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        sq_word_load,
    input logic        sr_take,
    input logic        sr_run_q,
    input logic        sr_word_full_q,
    input logic        sr_word_first_q,
    input logic [15:0] sr_phase_q,
    input logic [15:0] sr_period_m_q,
    input logic [ 2:0] sr_code_q,
    input logic        sq_run_q
);

  // Low at the first edge only: declared with a value, so that flops which the reset has not
  // reached yet (random initial state) are not checked there.
  logic ss_armed_q = 1'b0;
  logic ss_off;

  always @(posedge clk) ss_armed_q <= 1'b1;
  assign ss_off = !rst_n || !ss_armed_q;

  a_phase_below_p :
  assert property (@(posedge clk) disable iff (ss_off) sr_run_q |-> sr_phase_q <= sr_period_m_q)
  else $error("ff_serializer_checker: a_phase_below_p: phase counter at or above P");

  // The word register is loaded one take after it was emptied, never over a held word.
  a_no_load_full :
  assert property (@(posedge clk) disable iff (ss_off) sq_word_load |-> !sr_word_full_q || sr_take)
  else $error("ff_serializer_checker: a_no_load_full: load into a full word register");

  a_one_load :
  assert property (@(posedge clk) disable iff (ss_off) sq_word_load |=> !sq_word_load)
  else $error("ff_serializer_checker: a_one_load: word loads in two clocks in a row");

  // Stopping with the word register empty happens only where the sequencer has ended the frame
  // sequence (enable low at the commit edge): anything else is an underrun.
  a_no_underrun :
  assert property (@(posedge clk) disable iff (ss_off) $fell(sr_run_q) |-> !$past(sq_run_q))
  else $error("ff_serializer_checker: a_no_underrun: word register empty at a word end in a frame");

  a_settings_at_first :
  assert property (@(posedge clk) disable iff (ss_off) !(sr_take && sr_word_first_q) |=> $stable(
      {sr_period_m_q, sr_code_q}
  ))
  else $error("ff_serializer_checker: a_settings_at_first: period or code changed mid-frame");

endmodule
