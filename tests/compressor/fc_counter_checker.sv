// fc_counter_checker.sv: bound checker for fc_state_counter, written from the
// specification's state sequences; it sees only the unit's ports and keeps its
// own copy of the mode latched at load.
module fc_counter_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       en_cnt_load,
    input logic [1:0] en_cnt_mode,
    input logic       en_cnt_step,
    input logic [4:0] sc_state,
    input logic       sc_terminal,
    input logic       sc_last_step
);
  `include "fc_defs.vh"

  // A reset pulse that falls and rises between two clock edges is not seen at
  // either edge; these flops stretch it so that an attempt spanning the pulse
  // is disabled as the reset requires.
  logic cc_rst_hit_q;
  logic cc_rst_hit2_q;
  logic cc_off;

  // seq_next: the State sequences tables, shared with the formal harness.
  `include "fc_state_sequences.svh"

  function automatic integer max_steps(input logic [1:0] mode);
    case (mode)
      FC_MODE_14TO8: max_steps = FC_MAX_STEPS_14;
      FC_MODE_16TO8: max_steps = FC_MAX_STEPS_16;
      FC_MODE_12TO8: max_steps = FC_MAX_STEPS_12;
      default:       max_steps = 0;
    endcase
  endfunction

  logic [ 1:0] cc_mode_q;
  logic [ 4:0] cc_steps_q;
  logic [31:0] cc_steps_wide;
  // Declared with a value so that the first clock edge of a run that starts
  // in reset is not checked against flops the reset has not reached yet.
  logic        cc_rst_prev_q = 1'b0;
  logic [ 5:0] cc_seq;
  logic        cc_in_seq;
  logic [ 4:0] cc_next;
  logic [ 4:0] cc_preset;
  logic [ 4:0] cc_term_state;
  logic [ 4:0] cc_prelast_state;
  logic        cc_terminal;
  logic        cc_step_only;

  assign cc_seq           = seq_next(cc_mode_q, sc_state);
  assign cc_in_seq        = cc_seq[5];
  assign cc_next          = cc_seq[4:0];
  assign cc_preset        = (en_cnt_mode == FC_MODE_14TO8) ? FC_PRESET_14 : FC_PRESET_WIDE;
  assign cc_term_state    = (cc_mode_q == FC_MODE_12TO8) ? FC_TERM_12 : FC_TERM_WIDE;
  assign cc_prelast_state = (cc_mode_q == FC_MODE_12TO8) ? 5'b10001 : 5'b00001;
  assign cc_terminal      = (sc_state == cc_term_state);
  assign cc_step_only     = en_cnt_step && !en_cnt_load;
  assign cc_steps_wide    = {27'd0, cc_steps_q};

  // Mode latched at load, 14->8 out of reset, as the unit does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_mode_q  <= FC_MODE_14TO8;
      cc_steps_q <= 5'd0;
    end else if (en_cnt_load) begin
      cc_mode_q  <= en_cnt_mode;
      cc_steps_q <= 5'd0;
    end else if (en_cnt_step && !cc_terminal && (cc_steps_q != 5'd31)) begin
      cc_steps_q <= cc_steps_q + 5'd1;
    end
  end

  always @(posedge clk) begin
    cc_rst_prev_q <= !rst_n;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_rst_hit_q  <= 1'b1;
      cc_rst_hit2_q <= 1'b1;
    end else begin
      cc_rst_hit_q  <= 1'b0;
      cc_rst_hit2_q <= cc_rst_hit_q;
    end
  end

  assign cc_off = !rst_n || cc_rst_hit_q || cc_rst_hit2_q;

  a_load_mode :
  assert property (@(posedge clk) disable iff (cc_off) en_cnt_load |-> en_cnt_mode != FC_MODE_RSVD)
  else $error("fc_counter_checker: a_load_mode: load with the reserved mode code");

  a_preset :
  assert property (@(posedge clk) disable iff (cc_off) en_cnt_load |=> sc_state == $past(cc_preset))
  else $error("fc_counter_checker: a_preset: state after load is not the mode's preset");

  a_in_sequence :
  assert property (@(posedge clk) disable iff (cc_off) cc_in_seq)
  else
    $error(
        "fc_counter_checker: a_in_sequence: state %b is not in mode %0d's sequence",
        sc_state,
        cc_mode_q
    );

  a_step_next :
  assert property (@(posedge clk) disable iff (cc_off) cc_step_only && cc_in_seq |=> sc_state ==
      $past(
      cc_next
  ))
  else $error("fc_counter_checker: a_step_next: step left the mode's sequence");

  a_hold :
  assert property (@(posedge clk) disable iff (cc_off) !en_cnt_load && !en_cnt_step |=> $stable(
      sc_state
  ))
  else $error("fc_counter_checker: a_hold: state changed without load or step");

  a_terminal_hold :
  assert property (@(posedge clk) disable iff (cc_off) cc_step_only && cc_terminal |=> $stable(
      sc_state
  ))
  else $error("fc_counter_checker: a_terminal_hold: step in the terminal state left it");

  a_step_count :
  assert property (@(posedge clk) disable iff (cc_off) cc_step_only && !cc_terminal |->
      cc_steps_wide < max_steps(
      cc_mode_q
  ))
  else $error("fc_counter_checker: a_step_count: more steps in a word than the mode's maximum");

  a_terminal_flag :
  assert property (@(posedge clk) disable iff (cc_off) sc_terminal == cc_terminal)
  else $error("fc_counter_checker: a_terminal_flag: sc_terminal disagrees with the state");

  // sc_last_step depends on the state alone: high exactly in the state before
  // the terminal one, whatever the step and load inputs do.
  a_last_step_state :
  assert property (@(posedge clk) disable iff (cc_off) sc_last_step |-> sc_state ==
      cc_prelast_state)
  else $error("fc_counter_checker: a_last_step_state: sc_last_step outside the last-step state");

  a_last_step_flag :
  assert property (@(posedge clk) disable iff (cc_off) sc_state == cc_prelast_state |->
      sc_last_step)
  else $error("fc_counter_checker: a_last_step_flag: last step without sc_last_step");

  a_reset_state :
  assert property (@(posedge clk) !rst_n && cc_rst_prev_q |-> sc_state == FC_TERM_WIDE)
  else $error("fc_counter_checker: a_reset_state: state in reset is not 00000");

  // A two-state simulator never sees X; the check stands for four-state tools.
  a_known :
  assert property (@(posedge clk) disable iff (cc_off) !$isunknown(
      {sc_state, sc_terminal, sc_last_step}
  ))
  else $error("fc_counter_checker: a_known: X on a counter output");

endmodule
