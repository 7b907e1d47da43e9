// fc_top_bind.sv: attaches the port checker to fast_compressor by its ports;
// compiled in Verilator builds only.
bind fast_compressor fc_port_checker #(
    .ADDR_W(ADDR_W)
) u_fc_port_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_valid   (job_valid),
    .job_ready   (job_ready),
    .job_mode    (job_mode),
    .job_src_addr(job_src_addr),
    .job_dst_addr(job_dst_addr),
    .job_count   (job_count),
    .done_valid  (done_valid),
    .done_illegal(done_illegal),
    .done_error  (done_error),
    .busy        (busy),
    .rd_req      (rd_req),
    .rd_addr     (rd_addr),
    .rd_gnt      (rd_gnt),
    .rd_data     (rd_data),
    .rd_valid    (rd_valid),
    .wr_req      (wr_req),
    .wr_addr     (wr_addr),
    .wr_data     (wr_data),
    .wr_illegal  (wr_illegal),
    .wr_last     (wr_last),
    .wr_gnt      (wr_gnt)
);
