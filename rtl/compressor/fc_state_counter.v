// fc_state_counter.v: 5-bit cyclic state counter of the FAST compressor engine.
// {Q4 Q3} is the mantissa-length pair, {Q2 Q1 Q0} a toggle down count; branch
// states B, C and D inhibit toggles so one count serves all three modes.
// The mode is latched with the preset and holds for the word.
module fc_state_counter (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       en_cnt_load,
    input  wire [1:0] en_cnt_mode,
    input  wire       en_cnt_step,
    output wire [4:0] sc_state,
    output wire       sc_terminal,
    output wire       sc_last_step
);

  `include "fc_defs.vh"

  reg  [FC_STATE_W-1:0] sc_state_q;
  reg  [FC_STATE_W-1:0] sc_state_d;
  reg  [ FC_MODE_W-1:0] sc_mode_q;
  reg  [ FC_MODE_W-1:0] sc_mode_d;

  wire                  sc_mode_12;
  wire                  sc_mode_16;
  wire                  sc_at_a;
  wire                  sc_at_b;
  wire                  sc_at_c;
  wire                  sc_at_d;
  wire [FC_COUNT_W-1:0] sc_toggle;
  wire                  sc_pair_dec;
  wire [ FC_PAIR_W-1:0] sc_pair_step;
  wire [FC_STATE_W-1:0] sc_step_state;
  wire [FC_STATE_W-1:0] sc_term_state;
  wire [FC_STATE_W-1:0] sc_preset;

  assign sc_mode_12    = sc_mode_q == FC_MODE_12TO8;
  assign sc_mode_16    = sc_mode_q == FC_MODE_16TO8;

  // Branch states; B and D are live only in the modes whose maps need them.
  assign sc_at_a       = sc_state_q[FC_STATE_W-1:1] == FC_STATE_A_TOP;
  assign sc_at_b       = (sc_state_q == FC_BRANCH_B) & ~sc_mode_12;
  assign sc_at_c       = sc_state_q == FC_BRANCH_C;
  assign sc_at_d       = (sc_state_q == FC_BRANCH_D) & sc_mode_16;

  // Down-count toggle enables T0, T1, T2; B forces 011 -> 101, C holds Q1, D holds Q2.
  assign sc_toggle[0]  = ~sc_at_b;
  assign sc_toggle[1]  = sc_at_b | (~sc_at_c & ~sc_state_q[0]);
  assign sc_toggle[2]  = sc_at_b | (~sc_at_d & ~sc_state_q[0] & ~sc_state_q[1]);

  // The mantissa gets one bit shorter at A and at a live branch.
  assign sc_pair_dec   = sc_at_a | sc_at_b | sc_at_c | sc_at_d;
  assign sc_pair_step  = sc_state_q[FC_STATE_W-1:FC_COUNT_W] - {1'b0, sc_pair_dec};

  assign sc_step_state = {sc_pair_step, sc_state_q[FC_COUNT_W-1:0] ^ sc_toggle};

  assign sc_term_state = sc_mode_12 ? FC_TERM_12 : FC_TERM_WIDE;
  assign sc_preset     = (en_cnt_mode == FC_MODE_14TO8) ? FC_PRESET_14 : FC_PRESET_WIDE;

  // In 12->8 a state with Q4 = 0 is off the sequence and only an upset gets
  // there; taking it as terminal ends the word instead of counting forever.
  assign sc_terminal   = (sc_state_q == sc_term_state) | (sc_mode_12 & ~sc_state_q[4]);
  assign sc_last_step  = ~sc_terminal & (sc_step_state == sc_term_state);
  assign sc_state      = sc_state_q;

  always @* begin
    sc_state_d = sc_state_q;
    sc_mode_d  = sc_mode_q;
    if (en_cnt_load) begin
      sc_state_d = sc_preset;
      sc_mode_d  = en_cnt_mode;
    end else if (en_cnt_step && !sc_terminal) begin
      sc_state_d = sc_step_state;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_state_q <= FC_TERM_WIDE;
      sc_mode_q  <= FC_MODE_14TO8;
    end else begin
      sc_state_q <= sc_state_d;
      sc_mode_q  <= sc_mode_d;
    end
  end

endmodule
