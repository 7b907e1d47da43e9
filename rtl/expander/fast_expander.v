// fast_expander.v: FAST expander, top level: the ground-side 8-to-16 expander.
// A code byte and its mode give back a 16-bit count, its step and an error
// flag, in order, on valid/ready streams; last and tag ride with each beat.
// Instances and wiring only; every output comes straight from a unit's flop.

module fast_expander #(
    parameter integer TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    // Code stream
    input  wire             code_valid,
    output wire             code_ready,
    input  wire [      7:0] code_byte,
    input  wire [      1:0] code_mode,
    input  wire             code_last,
    input  wire [TAG_W-1:0] code_tag,
    // Reconstruction rule, sampled with each accepted code: 0 floor, 1 mid-step
    input  wire             rule_mid,
    // Count stream
    output wire             count_valid,
    input  wire             count_ready,
    output wire [     15:0] count_value,
    output wire [      3:0] count_step,
    output wire             count_error,
    output wire             count_last,
    output wire [TAG_W-1:0] count_tag
);

  wire             rs_rst_n;

  wire             fx_valid_s1;
  wire [      3:0] fx_msl_s1;
  wire [      1:0] fx_pair_s1;
  wire             fx_lead_s1;
  wire [      5:0] fx_mant_s1;
  wire             fx_mid_s1;
  wire             fx_error_s1;
  wire             fx_last_s1;
  wire [TAG_W-1:0] fx_tag_s1;
  wire             fx_ready_s2;

  wp_reset_sync u_reset_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .rs_rst_n(rs_rst_n)
  );

  fx_decode #(
      .TAG_W(TAG_W)
  ) u_decode (
      .clk        (clk),
      .rst_n      (rs_rst_n),
      .code_valid (code_valid),
      .code_ready (code_ready),
      .code_byte  (code_byte),
      .code_mode  (code_mode),
      .code_last  (code_last),
      .code_tag   (code_tag),
      .rule_mid   (rule_mid),
      .fx_valid_s1(fx_valid_s1),
      .fx_msl_s1  (fx_msl_s1),
      .fx_pair_s1 (fx_pair_s1),
      .fx_lead_s1 (fx_lead_s1),
      .fx_mant_s1 (fx_mant_s1),
      .fx_mid_s1  (fx_mid_s1),
      .fx_error_s1(fx_error_s1),
      .fx_last_s1 (fx_last_s1),
      .fx_tag_s1  (fx_tag_s1),
      .fx_ready_s2(fx_ready_s2)
  );

  fx_place #(
      .TAG_W(TAG_W)
  ) u_place (
      .clk        (clk),
      .rst_n      (rs_rst_n),
      .fx_valid_s1(fx_valid_s1),
      .fx_msl_s1  (fx_msl_s1),
      .fx_pair_s1 (fx_pair_s1),
      .fx_lead_s1 (fx_lead_s1),
      .fx_mant_s1 (fx_mant_s1),
      .fx_mid_s1  (fx_mid_s1),
      .fx_error_s1(fx_error_s1),
      .fx_last_s1 (fx_last_s1),
      .fx_tag_s1  (fx_tag_s1),
      .fx_ready_s2(fx_ready_s2),
      .count_valid(count_valid),
      .count_ready(count_ready),
      .count_value(count_value),
      .count_step (count_step),
      .count_error(count_error),
      .count_last (count_last),
      .count_tag  (count_tag)
  );

endmodule
