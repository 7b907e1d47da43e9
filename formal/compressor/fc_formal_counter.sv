// fc_formal_counter.sv: formal harness for fc_state_counter from reset, free inputs.
// Each mode's sequence comes from the specification's State sequences tables
// (fc_state_sequences.svh); the harness keeps its own copy of the mode latched at load.
module fc_formal_counter (
    input wire       clk,
    input wire       rst_n,
    input wire       en_cnt_load,
    input wire [1:0] en_cnt_mode,
    input wire       en_cnt_step
);
  `include "fc_defs.vh"

  wire [4:0] sc_state;
  wire       sc_terminal;
  wire       sc_last_step;

  fc_state_counter u_state_counter (
      .clk         (clk),
      .rst_n       (rst_n),
      .en_cnt_load (en_cnt_load),
      .en_cnt_mode (en_cnt_mode),
      .en_cnt_step (en_cnt_step),
      .sc_state    (sc_state),
      .sc_terminal (sc_terminal),
      .sc_last_step(sc_last_step)
  );

  // seq_next: the State sequences tables, shared with the bound checker.
  `include "fc_state_sequences.svh"

  function [4:0] max_steps(input [1:0] mode);
    case (mode)
      FC_MODE_14TO8: max_steps = FC_MAX_STEPS_14;
      FC_MODE_16TO8: max_steps = FC_MAX_STEPS_16;
      default:       max_steps = FC_MAX_STEPS_12;
    endcase
  endfunction

  reg  [1:0] fv_mode_q;
  reg  [4:0] fv_steps_q;
  wire [5:0] fv_seq;
  wire [4:0] fv_preset;
  wire [4:0] fv_term_state;
  wire [4:0] fv_prelast_state;
  wire       fv_step_only;
  reg        fv_up_q;

  assign fv_seq           = seq_next(fv_mode_q, sc_state);
  assign fv_preset        = (en_cnt_mode == FC_MODE_14TO8) ? FC_PRESET_14 : FC_PRESET_WIDE;
  assign fv_term_state    = (fv_mode_q == FC_MODE_12TO8) ? FC_TERM_12 : FC_TERM_WIDE;
  assign fv_prelast_state = (fv_mode_q == FC_MODE_12TO8) ? 5'b10001 : 5'b00001;
  assign fv_step_only     = en_cnt_step && !en_cnt_load;

  // Start in reset; the engine loads only with a mode that job control accepted.
  initial assume (!rst_n);
  always @* if (en_cnt_load) assume (en_cnt_mode != FC_MODE_RSVD);

  // Mode latched at load, 14->8 out of reset as the specification gives;
  // steps since the load, saturating.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_mode_q  <= FC_MODE_14TO8;
      fv_steps_q <= 5'd0;
      fv_up_q    <= 1'b0;
    end else begin
      fv_up_q <= 1'b1;
      if (en_cnt_load) begin
        fv_mode_q  <= en_cnt_mode;
        fv_steps_q <= 5'd0;
      end else if (en_cnt_step && (fv_steps_q != 5'd31)) begin
        fv_steps_q <= fv_steps_q + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    // Each mode's longest sequence is reached, so a_max_steps is not met by default.
    if (rst_n) begin
      c_longest_14 : cover (fv_mode_q == FC_MODE_14TO8 && fv_steps_q == 5'd11 && sc_terminal);
      c_longest_16 : cover (fv_mode_q == FC_MODE_16TO8 && fv_steps_q == 5'd13 && sc_terminal);
      c_longest_12 : cover (fv_mode_q == FC_MODE_12TO8 && fv_steps_q == 5'd7 && sc_terminal);
    end
    if (rst_n) begin
      a_in_sequence : assert (fv_seq[5]);
      a_terminal_flag : assert (sc_terminal == (sc_state == fv_term_state));
      a_last_step_flag : assert (sc_last_step == (sc_state == fv_prelast_state));
      // Stepped, the terminal state is reached within the mode's longest sequence.
      a_max_steps : assert ((fv_steps_q < max_steps(fv_mode_q)) || (sc_state == fv_term_state));
    end
    if (rst_n && fv_up_q) begin
      a_preset : assert (!$past(en_cnt_load) || (sc_state == $past(fv_preset)));
      a_step_next : assert (!$past(fv_step_only) || (sc_state == $past(fv_seq[4:0])));
      a_hold : assert ($past(en_cnt_load || en_cnt_step) || (sc_state == $past(sc_state)));
      a_terminal_hold :
      assert (!$past(fv_step_only && (sc_state == fv_term_state)) || (sc_state == $past(sc_state)));
    end
  end

endmodule
