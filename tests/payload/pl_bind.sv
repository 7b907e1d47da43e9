// pl_bind.sv: attaches the payload's checkers, by the unit ports and the top-level nets the
// specification names ("Unit interfaces"); compiled in Verilator builds only.
bind pl_mem_arb pl_arb_checker #(
    .ADDR_W(ADDR_W)
) u_pl_arb_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .cb_wr_req  (cb_wr_req),
    .fc_rd_req  (fc_rd_req),
    .fc_rd_addr (fc_rd_addr),
    .ar_cb_gnt  (ar_cb_gnt),
    .ar_rd_gnt  (ar_rd_gnt),
    .ar_rd_valid(ar_rd_valid),
    .ar_cb_post (ar_cb_post)
);

bind pl_code_fifo pl_fifo_checker #(
    .CODE_DEPTH(CODE_DEPTH)
) u_pl_fifo_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .pk_fifo_wr     (pk_fifo_wr),
    .pk_commit      (pk_commit),
    .ff_in_ready    (ff_in_ready),
    .cf_out_valid   (cf_out_valid),
    .cf_out_data    (cf_out_data),
    .cf_level       (cf_level),
    .fifo_high_water(fifo_high_water)
);

bind fast_payload pl_seq_checker #(
    .NUM_CH    (NUM_CH),
    .CODE_DEPTH(CODE_DEPTH)
) u_pl_seq_checker (
    .clk            (clk),
    .rst_n          (rs_rst_n),
    .enable         (enable),
    .dump_valid     (dump_valid),
    .js_start       (js_start),
    .cf_level       (cf_level),
    .pk_fifo_wr     (pk_fifo_wr),
    .pk_fifo_off    (8'(pk_fifo_off)),
    .pk_fifo_data   (pk_fifo_data),
    .pk_commit      (pk_commit),
    .pk_wr_gnt      (pk_wr_gnt),
    .fc_wr_req      (fc_wr_req),
    .fc_wr_data     (fc_wr_data),
    .fc_done_valid  (fc_done_valid),
    .packets_sent   (packets_sent),
    .packets_dropped(packets_dropped),
    .collisions     (collisions),
    .job_errors     (job_errors)
);
