// pl_cover_bind.sv: attaches pl_cover to fast_payload by its ports and the nets between its
// units; compiled in Verilator builds only.
bind fast_payload pl_cover #(
    .NUM_CH    (NUM_CH),
    .CODE_DEPTH(CODE_DEPTH)
) u_pl_cover (
    .clk            (clk),
    .rs_rst_n       (rs_rst_n),
    .enable         (enable),
    .cb_wr_req      (cb_wr_req),
    .fc_rd_req      (fc_rd_req),
    .js_start       (js_start),
    .pk_commit      (pk_commit),
    .cf_out_valid   (cf_out_valid),
    .ff_in_ready    (ff_in_ready),
    .cf_level       (cf_level),
    .dump_valid     (dump_valid),
    .dump_avg       (dump_avg),
    .packets_dropped(packets_dropped),
    .collisions     (collisions),
    .fifo_high_water(fifo_high_water),
    .busy           (busy)
);
