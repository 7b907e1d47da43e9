// fc_engine_checker.sv: bound checker for fc_engine, written from the
// specification; it sees only the unit's ports and tracks the words loaded
// and the bytes presented, with each word's mode, flag and clock count.
module fc_engine_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fe_word_valid,
    input logic [15:0] fe_word,
    input logic [ 1:0] jc_mode,
    input logic        en_word_ready,
    input logic        en_byte_valid,
    input logic [ 7:0] en_byte,
    input logic        en_illegal,
    input logic        st_byte_ready
);
  `include "fc_defs.vh"

  // A reset pulse that falls and rises between two clock edges is not seen at
  // either edge; these flops stretch it so that an attempt spanning the pulse
  // is disabled as the reset requires.
  logic ec_rst_hit_q;
  logic ec_rst_hit2_q;
  logic ec_off;

  localparam integer AGE_W = 6;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  function automatic integer max_steps(input logic [1:0] mode);
    case (mode)
      FC_MODE_14TO8: max_steps = FC_MAX_STEPS_14;
      FC_MODE_16TO8: max_steps = FC_MAX_STEPS_16;
      FC_MODE_12TO8: max_steps = FC_MAX_STEPS_12;
      default:       max_steps = FC_MAX_STEPS_16;
    endcase
  endfunction

  // The flag is decided at load from the raw bits (Load alignment).
  function automatic logic word_illegal(input logic [1:0] mode, input logic [1:0] word_top);
    case (mode)
      FC_MODE_14TO8: word_illegal = word_top[1] || word_top[0];
      FC_MODE_12TO8: word_illegal = word_top[1];
      default:       word_illegal = 1'b0;
    endcase
  endfunction

  logic             ec_load;
  logic             ec_take;
  logic             ec_free;
  logic             ec_new_byte;
  logic             ec_held_q;
  logic [      1:0] ec_pending;
  logic [      2:0] ec_occ_q;
  logic [      2:0] ec_occ_d;
  // Words loaded whose byte has not been presented, oldest first. Age counts
  // the clock edges after the load at which the output register could take a
  // byte, so a stalled output does not count against the word.
  logic [     31:0] ec_q0_age_wide;
  logic             ec_q0_valid_q;
  logic [AGE_W-1:0] ec_q0_age_q;
  logic [      1:0] ec_q0_mode_q;
  logic             ec_q0_illegal_q;
  logic             ec_q1_valid_q;
  logic [AGE_W-1:0] ec_q1_age_q;
  logic [      1:0] ec_q1_mode_q;
  logic             ec_q1_illegal_q;
  logic             ec_q0_valid_d;
  logic [AGE_W-1:0] ec_q0_age_d;
  logic [      1:0] ec_q0_mode_d;
  logic             ec_q0_illegal_d;
  logic             ec_q1_valid_d;
  logic [AGE_W-1:0] ec_q1_age_d;
  logic [      1:0] ec_q1_mode_d;
  logic             ec_q1_illegal_d;

  assign ec_q0_age_wide = {{(32 - AGE_W) {1'b0}}, ec_q0_age_q};
  assign ec_load = fe_word_valid && en_word_ready;
  assign ec_take = en_byte_valid && st_byte_ready;
  assign ec_free = !en_byte_valid || st_byte_ready;
  // A byte sampled after a clock where it was valid and not taken is the same
  // byte; any other valid byte is newly presented.
  assign ec_new_byte = en_byte_valid && !ec_held_q;
  assign ec_pending  = {1'b0, ec_q0_valid_q} + {1'b0, ec_q1_valid_q} -
      {1'b0, ec_new_byte && ec_q0_valid_q};

  always @* begin
    ec_q0_valid_d   = ec_q0_valid_q;
    ec_q0_age_d     = ec_q0_age_q;
    ec_q0_mode_d    = ec_q0_mode_q;
    ec_q0_illegal_d = ec_q0_illegal_q;
    ec_q1_valid_d   = ec_q1_valid_q;
    ec_q1_age_d     = ec_q1_age_q;
    ec_q1_mode_d    = ec_q1_mode_q;
    ec_q1_illegal_d = ec_q1_illegal_q;
    if (ec_free) begin
      if (ec_q0_age_d != AGE_MAX) ec_q0_age_d = ec_q0_age_d + 1'b1;
      if (ec_q1_age_d != AGE_MAX) ec_q1_age_d = ec_q1_age_d + 1'b1;
    end
    if (ec_new_byte && ec_q0_valid_d) begin
      ec_q0_valid_d   = ec_q1_valid_d;
      ec_q0_age_d     = ec_q1_age_d;
      ec_q0_mode_d    = ec_q1_mode_d;
      ec_q0_illegal_d = ec_q1_illegal_d;
      ec_q1_valid_d   = 1'b0;
    end
    if (ec_load) begin
      if (!ec_q0_valid_d) begin
        ec_q0_valid_d   = 1'b1;
        ec_q0_age_d     = {AGE_W{1'b0}};
        ec_q0_mode_d    = jc_mode;
        ec_q0_illegal_d = word_illegal(jc_mode, fe_word[15:14]);
      end else begin
        // A third word overwrites the newest entry; a_one_word_in_engine fires.
        ec_q1_valid_d   = 1'b1;
        ec_q1_age_d     = {AGE_W{1'b0}};
        ec_q1_mode_d    = jc_mode;
        ec_q1_illegal_d = word_illegal(jc_mode, fe_word[15:14]);
      end
    end
    ec_occ_d = ec_occ_q;
    if (ec_load && !ec_take && (ec_occ_q != 3'd7)) ec_occ_d = ec_occ_q + 3'd1;
    if (!ec_load && ec_take && (ec_occ_q != 3'd0)) ec_occ_d = ec_occ_q - 3'd1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_held_q       <= 1'b0;
      ec_occ_q        <= 3'd0;
      ec_q0_valid_q   <= 1'b0;
      ec_q0_age_q     <= {AGE_W{1'b0}};
      ec_q0_mode_q    <= FC_MODE_14TO8;
      ec_q0_illegal_q <= 1'b0;
      ec_q1_valid_q   <= 1'b0;
      ec_q1_age_q     <= {AGE_W{1'b0}};
      ec_q1_mode_q    <= FC_MODE_14TO8;
      ec_q1_illegal_q <= 1'b0;
    end else begin
      ec_held_q       <= en_byte_valid && !st_byte_ready;
      ec_occ_q        <= ec_occ_d;
      ec_q0_valid_q   <= ec_q0_valid_d;
      ec_q0_age_q     <= ec_q0_age_d;
      ec_q0_mode_q    <= ec_q0_mode_d;
      ec_q0_illegal_q <= ec_q0_illegal_d;
      ec_q1_valid_q   <= ec_q1_valid_d;
      ec_q1_age_q     <= ec_q1_age_d;
      ec_q1_mode_q    <= ec_q1_mode_d;
      ec_q1_illegal_q <= ec_q1_illegal_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_rst_hit_q  <= 1'b1;
      ec_rst_hit2_q <= 1'b1;
    end else begin
      ec_rst_hit_q  <= 1'b0;
      ec_rst_hit2_q <= ec_rst_hit_q;
    end
  end

  assign ec_off = !rst_n || ec_rst_hit_q || ec_rst_hit2_q;

  a_byte_held :
  assert property (@(posedge clk) disable iff (ec_off) en_byte_valid && !st_byte_ready |=>
      en_byte_valid)
  else $error("fc_engine_checker: a_byte_held: en_byte_valid dropped before the byte was taken");

  a_byte_stable :
  assert property (@(posedge clk) disable iff (ec_off) en_byte_valid && !st_byte_ready |=> $stable(
      en_byte
  ) && $stable(
      en_illegal
  ))
  else $error("fc_engine_checker: a_byte_stable: en_byte or en_illegal changed while not taken");

  a_byte_has_word :
  assert property (@(posedge clk) disable iff (ec_off) ec_new_byte |-> ec_q0_valid_q)
  else $error("fc_engine_checker: a_byte_has_word: byte presented with no word loaded for it");

  // One clock for the load comes before any stop, so a byte is never
  // presented at the first edge after its word's load.
  a_byte_after_load :
  assert property (@(posedge clk) disable iff (ec_off) ec_new_byte && ec_q0_valid_q |->
      ec_q0_age_q != {AGE_W{1'b0}})
  else $error("fc_engine_checker: a_byte_after_load: byte presented in its word's load clock");

  // Clocks per word: load plus at most the mode's longest step sequence, then
  // the stop clock writes the output register.
  a_word_clocks :
  assert property (@(posedge clk) disable iff (ec_off) ec_q0_valid_q && !ec_new_byte |->
      ec_q0_age_wide <= max_steps(
      ec_q0_mode_q
  ))
  else $error("fc_engine_checker: a_word_clocks: word took more clocks than its mode's worst case");

  // A load while a word is in the engine is legal only at that word's stop.
  a_load_at_stop :
  assert property (@(posedge clk) disable iff (ec_off) ec_load && ec_pending != 2'd0 |=>
      ec_new_byte)
  else $error("fc_engine_checker: a_load_at_stop: word loaded while the engine was not stopping");

  a_one_word_in_engine :
  assert property (@(posedge clk) disable iff (ec_off) ec_load |-> ec_pending <= 2'd1)
  else $error("fc_engine_checker: a_one_word_in_engine: load with two words unfinished");

  a_occupancy :
  assert property (@(posedge clk) disable iff (ec_off) ec_occ_q <= 3'd2)
  else $error("fc_engine_checker: a_occupancy: more than one word plus one byte in the engine");

  a_illegal_flag :
  assert property (@(posedge clk) disable iff (ec_off) ec_new_byte && ec_q0_valid_q |->
      en_illegal == ec_q0_illegal_q)
  else $error("fc_engine_checker: a_illegal_flag: en_illegal disagrees with the word's raw bits");

  a_load_mode :
  assert property (@(posedge clk) disable iff (ec_off) ec_load |-> jc_mode != FC_MODE_RSVD)
  else $error("fc_engine_checker: a_load_mode: word loaded with the reserved mode code");

  // A two-state simulator never sees X; the checks stand for four-state tools.
  a_known_control :
  assert property (@(posedge clk) disable iff (ec_off) !$isunknown({en_word_ready, en_byte_valid}))
  else $error("fc_engine_checker: a_known_control: X on en_word_ready or en_byte_valid");

  a_known_byte :
  assert property (@(posedge clk) disable iff (ec_off) en_byte_valid |-> !$isunknown(
      {en_byte, en_illegal}
  ))
  else $error("fc_engine_checker: a_known_byte: X on a valid byte or flag");

endmodule
