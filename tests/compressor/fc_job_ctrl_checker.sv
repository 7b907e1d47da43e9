// fc_job_ctrl_checker.sv: bound checker of fc_job_ctrl's ports, written from the specification.
// It restates as concurrent SVA, for Verilator, the properties that formal/compressor proves,
// and checks as assertions what those proofs assume of the neighbouring units.
// fc_job_ctrl_checker: its own model of the Job model (slot, active job, descriptor
// check, done), compared with the unit's outputs.
module fc_job_ctrl_checker #(
    parameter integer ADDR_W = 10
) (
    input logic              clk,
    input logic              rst_n,
    input logic              job_valid,
    input logic              job_ready,
    input logic [       1:0] job_mode,
    input logic [ADDR_W-1:0] job_src_addr,
    input logic [ADDR_W-1:0] job_dst_addr,
    input logic [  ADDR_W:0] job_count,
    input logic              done_valid,
    input logic              done_illegal,
    input logic              done_error,
    input logic              busy,
    input logic              jc_rd_want,
    input logic [ADDR_W-1:0] jc_rd_addr,
    input logic [       1:0] jc_mode,
    input logic [ADDR_W-1:0] jc_wr_addr,
    input logic              jc_wr_last,
    input logic              fe_rd_issue,
    input logic              st_take,
    input logic              st_done,
    input logic              st_done_last,
    input logic              st_done_illegal
);
  `include "fc_defs.vh"

  localparam [ADDR_W:0] MAX_COUNT = {1'b1, {ADDR_W{1'b0}}};
  localparam [ADDR_W:0] COUNT_ZERO = {(ADDR_W + 1) {1'b0}};

  // Reset pulse stretch, as in the other checkers.
  logic              jk_rst_hit_q;
  logic              jk_rst_hit2_q;
  logic              jk_off;
  logic              jk_up_q;

  logic              jk_slot_q;
  logic [       1:0] jk_slot_mode_q;
  logic [ADDR_W-1:0] jk_slot_src_q;
  logic [ADDR_W-1:0] jk_slot_dst_q;
  logic [  ADDR_W:0] jk_slot_count_q;
  logic              jk_act_q;
  logic [       1:0] jk_act_mode_q;
  logic [ADDR_W-1:0] jk_act_src_q;
  logic [ADDR_W-1:0] jk_act_dst_q;
  logic [  ADDR_W:0] jk_act_len_q;
  logic              jk_act_error_q;
  logic              jk_act_no_xfer_q;
  logic              jk_act_illegal_q;
  logic [  ADDR_W:0] jk_issued_q;
  logic [  ADDR_W:0] jk_taken_q;
  logic              jk_due_q;
  logic              jk_due_error_q;
  logic              jk_due_illegal_q;
  // The store's byte register as job control sees it.
  logic              jk_st_full_q;
  logic              jk_st_last_q;

  logic              jk_accept;
  logic              jk_finish;
  logic              jk_free;
  logic              jk_act_slot;
  logic              jk_act_port;
  logic [       1:0] jk_new_mode;
  logic [  ADDR_W:0] jk_new_count;
  logic              jk_new_error;
  logic              jk_new_no_xfer;

  assign jk_accept      = job_valid && job_ready;
  assign jk_finish      = jk_act_q && (jk_act_no_xfer_q || (st_done && st_done_last));
  assign jk_free        = !jk_act_q || jk_finish;
  assign jk_act_slot    = jk_free && jk_slot_q;
  assign jk_act_port    = jk_free && !jk_slot_q && jk_accept;
  assign jk_new_mode    = jk_act_slot ? jk_slot_mode_q : job_mode;
  assign jk_new_count   = jk_act_slot ? jk_slot_count_q : job_count;
  assign jk_new_error   = (jk_new_mode == FC_MODE_RSVD) || (jk_new_count > MAX_COUNT);
  assign jk_new_no_xfer = jk_new_error || (jk_new_count == COUNT_ZERO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jk_slot_q        <= 1'b0;
      jk_act_q         <= 1'b0;
      jk_act_illegal_q <= 1'b0;
      jk_issued_q      <= COUNT_ZERO;
      jk_taken_q       <= COUNT_ZERO;
      jk_due_q         <= 1'b0;
      jk_due_error_q   <= 1'b0;
      jk_due_illegal_q <= 1'b0;
      jk_st_full_q     <= 1'b0;
      jk_st_last_q     <= 1'b0;
      jk_up_q          <= 1'b0;
    end else begin
      jk_up_q          <= 1'b1;
      jk_due_q         <= jk_finish;
      jk_due_error_q   <= jk_finish && jk_act_error_q;
      jk_due_illegal_q <= jk_finish && (jk_act_illegal_q || st_done_illegal);
      if (jk_accept && !jk_act_port) begin
        jk_slot_q       <= 1'b1;
        jk_slot_mode_q  <= job_mode;
        jk_slot_src_q   <= job_src_addr;
        jk_slot_dst_q   <= job_dst_addr;
        jk_slot_count_q <= job_count;
      end else if (jk_act_slot) begin
        jk_slot_q <= 1'b0;
      end
      if (jk_act_slot || jk_act_port) begin
        jk_act_q         <= 1'b1;
        jk_act_mode_q    <= jk_new_mode;
        jk_act_src_q     <= jk_act_slot ? jk_slot_src_q : job_src_addr;
        jk_act_dst_q     <= jk_act_slot ? jk_slot_dst_q : job_dst_addr;
        jk_act_len_q     <= jk_new_error ? COUNT_ZERO : jk_new_count;
        jk_act_error_q   <= jk_new_error;
        jk_act_no_xfer_q <= jk_new_no_xfer;
        jk_act_illegal_q <= 1'b0;
        jk_issued_q      <= COUNT_ZERO;
        jk_taken_q       <= COUNT_ZERO;
      end else begin
        if (jk_finish) jk_act_q <= 1'b0;
        if (st_done_illegal) jk_act_illegal_q <= 1'b1;
        if (fe_rd_issue) jk_issued_q <= jk_issued_q + 1'b1;
        if (st_take) jk_taken_q <= jk_taken_q + 1'b1;
      end
      if (st_take) begin
        jk_st_full_q <= 1'b1;
        jk_st_last_q <= (jk_taken_q + 1'b1) == jk_act_len_q;
      end else if (st_done) begin
        jk_st_full_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jk_rst_hit_q  <= 1'b1;
      jk_rst_hit2_q <= 1'b1;
    end else begin
      jk_rst_hit_q  <= 1'b0;
      jk_rst_hit2_q <= jk_rst_hit_q;
    end
  end

  assign jk_off = !rst_n || jk_rst_hit_q || jk_rst_hit2_q;

  // What the formal harness assumes of fetch and store, checked here.
  a_env_issue :
  assert property (@(posedge clk) disable iff (jk_off) fe_rd_issue |-> jc_rd_want)
  else $error("fc_job_ctrl_checker: a_env_issue: read issued without jc_rd_want");

  a_env_take :
  assert property (@(posedge clk) disable iff (jk_off) st_take |-> jk_act_q && !jk_act_no_xfer_q &&
      jk_taken_q < jk_issued_q && (!jk_st_full_q || st_done))
  else $error("fc_job_ctrl_checker: a_env_take: byte taken without a word read or a free store");

  a_env_done :
  assert property (@(posedge clk) disable iff (jk_off) (!st_done || jk_st_full_q) &&
      st_done_last == (st_done && jk_st_last_q) && (!st_done_illegal || st_done))
  else $error("fc_job_ctrl_checker: a_env_done: posted-write report without a byte or wrong last");

  a_ready_slot :
  assert property (@(posedge clk) disable iff (jk_off) job_ready |-> !jk_slot_q)
  else $error("fc_job_ctrl_checker: a_ready_slot: job_ready high while the slot is full");

  a_ready_free :
  assert property (@(posedge clk) disable iff (jk_off) jk_up_q |-> job_ready == !jk_slot_q)
  else $error("fc_job_ctrl_checker: a_ready_free: job_ready low with the slot free");

  a_busy :
  assert property (@(posedge clk) disable iff (jk_off) busy == (jk_act_q || jk_slot_q))
  else $error("fc_job_ctrl_checker: a_busy: busy disagrees with the active job and the slot");

  // One done per accepted job, in order, in the cycle after it finishes.
  a_done_once :
  assert property (@(posedge clk) disable iff (jk_off) done_valid == jk_due_q)
  else $error("fc_job_ctrl_checker: a_done_once: done_valid not once per finished job");

  a_done_status :
  assert property (@(posedge clk) disable iff (jk_off) done_valid |-> done_error == jk_due_error_q &&
      done_illegal == jk_due_illegal_q)
  else $error("fc_job_ctrl_checker: a_done_status: done status is not the job's own");

  a_done_status_low :
  assert property (@(posedge clk) disable iff (jk_off) !done_valid |-> !done_error && !done_illegal)
  else $error("fc_job_ctrl_checker: a_done_status_low: status high without done_valid");

  a_no_xfer_quiet :
  assert property (@(posedge clk) disable iff (jk_off) jk_act_q && jk_act_no_xfer_q |-> !jc_rd_want)
  else $error("fc_job_ctrl_checker: a_no_xfer_quiet: a rejected or empty job asks for a read");

  a_rd_want :
  assert property (@(posedge clk) disable iff (jk_off) jc_rd_want == (jk_act_q && jk_issued_q !=
      jk_act_len_q))
  else $error("fc_job_ctrl_checker: a_rd_want: jc_rd_want disagrees with the words left");

  a_rd_addr :
  assert property (@(posedge clk) disable iff (jk_off) jc_rd_want |-> jc_rd_addr == jk_act_src_q +
      jk_issued_q[ADDR_W-1:0])
  else $error("fc_job_ctrl_checker: a_rd_addr: read address is not source plus words issued");

  a_rd_count :
  assert property (@(posedge clk) disable iff (jk_off) jk_act_q |-> jk_issued_q <= jk_act_len_q)
  else $error("fc_job_ctrl_checker: a_rd_count: more reads issued than the job's count");

  a_wr_addr :
  assert property (@(posedge clk) disable iff (jk_off) jk_act_q && !jk_act_no_xfer_q |->
      jc_wr_addr == jk_act_dst_q + jk_taken_q[ADDR_W-1:0] && jc_wr_last == ((jk_taken_q + 1'b1) ==
      jk_act_len_q))
  else $error("fc_job_ctrl_checker: a_wr_addr: write address or last flag wrong for the byte");

  a_mode_held :
  assert property (@(posedge clk) disable iff (jk_off) jk_act_q |-> jc_mode == jk_act_mode_q)
  else $error("fc_job_ctrl_checker: a_mode_held: jc_mode changed within the job");

endmodule
