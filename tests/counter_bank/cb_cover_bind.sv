// cb_cover_bind.sv: attaches cb_cover to fast_counter_bank by its ports, its internal nets, the
// counters and the write slice's skid entry; compiled in Verilator builds only.
bind fast_counter_bank cb_cover #(
    .NUM_CH(NUM_CH),
    .ADDR_W(ADDR_W)
) u_cb_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .rs_rst_n     (rs_rst_n),
    .enable       (enable),
    .intv_len     (intv_len),
    .avg_len      (avg_len),
    .ei_cnt_en    (ei_cnt_en),
    .iv_run       (iv_run),
    .iv_bnd       (iv_bnd),
    .iv_first     (iv_first),
    .iv_last      (iv_last),
    .dm_take      (dm_take),
    .cn_count_q   (u_counters.cn_count_q),
    .skid_full    (u_dump.u_wr_slice.ss_skid_valid_q),
    .wr_req       (wr_req),
    .wr_addr      (wr_addr),
    .wr_data      (wr_data),
    .wr_gnt       (wr_gnt),
    .dump_valid   (dump_valid),
    .dump_bank    (dump_bank),
    .dump_avg     (dump_avg),
    .dump_avg_bank(dump_avg_bank),
    .overrun      (overrun),
    .overrun_count(overrun_count),
    .busy         (busy)
);
