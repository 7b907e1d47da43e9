// fc_formal_top.sv: formal harness for fast_compressor from reset, every input free.
// The real engine is inside; the harness counts jobs, dones, reads and writes at the
// ports, as the bound port checker does. A stray rd_valid is allowed: it is ignored.
module fc_formal_top #(
    parameter integer ADDR_W = 3
) (
    input wire              clk,
    input wire              rst_n,
    input wire              job_valid,
    input wire [       1:0] job_mode,
    input wire [ADDR_W-1:0] job_src_addr,
    input wire [ADDR_W-1:0] job_dst_addr,
    input wire [  ADDR_W:0] job_count,
    input wire              rd_gnt,
    input wire [      15:0] rd_data,
    input wire              rd_valid,
    input wire              wr_gnt
);
  `include "fc_defs.vh"

  localparam integer JOB_W = ADDR_W + 2;

  wire              job_ready;
  wire              done_valid;
  wire              done_illegal;
  wire              done_error;
  wire              busy;
  wire              rd_req;
  wire [ADDR_W-1:0] rd_addr;
  wire              wr_req;
  wire [ADDR_W-1:0] wr_addr;
  wire [       7:0] wr_data;
  wire              wr_illegal;
  wire              wr_last;

  fast_compressor #(
      .ADDR_W(ADDR_W)
  ) u_dut (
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

  wire             fv_job_take;
  wire             fv_rd_post;
  wire             fv_rd_return;
  wire             fv_wr_post;
  reg  [      2:0] fv_open_q;
  reg  [      1:0] fv_rd_out_q;
  // Reads returned and writes posted in the job now in the datapath; a posted
  // last write closes the job.
  reg  [JOB_W-1:0] fv_job_rd_q;
  reg  [JOB_W-1:0] fv_job_wr_q;
  reg              fv_up_q;

  assign fv_job_take  = job_valid && job_ready;
  assign fv_rd_post   = rd_req && rd_gnt;
  assign fv_rd_return = rd_valid && (fv_rd_out_q != 2'd0 || fv_rd_post);
  assign fv_wr_post   = wr_req && wr_gnt;

  initial assume (!rst_n);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_open_q   <= 3'd0;
      fv_rd_out_q <= 2'd0;
      fv_job_rd_q <= {JOB_W{1'b0}};
      fv_job_wr_q <= {JOB_W{1'b0}};
      fv_up_q     <= 1'b0;
    end else begin
      fv_up_q <= 1'b1;
      if (fv_job_take && !done_valid && fv_open_q != 3'd7) fv_open_q <= fv_open_q + 3'd1;
      else if (!fv_job_take && done_valid && fv_open_q != 3'd0) fv_open_q <= fv_open_q - 3'd1;
      if (fv_rd_post && !fv_rd_return && fv_rd_out_q != 2'd3) fv_rd_out_q <= fv_rd_out_q + 2'd1;
      else if (!fv_rd_post && fv_rd_return) fv_rd_out_q <= fv_rd_out_q - 2'd1;
      if (fv_wr_post && wr_last) begin
        fv_job_rd_q <= {JOB_W{1'b0}};
        fv_job_wr_q <= {JOB_W{1'b0}};
      end else begin
        if (fv_rd_return && fv_job_rd_q != {JOB_W{1'b1}}) fv_job_rd_q <= fv_job_rd_q + 1'b1;
        if (fv_wr_post && fv_job_wr_q != {JOB_W{1'b1}}) fv_job_wr_q <= fv_job_wr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_job_written : cover (done_valid && !done_error && fv_up_q && $past(fv_wr_post && wr_last));
      c_stray_rd_valid : cover (rd_valid && fv_rd_out_q == 2'd0 && !fv_rd_post && busy);
    end
    if (rst_n) begin
      a_rd_one_outstanding : assert ((fv_rd_out_q <= 2'd1) && (!rd_req || (fv_rd_out_q == 2'd0)));
      a_wr_has_word : assert (!fv_wr_post || (fv_job_wr_q < fv_job_rd_q));
      // At the last write every word of the job has been returned and written.
      a_wr_last_closes :
      assert (!(fv_wr_post && wr_last) ||
              ((fv_job_wr_q + 1'b1 == fv_job_rd_q) && (fv_rd_out_q == 2'd0)));
      a_done_status_low : assert (done_valid || (!done_illegal && !done_error));
      a_done_has_job : assert (!done_valid || (fv_open_q != 3'd0));
      a_ready_low_full : assert (!job_ready || (fv_open_q <= 3'd2));
    end
    if (rst_n && fv_up_q) begin
      a_rd_req_held : assert (!$past(rd_req && !rd_gnt) || rd_req);
      a_rd_addr_stable : assert (!$past(rd_req && !rd_gnt) || (rd_addr == $past(rd_addr)));
      a_wr_req_held : assert (!$past(wr_req && !wr_gnt) || wr_req);
      a_wr_payload_stable :
      assert (!$past(
          wr_req && !wr_gnt
      ) || ({wr_addr, wr_data, wr_illegal, wr_last} == $past(
          {wr_addr, wr_data, wr_illegal, wr_last}
      )));
      a_done_after_last : assert (!$past(fv_wr_post && wr_last) || (done_valid && !done_error));
    end
  end

endmodule
