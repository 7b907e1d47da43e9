// fx_bind.sv: attaches the port checker to fast_expander and the stage checker to fx_place, by
// their ports; compiled in Verilator builds only.
bind fast_expander fx_port_checker #(
    .TAG_W(TAG_W)
) u_fx_port_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .rs_rst_n   (rs_rst_n),
    .code_valid (code_valid),
    .code_ready (code_ready),
    .code_byte  (code_byte),
    .code_mode  (code_mode),
    .code_last  (code_last),
    .code_tag   (code_tag),
    .rule_mid   (rule_mid),
    .count_valid(count_valid),
    .count_ready(count_ready),
    .count_value(count_value),
    .count_step (count_step),
    .count_error(count_error),
    .count_last (count_last),
    .count_tag  (count_tag)
);

bind fx_place fx_stage_checker #(
    .TAG_W(TAG_W)
) u_fx_stage_checker (
    .clk        (clk),
    .rst_n      (rst_n),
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
    .count_step (count_step)
);
