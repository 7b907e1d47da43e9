// fx_cover_bind.sv: attaches fx_cover to fast_expander by its ports and its internal reset;
// compiled in Verilator builds only.
bind fast_expander fx_cover #(
    .TAG_W(TAG_W)
) u_fx_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .rs_rst_n   (rs_rst_n),
    .code_valid (code_valid),
    .code_ready (code_ready),
    .code_byte  (code_byte),
    .code_mode  (code_mode),
    .rule_mid   (rule_mid),
    .count_valid(count_valid),
    .count_ready(count_ready),
    .count_step (count_step),
    .count_last (count_last),
    .count_tag  (count_tag)
);
