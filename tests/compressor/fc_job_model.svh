// fc_job_model.svh: model of the specification's Job model (slot, active job, descriptor check,
// done), from fc_job_ctrl's port names and ADDR_W. Included in the module bodies of
// formal/compressor/fc_formal_job_ctrl.sv and tests/compressor/fc_job_ctrl_checker.sv, after
// fc_defs.vh, so that the proof and the simulation checker compare the unit with one model.

localparam [ADDR_W:0] JM_MAX_COUNT = {1'b1, {ADDR_W{1'b0}}};
localparam [ADDR_W:0] JM_COUNT_ZERO = {(ADDR_W + 1) {1'b0}};

// Waiting descriptor, active job, and the done due after a finish.
logic              jm_slot_q;
logic [       1:0] jm_slot_mode_q;
logic [ADDR_W-1:0] jm_slot_src_q;
logic [ADDR_W-1:0] jm_slot_dst_q;
logic [  ADDR_W:0] jm_slot_count_q;
logic              jm_act_q;
logic [       1:0] jm_act_mode_q;
logic [ADDR_W-1:0] jm_act_src_q;
logic [ADDR_W-1:0] jm_act_dst_q;
logic [  ADDR_W:0] jm_act_len_q;
logic              jm_act_error_q;
logic              jm_act_no_xfer_q;
logic              jm_act_illegal_q;
logic [  ADDR_W:0] jm_issued_q;
logic [  ADDR_W:0] jm_taken_q;
logic              jm_due_q;
logic              jm_due_error_q;
logic              jm_due_illegal_q;
// The store's byte register as job control sees it.
logic              jm_st_full_q;
logic              jm_st_last_q;
// High from the first clock edge out of reset on.
logic              jm_up_q;

logic              jm_accept;
logic              jm_finish;
logic              jm_free;
logic              jm_act_slot;
logic              jm_act_port;
logic [       1:0] jm_new_mode;
logic [  ADDR_W:0] jm_new_count;
logic              jm_new_error;
logic              jm_new_no_xfer;

assign jm_accept      = job_valid && job_ready;
assign jm_finish      = jm_act_q && (jm_act_no_xfer_q || (st_done && st_done_last));
assign jm_free        = !jm_act_q || jm_finish;
assign jm_act_slot    = jm_free && jm_slot_q;
assign jm_act_port    = jm_free && !jm_slot_q && jm_accept;
assign jm_new_mode    = jm_act_slot ? jm_slot_mode_q : job_mode;
assign jm_new_count   = jm_act_slot ? jm_slot_count_q : job_count;
// Checks at activation: reserved mode or a count above 2^ADDR_W is rejected.
assign jm_new_error   = (jm_new_mode == FC_MODE_RSVD) || (jm_new_count > JM_MAX_COUNT);
assign jm_new_no_xfer = jm_new_error || (jm_new_count == JM_COUNT_ZERO);

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    jm_slot_q        <= 1'b0;
    jm_act_q         <= 1'b0;
    jm_act_illegal_q <= 1'b0;
    jm_issued_q      <= JM_COUNT_ZERO;
    jm_taken_q       <= JM_COUNT_ZERO;
    jm_due_q         <= 1'b0;
    jm_due_error_q   <= 1'b0;
    jm_due_illegal_q <= 1'b0;
    jm_st_full_q     <= 1'b0;
    jm_st_last_q     <= 1'b0;
    jm_up_q          <= 1'b0;
  end else begin
    jm_up_q          <= 1'b1;
    jm_due_q         <= jm_finish;
    jm_due_error_q   <= jm_finish && jm_act_error_q;
    jm_due_illegal_q <= jm_finish && (jm_act_illegal_q || st_done_illegal);
    if (jm_accept && !jm_act_port) begin
      jm_slot_q       <= 1'b1;
      jm_slot_mode_q  <= job_mode;
      jm_slot_src_q   <= job_src_addr;
      jm_slot_dst_q   <= job_dst_addr;
      jm_slot_count_q <= job_count;
    end else if (jm_act_slot) begin
      jm_slot_q <= 1'b0;
    end
    if (jm_act_slot || jm_act_port) begin
      jm_act_q         <= 1'b1;
      jm_act_mode_q    <= jm_new_mode;
      jm_act_src_q     <= jm_act_slot ? jm_slot_src_q : job_src_addr;
      jm_act_dst_q     <= jm_act_slot ? jm_slot_dst_q : job_dst_addr;
      jm_act_len_q     <= jm_new_error ? JM_COUNT_ZERO : jm_new_count;
      jm_act_error_q   <= jm_new_error;
      jm_act_no_xfer_q <= jm_new_no_xfer;
      jm_act_illegal_q <= 1'b0;
      jm_issued_q      <= JM_COUNT_ZERO;
      jm_taken_q       <= JM_COUNT_ZERO;
    end else begin
      if (jm_finish) jm_act_q <= 1'b0;
      if (st_done_illegal) jm_act_illegal_q <= 1'b1;
      if (fe_rd_issue) jm_issued_q <= jm_issued_q + 1'b1;
      if (st_take) jm_taken_q <= jm_taken_q + 1'b1;
    end
    if (st_take) begin
      jm_st_full_q <= 1'b1;
      jm_st_last_q <= (jm_taken_q + 1'b1) == jm_act_len_q;
    end else if (st_done) begin
      jm_st_full_q <= 1'b0;
    end
  end
end
