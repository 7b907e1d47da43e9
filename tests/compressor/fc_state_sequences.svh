// fc_state_sequences.svh: the specification's State sequences tables, one function for the
// counter checks. Included in the module bodies of formal/compressor/fc_formal_counter.sv and
// tests/compressor/fc_counter_checker.sv, after fc_defs.vh, whose mode codes it uses.

// Each mode's sequence as {state belongs to the mode's sequence, next state on a step}. The
// terminal state steps to itself.
function automatic logic [5:0] seq_next(input logic [1:0] mode, input logic [4:0] state);
  case ({
    mode, state
  })
    {FC_MODE_14TO8, 5'b11110} : seq_next = {1'b1, 5'b10101};
    {FC_MODE_14TO8, 5'b10101} : seq_next = {1'b1, 5'b10100};
    {FC_MODE_14TO8, 5'b10100} : seq_next = {1'b1, 5'b10011};
    {FC_MODE_14TO8, 5'b10011} : seq_next = {1'b1, 5'b01101};
    {FC_MODE_14TO8, 5'b01101} : seq_next = {1'b1, 5'b01100};
    {FC_MODE_14TO8, 5'b01100} : seq_next = {1'b1, 5'b01011};
    {FC_MODE_14TO8, 5'b01011} : seq_next = {1'b1, 5'b01010};
    {FC_MODE_14TO8, 5'b01010} : seq_next = {1'b1, 5'b00011};
    {FC_MODE_14TO8, 5'b00011} : seq_next = {1'b1, 5'b00010};
    {FC_MODE_14TO8, 5'b00010} : seq_next = {1'b1, 5'b00001};
    {FC_MODE_14TO8, 5'b00001} : seq_next = {1'b1, 5'b00000};
    {FC_MODE_14TO8, 5'b00000} : seq_next = {1'b1, 5'b00000};
    {FC_MODE_16TO8, 5'b10111} : seq_next = {1'b1, 5'b10110};
    {FC_MODE_16TO8, 5'b10110} : seq_next = {1'b1, 5'b10101};
    {FC_MODE_16TO8, 5'b10101} : seq_next = {1'b1, 5'b10100};
    {FC_MODE_16TO8, 5'b10100} : seq_next = {1'b1, 5'b01111};
    {FC_MODE_16TO8, 5'b01111} : seq_next = {1'b1, 5'b01110};
    {FC_MODE_16TO8, 5'b01110} : seq_next = {1'b1, 5'b01101};
    {FC_MODE_16TO8, 5'b01101} : seq_next = {1'b1, 5'b01100};
    {FC_MODE_16TO8, 5'b01100} : seq_next = {1'b1, 5'b01011};
    {FC_MODE_16TO8, 5'b01011} : seq_next = {1'b1, 5'b01010};
    {FC_MODE_16TO8, 5'b01010} : seq_next = {1'b1, 5'b00011};
    {FC_MODE_16TO8, 5'b00011} : seq_next = {1'b1, 5'b00010};
    {FC_MODE_16TO8, 5'b00010} : seq_next = {1'b1, 5'b00001};
    {FC_MODE_16TO8, 5'b00001} : seq_next = {1'b1, 5'b00000};
    {FC_MODE_16TO8, 5'b00000} : seq_next = {1'b1, 5'b00000};
    {FC_MODE_12TO8, 5'b10111} : seq_next = {1'b1, 5'b10110};
    {FC_MODE_12TO8, 5'b10110} : seq_next = {1'b1, 5'b10101};
    {FC_MODE_12TO8, 5'b10101} : seq_next = {1'b1, 5'b10100};
    {FC_MODE_12TO8, 5'b10100} : seq_next = {1'b1, 5'b10011};
    {FC_MODE_12TO8, 5'b10011} : seq_next = {1'b1, 5'b10010};
    {FC_MODE_12TO8, 5'b10010} : seq_next = {1'b1, 5'b10001};
    {FC_MODE_12TO8, 5'b10001} : seq_next = {1'b1, 5'b10000};
    {FC_MODE_12TO8, 5'b10000} : seq_next = {1'b1, 5'b10000};
    default:                    seq_next = {1'b0, state};
  endcase
endfunction
