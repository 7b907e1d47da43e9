// fc_formal_engine.sv: formal harness for fc_engine (with its state counter) from reset.
// Word source and byte sink are free; the harness sees only the unit's ports and
// counts words loaded, bytes presented and bytes taken, as the bound checker does.
module fc_formal_engine (
    input wire        clk,
    input wire        rst_n,
    input wire        fe_word_valid,
    input wire [15:0] fe_word,
    input wire [ 1:0] jc_mode,
    input wire        st_byte_ready
);
  `include "fc_defs.vh"

  wire       en_word_ready;
  wire       en_byte_valid;
  wire [7:0] en_byte;
  wire       en_illegal;

  fc_engine u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .fe_word_valid(fe_word_valid),
      .fe_word      (fe_word),
      .jc_mode      (jc_mode),
      .en_word_ready(en_word_ready),
      .en_byte_valid(en_byte_valid),
      .en_byte      (en_byte),
      .en_illegal   (en_illegal),
      .st_byte_ready(st_byte_ready)
  );

  // Clocks per word, load included, from the specification's Clocks per word table.
  function [4:0] worst_clocks(input [1:0] mode, input illegal);
    if (mode == FC_MODE_14TO8 && illegal) worst_clocks = 5'd1 + FC_MAX_STEPS_ILLEGAL;
    else if (mode == FC_MODE_14TO8) worst_clocks = 5'd1 + FC_MAX_STEPS_14;
    else if (mode == FC_MODE_16TO8) worst_clocks = 5'd1 + FC_MAX_STEPS_16;
    else worst_clocks = 5'd1 + FC_MAX_STEPS_12;
  endfunction

  // The flag is decided at load from the raw bits (Load alignment).
  function word_illegal(input [1:0] mode, input [1:0] word_top);
    case (mode)
      FC_MODE_14TO8: word_illegal = word_top[1] || word_top[0];
      FC_MODE_12TO8: word_illegal = word_top[1];
      default:       word_illegal = 1'b0;
    endcase
  endfunction

  wire       fv_load;
  wire       fv_take;
  wire       fv_free;
  wire       fv_new_byte;
  wire [1:0] fv_in_engine;
  reg        fv_held_q;
  reg  [1:0] fv_words_q;
  reg  [2:0] fv_diff_q;
  reg  [4:0] fv_age_q;
  reg  [1:0] fv_word_mode_q;
  reg        fv_word_illegal_q;
  reg        fv_byte_illegal_q;
  reg        fv_up_q;

  assign fv_load      = fe_word_valid && en_word_ready;
  assign fv_take      = en_byte_valid && st_byte_ready;
  assign fv_free      = !en_byte_valid || st_byte_ready;
  // A byte sampled after a clock where it was valid and not taken is the same byte.
  assign fv_new_byte  = en_byte_valid && !fv_held_q;
  // The byte presented now ended its word at the last edge.
  assign fv_in_engine = fv_words_q - {1'b0, fv_new_byte};

  initial assume (!rst_n);
  // Job control rejects the reserved mode, so it never reaches a load.
  always @* if (fv_load) assume (jc_mode != FC_MODE_RSVD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_held_q         <= 1'b0;
      fv_words_q        <= 2'd0;
      fv_diff_q         <= 3'd0;
      fv_age_q          <= 5'd0;
      fv_word_mode_q    <= FC_MODE_14TO8;
      fv_word_illegal_q <= 1'b0;
      fv_byte_illegal_q <= 1'b0;
      fv_up_q           <= 1'b0;
    end else begin
      fv_up_q           <= 1'b1;
      fv_held_q         <= en_byte_valid && !st_byte_ready;
      // A byte presented after this edge belongs to the word in the engine now,
      // even when the next word loads at the same edge.
      fv_byte_illegal_q <= fv_word_illegal_q;
      fv_words_q        <= fv_in_engine + {1'b0, fv_load};
      if (fv_load && !fv_take && fv_diff_q != 3'd7) fv_diff_q <= fv_diff_q + 3'd1;
      else if (!fv_load && fv_take && fv_diff_q != 3'd0) fv_diff_q <= fv_diff_q - 3'd1;
      if (fv_load) begin
        fv_age_q          <= 5'd1;
        fv_word_mode_q    <= jc_mode;
        fv_word_illegal_q <= word_illegal(jc_mode, fe_word[15:14]);
      end else if (fv_age_q != 5'd31) begin
        fv_age_q <= fv_age_q + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    // Each mode's worst-case word ends exactly at its bound; a held byte is then taken.
    if (rst_n) begin
      c_worst_14 :
      cover (fv_in_engine == 2'd1 && en_word_ready && fv_word_mode_q == FC_MODE_14TO8 &&
             !fv_word_illegal_q && fv_age_q == worst_clocks(
          FC_MODE_14TO8, 1'b0
      ));
      c_worst_16 :
      cover (fv_in_engine == 2'd1 && en_word_ready && fv_word_mode_q == FC_MODE_16TO8 &&
             fv_age_q == worst_clocks(
          FC_MODE_16TO8, 1'b0
      ));
      c_worst_12 :
      cover (fv_in_engine == 2'd1 && en_word_ready && fv_word_mode_q == FC_MODE_12TO8 &&
             fv_age_q == worst_clocks(
          FC_MODE_12TO8, 1'b0
      ));
      c_worst_illegal :
      cover (fv_in_engine == 2'd1 && en_word_ready && fv_word_mode_q == FC_MODE_14TO8 &&
             fv_word_illegal_q && fv_age_q == worst_clocks(
          FC_MODE_14TO8, 1'b1
      ));
      c_held_taken : cover (fv_held_q && fv_take && fv_in_engine == 2'd1);
    end
    if (rst_n) begin
      a_byte_has_word : assert (!fv_new_byte || (fv_words_q != 2'd0));
      a_one_word_in_engine : assert (fv_in_engine <= 2'd1);
      // Words loaded less bytes taken: one word in the engine and one byte waiting at most.
      a_occupancy : assert (fv_diff_q <= 3'd2);
      a_take_has_word : assert (!fv_take || (fv_diff_q != 3'd0));
      a_illegal_flag : assert (!fv_new_byte || (en_illegal == fv_byte_illegal_q));
      // With the output free, a word has its byte out by the mode's worst case.
      a_word_clocks :
      assert (!(fv_in_engine == 2'd1 && fv_free && fv_age_q >= worst_clocks(
          fv_word_mode_q, fv_word_illegal_q
      )) || en_word_ready);
    end
    if (rst_n && fv_up_q) begin
      a_byte_held : assert (!$past(en_byte_valid && !st_byte_ready) || en_byte_valid);
      a_byte_stable :
      assert (!$past(
          en_byte_valid && !st_byte_ready
      ) || ((en_byte == $past(
          en_byte
      )) && (en_illegal == $past(
          en_illegal
      ))));
      // Ready with a word inside only at its stop, with the output free: its byte comes next.
      a_ready_at_stop :
      assert (!$past(en_word_ready && fv_in_engine == 2'd1) || ($past(fv_free) && fv_new_byte));
    end
  end

endmodule
