// fx_cover.sv: cover properties of the specification's "Cover points" table, one label each,
// seen from the ports of fast_expander (and its internal reset). Bound by fx_cover_bind.sv; a
// point counts when it is hit in any test (tests/coverage_report.sh). Verilator builds only.
module fx_cover #(
    parameter integer TAG_W = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             rs_rst_n,
    input logic             code_valid,
    input logic             code_ready,
    input logic [      7:0] code_byte,
    input logic [      1:0] code_mode,
    input logic             rule_mid,
    input logic             count_valid,
    input logic             count_ready,
    input logic [      3:0] count_step,
    input logic             count_last,
    input logic [TAG_W-1:0] count_tag
);
  localparam logic [1:0] MODE_14TO8 = 2'd0;
  localparam logic [1:0] MODE_16TO8 = 2'd1;
  localparam logic [1:0] MODE_12TO8 = 2'd2;
  localparam logic [1:0] MODE_RSVD = 2'd3;
  localparam logic [2:0] MAX_INSIDE = 3'd3;

  logic         cv_take;
  logic         cv_give;
  // Codes accepted per mode and rule, index 2 x mode + rule_mid. Never cleared, so codes seen
  // before a reset still count.
  logic [255:0] cv_codes_q      [0:7];
  // Beats accepted less beats delivered since reset.
  logic [  2:0] cv_inside_q;
  // The beat accepted before, since reset: its mode and rule.
  logic         cv_prev_q;
  logic [  1:0] cv_prev_mode_q;
  logic         cv_prev_rule_q;
  logic         cv_valid_prev_q;
  logic         cv_both_prev_q;
  // code_ready is up: from the first edge after the internal reset releases.
  logic         cv_armed_q;
  // Off in reset, and at the first edge, where the synchronizer's flops still hold their
  // power-up values (rst_n is low from time 0).
  logic         cv_off;

  assign cv_take = code_valid && code_ready;
  assign cv_give = count_valid && count_ready;
  assign cv_off  = !rst_n || !rs_rst_n;

  initial begin
    for (int i = 0; i < 8; i++) cv_codes_q[i] = '0;
  end

  always @(posedge clk) begin
    if (!cv_off && cv_take) cv_codes_q[{code_mode, rule_mid}][code_byte] <= 1'b1;
  end

  always @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      cv_inside_q     <= 3'd0;
      cv_prev_q       <= 1'b0;
      cv_prev_mode_q  <= MODE_14TO8;
      cv_prev_rule_q  <= 1'b0;
      cv_valid_prev_q <= 1'b0;
      cv_both_prev_q  <= 1'b0;
      cv_armed_q      <= 1'b0;
    end else begin
      if (cv_take && !cv_give) cv_inside_q <= cv_inside_q + 3'd1;
      if (!cv_take && cv_give) cv_inside_q <= cv_inside_q - 3'd1;
      if (cv_take) begin
        cv_prev_q      <= 1'b1;
        cv_prev_mode_q <= code_mode;
        cv_prev_rule_q <= rule_mid;
      end
      cv_valid_prev_q <= code_valid;
      cv_both_prev_q  <= cv_take && cv_give;
      cv_armed_q      <= 1'b1;
    end
  end

  // Cover point: every row of every mode (each characteristic).
  cp_row_14to8_11 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:6] == 2'b11);
  cp_row_14to8_101 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:5] == 3'b101);
  cp_row_14to8_100 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:5] == 3'b100);
  cp_row_14to8_011 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:5] == 3'b011);
  cp_row_14to8_0101 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:4] == 4'b0101);
  cp_row_14to8_0100 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:4] == 4'b0100);
  cp_row_14to8_0011 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:4] == 4'b0011);
  cp_row_14to8_0010 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:4] == 4'b0010);
  cp_row_14to8_00011 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:3] == 5'b00011);
  cp_row_14to8_00010 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:3] == 5'b00010);
  cp_row_14to8_00001 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:3] == 5'b00001);
  cp_row_14to8_00000 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:3] == 5'b00000);
  cp_row_16to8_111 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:5] == 3'b111);
  cp_row_16to8_110 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:5] == 3'b110);
  cp_row_16to8_101 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:5] == 3'b101);
  cp_row_16to8_100 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:5] == 3'b100);
  cp_row_16to8_0111 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:4] == 4'b0111);
  cp_row_16to8_0110 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:4] == 4'b0110);
  cp_row_16to8_0101 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:4] == 4'b0101);
  cp_row_16to8_0100 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:4] == 4'b0100);
  cp_row_16to8_0011 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:4] == 4'b0011);
  cp_row_16to8_0010 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:4] == 4'b0010);
  cp_row_16to8_00011 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:3] == 5'b00011);
  cp_row_16to8_00010 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:3] == 5'b00010);
  cp_row_16to8_00001 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:3] == 5'b00001);
  cp_row_16to8_00000 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && code_byte[7:3] == 5'b00000);
  cp_row_12to8_111 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_12TO8 && code_byte[7:5] == 3'b111);
  cp_row_12to8_110 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_12TO8 && code_byte[7:5] == 3'b110);
  cp_row_12to8_101 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_12TO8 && code_byte[7:5] == 3'b101);
  cp_row_12to8_100 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_12TO8 && code_byte[7:5] == 3'b100);
  cp_row_12to8_011 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_12TO8 && code_byte[7:5] == 3'b011);
  cp_row_12to8_010 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_12TO8 && code_byte[7:5] == 3'b010);
  cp_row_12to8_001 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_12TO8 && code_byte[7:5] == 3'b001);
  cp_row_12to8_000 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_12TO8 && code_byte[7:5] == 3'b000);

  // Cover point: every code of every mode, both rules.
  cp_every_code_14to8_floor :
  cover property (@(posedge clk) &cv_codes_q[0]);
  cp_every_code_14to8_mid :
  cover property (@(posedge clk) &cv_codes_q[1]);
  cp_every_code_16to8_floor :
  cover property (@(posedge clk) &cv_codes_q[2]);
  cp_every_code_16to8_mid :
  cover property (@(posedge clk) &cv_codes_q[3]);
  cp_every_code_12to8_floor :
  cover property (@(posedge clk) &cv_codes_q[4]);
  cp_every_code_12to8_mid :
  cover property (@(posedge clk) &cv_codes_q[5]);
  cp_every_code_reserved_floor :
  cover property (@(posedge clk) &cv_codes_q[6]);
  cp_every_code_reserved_mid :
  cover property (@(posedge clk) &cv_codes_q[7]);

  // Cover point: each value of count_step (0 to 10).
  cp_step_0 :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_step == 4'd0);
  cp_step_1 :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_step == 4'd1);
  cp_step_2 :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_step == 4'd2);
  cp_step_3 :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_step == 4'd3);
  cp_step_4 :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_step == 4'd4);
  cp_step_5 :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_step == 4'd5);
  cp_step_6 :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_step == 4'd6);
  cp_step_7 :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_step == 4'd7);
  cp_step_8 :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_step == 4'd8);
  cp_step_9 :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_step == 4'd9);
  cp_step_10 :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_step == 4'd10);

  // Cover point: step 0 under mid-step (14->8 and 16->8 codes 00 to 0F).
  cp_step0_mid_step :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && rule_mid && code_mode inside {MODE_14TO8, MODE_16TO8} && code_byte[7:4] == 4'h0);

  // Cover point: codes of the illegal 14->8 rows (MSL 14 gives 101xxxxx, MSL 15 100xxxxx).
  cp_illegal_msl14_codes_14to8 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:5] == 3'b101);
  cp_illegal_msl15_codes_14to8 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && code_byte[7:5] == 3'b100);

  // Cover point: reserved-mode beat; two in a row; next to each mode.
  cp_reserved_beat :
  cover property (@(posedge clk) disable iff (cv_off) cv_take && code_mode == MODE_RSVD);
  cp_reserved_two_in_a_row :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_RSVD && cv_prev_q && cv_prev_mode_q == MODE_RSVD);
  cp_reserved_after_14to8 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_RSVD && cv_prev_q && cv_prev_mode_q == MODE_14TO8);
  cp_reserved_before_14to8 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_14TO8 && cv_prev_q && cv_prev_mode_q == MODE_RSVD);
  cp_reserved_after_16to8 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_RSVD && cv_prev_q && cv_prev_mode_q == MODE_16TO8);
  cp_reserved_before_16to8 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_16TO8 && cv_prev_q && cv_prev_mode_q == MODE_RSVD);
  cp_reserved_after_12to8 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_RSVD && cv_prev_q && cv_prev_mode_q == MODE_12TO8);
  cp_reserved_before_12to8 :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && code_mode == MODE_12TO8 && cv_prev_q && cv_prev_mode_q == MODE_RSVD);

  // Cover point: mode change and rule change between consecutive beats.
  cp_mode_change :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && cv_prev_q && code_mode != cv_prev_mode_q);
  cp_rule_change :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_take && cv_prev_q && rule_mid != cv_prev_rule_q);

  // Cover point: count_last high; tag all-zero and all-ones.
  cp_count_last :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_last);
  cp_tag_all_zero :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_tag == {TAG_W{1'b0}});
  cp_tag_all_ones :
  cover property (@(posedge clk) disable iff (cv_off) cv_give && count_tag == {TAG_W{1'b1}});

  // Cover point: input gap (code_valid low between beats).
  cp_input_gap :
  cover property (@(posedge clk) disable iff (cv_off) cv_take && cv_prev_q && !cv_valid_prev_q);

  // Cover point: beat held at the input and at the output (valid high, ready low).
  cp_input_held :
  cover property (@(posedge clk) disable iff (cv_off) cv_armed_q && code_valid && !code_ready);
  cp_output_held :
  cover property (@(posedge clk) disable iff (cv_off) count_valid && !count_ready);

  // Cover point: block full (three beats inside).
  cp_block_full :
  cover property (@(posedge clk) disable iff (cv_off) cv_inside_q == MAX_INSIDE);

  // Cover point: back-to-back transfers on both ports at once, at two edges in a row.
  cp_back_to_back_both_ports :
  cover property (@(posedge clk) disable iff (cv_off) cv_take && cv_give && cv_both_prev_q);

  // Cover point: reset with 0, 1, 2 and 3 beats inside, and with a count held by backpressure.
  // Sampled at the falling edge of rst_n, before the flops clear; this also catches a pulse
  // shorter than a clock.
  cp_reset_0_inside :
  cover property (@(negedge rst_n) cv_inside_q == 3'd0);
  cp_reset_1_inside :
  cover property (@(negedge rst_n) cv_inside_q == 3'd1);
  cp_reset_2_inside :
  cover property (@(negedge rst_n) cv_inside_q == 3'd2);
  cp_reset_3_inside :
  cover property (@(negedge rst_n) cv_inside_q == 3'd3);
  cp_reset_count_held :
  cover property (@(negedge rst_n) count_valid && !count_ready);

endmodule
