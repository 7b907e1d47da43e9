// fc_formal_counter_any.sv: formal harness for fc_state_counter from any state and mode.
// No reset: every flop starts free, as after an upset. The latched mode comes out
// on sc_mode_q, a port that the .sby script adds with expose; the RTL is unchanged.
module fc_formal_counter_any (
    input wire       clk,
    input wire       en_cnt_load,
    input wire [1:0] en_cnt_mode,
    input wire       en_cnt_step
);
  `include "fc_defs.vh"

  // The specification's bound: every state of every mode reaches a terminal state within 19 steps.
  localparam [4:0] FV_ANY_STEPS = 5'd19;

  wire [4:0] sc_state;
  wire       sc_terminal;
  wire       sc_last_step;
  wire [1:0] sc_mode_q;

  fc_state_counter u_state_counter (
      .clk         (clk),
      .rst_n       (1'b1),
      .en_cnt_load (en_cnt_load),
      .en_cnt_mode (en_cnt_mode),
      .en_cnt_step (en_cnt_step),
      .sc_state    (sc_state),
      .sc_terminal (sc_terminal),
      .sc_last_step(sc_last_step),
      .sc_mode_q   (sc_mode_q)
  );

  // Steps since the start or the last load, saturating; a formal-only start value.
  reg  [4:0] fv_steps_q = 5'd0;
  reg        fv_up_q = 1'b0;
  wire       fv_mode_12;
  wire [4:0] fv_term_state;

  assign fv_mode_12    = sc_mode_q == FC_MODE_12TO8;
  assign fv_term_state = fv_mode_12 ? FC_TERM_12 : FC_TERM_WIDE;

  always @* if (en_cnt_load) assume (en_cnt_mode != FC_MODE_RSVD);

  always @(posedge clk) begin
    fv_up_q <= 1'b1;
    if (en_cnt_load) fv_steps_q <= 5'd0;
    else if (en_cnt_step && (fv_steps_q != 5'd31)) fv_steps_q <= fv_steps_q + 5'd1;
  end

  always @(posedge clk) begin
    // Terminal: the mode's terminal state, or in 12->8 any state with Q4 = 0.
    // The bound of 19 is met: a state 18 steps from the start is not yet terminal.
    c_long_path : cover ((fv_steps_q == FV_ANY_STEPS - 5'd1) && !sc_terminal);
    c_q4_rule : cover (fv_mode_12 && !sc_state[4] && sc_state != FC_TERM_WIDE);
    a_terminal_rule :
    assert (sc_terminal == ((sc_state == fv_term_state) || (fv_mode_12 && !sc_state[4])));
    a_any_reaches_terminal : assert ((fv_steps_q < FV_ANY_STEPS) || sc_terminal);
    if (fv_up_q) begin
      a_any_terminal_hold :
      assert (!$past(en_cnt_step && !en_cnt_load && sc_terminal) || (sc_state == $past(sc_state)));
    end
  end

endmodule
