// cb_bind.sv: attaches the counter bank's checkers, by ports and the internal nets each names;
// compiled in Verilator builds only.
bind fast_counter_bank cb_port_checker #(
    .NUM_CH(NUM_CH),
    .ADDR_W(ADDR_W)
) u_cb_port_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .burst_base   (burst_base),
    .avg_base     (avg_base),
    .wr_req       (wr_req),
    .wr_addr      (wr_addr),
    .wr_data      (wr_data),
    .wr_gnt       (wr_gnt),
    .dump_valid   (dump_valid),
    .dump_bank    (dump_bank),
    .dump_avg     (dump_avg),
    .dump_avg_bank(dump_avg_bank),
    .dump_seq     (dump_seq),
    .dump_sat     (dump_sat),
    .dump_partial (dump_partial),
    .overrun      (overrun),
    .overrun_count(overrun_count),
    .busy         (busy)
);

bind fast_counter_bank cb_counter_checker #(
    .NUM_CH(NUM_CH)
) u_cb_counter_checker (
    .clk       (clk),
    .rs_rst_n  (rs_rst_n),
    .cn_count_q(u_counters.cn_count_q),
    .ei_cnt_en (ei_cnt_en),
    .iv_run    (iv_run),
    .iv_bnd    (iv_bnd),
    .dm_take   (dm_take),
    .cn_snap   (cn_snap),
    .busy      (busy),
    .wr_req    (wr_req),
    .wr_gnt    (wr_gnt)
);

bind fast_counter_bank cb_interval_checker u_cb_interval_checker (
    .clk        (clk),
    .rs_rst_n   (rs_rst_n),
    .enable     (enable),
    .intv_strobe(intv_strobe),
    .intv_len   (intv_len),
    .avg_len    (avg_len),
    .iv_run     (iv_run),
    .iv_bnd     (iv_bnd),
    .iv_seq     (iv_seq),
    .iv_first   (iv_first),
    .iv_last    (iv_last)
);

bind cb_dump cb_dump_checker #(
    .NUM_CH(NUM_CH),
    .CH_W  ((NUM_CH > 1) ? $clog2(NUM_CH) : 1)
) u_cb_dump_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .iv_bnd     (iv_bnd),
    .iv_seq     (iv_seq),
    .iv_last    (iv_last),
    .dm_take    (dm_take),
    .busy       (busy),
    .wr_req     (wr_req),
    .wr_gnt     (wr_gnt),
    .dump_valid (dump_valid),
    .dump_seq   (dump_seq),
    .overrun    (overrun),
    .acc_rd_en  (u_acc_ram.rd_en),
    .acc_rd_addr(u_acc_ram.rd_addr),
    .acc_wr_en  (u_acc_ram.wr_en),
    .acc_wr_addr(u_acc_ram.wr_addr)
);
