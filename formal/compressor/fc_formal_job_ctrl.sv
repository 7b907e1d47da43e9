// fc_formal_job_ctrl.sv: formal harness for fc_job_ctrl from reset.
// The harness is its own model of the specification's Job model (slot, active
// job, descriptor check, done); fetch and store are free within their port rules.
module fc_formal_job_ctrl #(
    parameter integer ADDR_W = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire              job_valid,
    input wire [       1:0] job_mode,
    input wire [ADDR_W-1:0] job_src_addr,
    input wire [ADDR_W-1:0] job_dst_addr,
    input wire [  ADDR_W:0] job_count,
    input wire              fe_rd_issue,
    input wire              st_take,
    input wire              st_done,
    input wire              st_done_last,
    input wire              st_done_illegal
);
  `include "fc_defs.vh"

  localparam [ADDR_W:0] FV_MAX_COUNT = {1'b1, {ADDR_W{1'b0}}};

  wire              job_ready;
  wire              done_valid;
  wire              done_illegal;
  wire              done_error;
  wire              busy;
  wire              jc_rd_want;
  wire [ADDR_W-1:0] jc_rd_addr;
  wire [       1:0] jc_mode;
  wire [ADDR_W-1:0] jc_wr_addr;
  wire              jc_wr_last;

  fc_job_ctrl #(
      .ADDR_W(ADDR_W)
  ) u_job_ctrl (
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

  // Model: waiting descriptor, active job, and the done due after a finish.
  reg               fv_slot_q;
  reg  [       1:0] fv_slot_mode_q;
  reg  [ADDR_W-1:0] fv_slot_src_q;
  reg  [ADDR_W-1:0] fv_slot_dst_q;
  reg  [  ADDR_W:0] fv_slot_count_q;
  reg               fv_act_q;
  reg  [       1:0] fv_act_mode_q;
  reg  [ADDR_W-1:0] fv_act_src_q;
  reg  [ADDR_W-1:0] fv_act_dst_q;
  reg  [  ADDR_W:0] fv_act_len_q;
  reg               fv_act_error_q;
  reg               fv_act_no_xfer_q;
  reg               fv_act_illegal_q;
  reg  [  ADDR_W:0] fv_issued_q;
  reg  [  ADDR_W:0] fv_taken_q;
  reg               fv_due_q;
  reg               fv_due_error_q;
  reg               fv_due_illegal_q;
  // The store's byte register as job control sees it.
  reg               fv_st_full_q;
  reg               fv_st_last_q;
  reg               fv_up_q;

  wire              fv_accept;
  wire              fv_finish;
  wire              fv_free;
  wire              fv_act_slot;
  wire              fv_act_port;
  wire [       1:0] fv_new_mode;
  wire [  ADDR_W:0] fv_new_count;
  wire              fv_new_error;
  wire              fv_new_no_xfer;

  assign fv_accept      = job_valid && job_ready;
  assign fv_finish      = fv_act_q && (fv_act_no_xfer_q || (st_done && st_done_last));
  assign fv_free        = !fv_act_q || fv_finish;
  assign fv_act_slot    = fv_free && fv_slot_q;
  assign fv_act_port    = fv_free && !fv_slot_q && fv_accept;
  assign fv_new_mode    = fv_act_slot ? fv_slot_mode_q : job_mode;
  assign fv_new_count   = fv_act_slot ? fv_slot_count_q : job_count;
  // Checks at activation: reserved mode or a count above 2^ADDR_W is rejected.
  assign fv_new_error   = (fv_new_mode == FC_MODE_RSVD) || (fv_new_count > FV_MAX_COUNT);
  assign fv_new_no_xfer = fv_new_error || (fv_new_count == {(ADDR_W + 1) {1'b0}});

  initial assume (!rst_n);
  // Fetch issues only on request; a byte needs a word of the job read and a free
  // store register; the store reports a posted write only while it holds a byte.
  always @* begin
    if (fe_rd_issue) assume (jc_rd_want);
    if (st_take)
      assume (fv_act_q && !fv_act_no_xfer_q && (fv_taken_q < fv_issued_q) &&
              (!fv_st_full_q || st_done));
    if (st_done) assume (fv_st_full_q);
    assume (st_done_last == (st_done && fv_st_last_q));
    if (st_done_illegal) assume (st_done);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_slot_q        <= 1'b0;
      fv_act_q         <= 1'b0;
      fv_act_illegal_q <= 1'b0;
      fv_issued_q      <= {(ADDR_W + 1) {1'b0}};
      fv_taken_q       <= {(ADDR_W + 1) {1'b0}};
      fv_due_q         <= 1'b0;
      fv_due_error_q   <= 1'b0;
      fv_due_illegal_q <= 1'b0;
      fv_st_full_q     <= 1'b0;
      fv_st_last_q     <= 1'b0;
      fv_up_q          <= 1'b0;
    end else begin
      fv_up_q          <= 1'b1;
      fv_due_q         <= fv_finish;
      fv_due_error_q   <= fv_finish && fv_act_error_q;
      fv_due_illegal_q <= fv_finish && (fv_act_illegal_q || st_done_illegal);
      if (fv_accept && !fv_act_port) begin
        fv_slot_q       <= 1'b1;
        fv_slot_mode_q  <= job_mode;
        fv_slot_src_q   <= job_src_addr;
        fv_slot_dst_q   <= job_dst_addr;
        fv_slot_count_q <= job_count;
      end else if (fv_act_slot) begin
        fv_slot_q <= 1'b0;
      end
      if (fv_act_slot || fv_act_port) begin
        fv_act_q         <= 1'b1;
        fv_act_mode_q    <= fv_new_mode;
        fv_act_src_q     <= fv_act_slot ? fv_slot_src_q : job_src_addr;
        fv_act_dst_q     <= fv_act_slot ? fv_slot_dst_q : job_dst_addr;
        fv_act_len_q     <= fv_new_error ? {(ADDR_W + 1) {1'b0}} : fv_new_count;
        fv_act_error_q   <= fv_new_error;
        fv_act_no_xfer_q <= fv_new_no_xfer;
        fv_act_illegal_q <= 1'b0;
        fv_issued_q      <= {(ADDR_W + 1) {1'b0}};
        fv_taken_q       <= {(ADDR_W + 1) {1'b0}};
      end else begin
        if (fv_finish) fv_act_q <= 1'b0;
        if (st_done_illegal) fv_act_illegal_q <= 1'b1;
        if (fe_rd_issue) fv_issued_q <= fv_issued_q + 1'b1;
        if (st_take) fv_taken_q <= fv_taken_q + 1'b1;
      end
      if (st_take) begin
        fv_st_full_q <= 1'b1;
        fv_st_last_q <= (fv_taken_q + 1'b1) == fv_act_len_q;
      end else if (st_done) begin
        fv_st_full_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_dones_in_a_row : cover (done_valid && fv_up_q && $past(done_valid));
      c_done_error : cover (done_valid && done_error);
      c_done_illegal : cover (done_valid && done_illegal);
      c_slot_full : cover (fv_act_q && fv_slot_q && !job_ready);
      c_longest_job : cover (fv_act_q && fv_act_len_q == FV_MAX_COUNT && st_done_last);
    end
    if (rst_n) begin
      a_ready_slot : assert (!job_ready || !fv_slot_q);
      a_busy : assert (busy == (fv_act_q || fv_slot_q));
      // One done per accepted job, in order, in the cycle after it finishes.
      a_done_once : assert (done_valid == fv_due_q);
      a_done_status :
      assert (!done_valid || (done_error == fv_due_error_q && done_illegal == fv_due_illegal_q));
      a_done_status_low : assert (done_valid || (!done_error && !done_illegal));
      // A rejected or empty job asks for no read (and so gets no byte).
      a_no_xfer_quiet : assert (!(fv_act_q && fv_act_no_xfer_q) || !jc_rd_want);
      a_rd_want : assert (jc_rd_want == (fv_act_q && fv_issued_q != fv_act_len_q));
      a_rd_addr : assert (!jc_rd_want || (jc_rd_addr == fv_act_src_q + fv_issued_q[ADDR_W-1:0]));
      a_rd_count : assert (!fv_act_q || (fv_issued_q <= fv_act_len_q));
      a_wr_addr :
      assert (!(fv_act_q && !fv_act_no_xfer_q) ||
              (jc_wr_addr == fv_act_dst_q + fv_taken_q[ADDR_W-1:0] &&
               jc_wr_last == ((fv_taken_q + 1'b1) == fv_act_len_q)));
      a_mode_held : assert (!fv_act_q || (jc_mode == fv_act_mode_q));
    end
    if (rst_n && fv_up_q) begin
      a_ready_free : assert (job_ready == !fv_slot_q);
    end
  end

endmodule
