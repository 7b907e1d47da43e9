// fc_ctrl_bind.sv: attaches the fetch, store and job control checkers to their
// units by their ports; compiled in Verilator builds only.
bind fc_fetch fc_fetch_checker #(
    .ADDR_W(ADDR_W)
) u_fc_fetch_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .jc_rd_want   (jc_rd_want),
    .jc_rd_addr   (jc_rd_addr),
    .fe_rd_issue  (fe_rd_issue),
    .rd_req       (rd_req),
    .rd_addr      (rd_addr),
    .rd_gnt       (rd_gnt),
    .rd_data      (rd_data),
    .rd_valid     (rd_valid),
    .fe_word_valid(fe_word_valid),
    .fe_word      (fe_word),
    .en_word_ready(en_word_ready)
);

bind fc_store fc_store_checker #(
    .ADDR_W(ADDR_W)
) u_fc_store_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .en_byte_valid  (en_byte_valid),
    .en_byte        (en_byte),
    .en_illegal     (en_illegal),
    .jc_wr_addr     (jc_wr_addr),
    .jc_wr_last     (jc_wr_last),
    .st_byte_ready  (st_byte_ready),
    .st_take        (st_take),
    .wr_req         (wr_req),
    .wr_addr        (wr_addr),
    .wr_data        (wr_data),
    .wr_illegal     (wr_illegal),
    .wr_last        (wr_last),
    .wr_gnt         (wr_gnt),
    .st_done        (st_done),
    .st_done_last   (st_done_last),
    .st_done_illegal(st_done_illegal)
);

bind fc_job_ctrl fc_job_ctrl_checker #(
    .ADDR_W(ADDR_W)
) u_fc_job_ctrl_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_valid      (job_valid),
    .job_ready      (job_ready),
    .job_mode       (job_mode),
    .job_src_addr   (job_src_addr),
    .job_dst_addr   (job_dst_addr),
    .job_count      (job_count),
    .done_valid     (done_valid),
    .done_illegal   (done_illegal),
    .done_error     (done_error),
    .busy           (busy),
    .jc_rd_want     (jc_rd_want),
    .jc_rd_addr     (jc_rd_addr),
    .jc_mode        (jc_mode),
    .jc_wr_addr     (jc_wr_addr),
    .jc_wr_last     (jc_wr_last),
    .fe_rd_issue    (fe_rd_issue),
    .st_take        (st_take),
    .st_done        (st_done),
    .st_done_last   (st_done_last),
    .st_done_illegal(st_done_illegal)
);
