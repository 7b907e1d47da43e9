// fc_unit_bind.sv: attaches the state counter and engine checkers to their
// units by their ports; compiled in Verilator builds only.
bind fc_state_counter fc_counter_checker u_fc_counter_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .en_cnt_load (en_cnt_load),
    .en_cnt_mode (en_cnt_mode),
    .en_cnt_step (en_cnt_step),
    .sc_state    (sc_state),
    .sc_terminal (sc_terminal),
    .sc_last_step(sc_last_step)
);

bind fc_engine fc_engine_checker u_fc_engine_checker (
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
