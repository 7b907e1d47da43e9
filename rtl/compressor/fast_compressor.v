// fast_compressor.v: FAST particle-count data compressor, top level.
// Reads 16-bit count words over a request/grant read port, reduces each to an
// 8-bit quasi-log code and writes it over a request/grant write port.
// Instances and wiring only; every output comes straight from a unit's flop.

module fast_compressor #(
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              rst_n,
    // Job descriptor port
    input  wire              job_valid,
    output wire              job_ready,
    input  wire [       1:0] job_mode,
    input  wire [ADDR_W-1:0] job_src_addr,
    input  wire [ADDR_W-1:0] job_dst_addr,
    input  wire [  ADDR_W:0] job_count,
    // Done and status
    output wire              done_valid,
    output wire              done_illegal,
    output wire              done_error,
    output wire              busy,
    // Read port
    output wire              rd_req,
    output wire [ADDR_W-1:0] rd_addr,
    input  wire              rd_gnt,
    input  wire [      15:0] rd_data,
    input  wire              rd_valid,
    // Write port
    output wire              wr_req,
    output wire [ADDR_W-1:0] wr_addr,
    output wire [       7:0] wr_data,
    output wire              wr_illegal,
    output wire              wr_last,
    input  wire              wr_gnt
);

  wire              rs_rst_n;

  wire              jc_rd_want;
  wire [ADDR_W-1:0] jc_rd_addr;
  wire [       1:0] jc_mode;
  wire [ADDR_W-1:0] jc_wr_addr;
  wire              jc_wr_last;

  wire              fe_rd_issue;
  wire              fe_word_valid;
  wire [      15:0] fe_word;

  wire              en_word_ready;
  wire              en_byte_valid;
  wire [       7:0] en_byte;
  wire              en_illegal;

  wire              st_byte_ready;
  wire              st_take;
  wire              st_done;
  wire              st_done_last;
  wire              st_done_illegal;

  wp_reset_sync u_reset_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .rs_rst_n(rs_rst_n)
  );

  fc_job_ctrl #(
      .ADDR_W(ADDR_W)
  ) u_job_ctrl (
      .clk            (clk),
      .rst_n          (rs_rst_n),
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

  fc_fetch #(
      .ADDR_W(ADDR_W)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rs_rst_n),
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

  fc_engine u_engine (
      .clk          (clk),
      .rst_n        (rs_rst_n),
      .fe_word_valid(fe_word_valid),
      .fe_word      (fe_word),
      .jc_mode      (jc_mode),
      .en_word_ready(en_word_ready),
      .en_byte_valid(en_byte_valid),
      .en_byte      (en_byte),
      .en_illegal   (en_illegal),
      .st_byte_ready(st_byte_ready)
  );

  fc_store #(
      .ADDR_W(ADDR_W)
  ) u_store (
      .clk            (clk),
      .rst_n          (rs_rst_n),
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

endmodule
