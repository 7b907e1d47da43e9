// fc_job_ctrl_checker.sv: bound checker of fc_job_ctrl's ports, written from the specification.
// It restates as concurrent SVA, for Verilator, the properties that formal/compressor proves,
// and checks as assertions what those proofs assume of the neighbouring units.
// The Job model (slot, active job, descriptor check, done) that it compares with the unit's
// outputs is fc_job_model.svh, the one the formal harness reads.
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

  // Reset pulse stretch, as in the other checkers.
  logic jk_rst_hit_q;
  logic jk_rst_hit2_q;
  logic jk_off;

  // The Job model, shared with the formal harness: jm_* signals.
  `include "fc_job_model.svh"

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
  assert property (@(posedge clk) disable iff (jk_off) st_take |-> jm_act_q && !jm_act_no_xfer_q &&
      jm_taken_q < jm_issued_q && (!jm_st_full_q || st_done))
  else $error("fc_job_ctrl_checker: a_env_take: byte taken without a word read or a free store");

  a_env_done :
  assert property (@(posedge clk) disable iff (jk_off) (!st_done || jm_st_full_q) &&
      st_done_last == (st_done && jm_st_last_q) && (!st_done_illegal || st_done))
  else $error("fc_job_ctrl_checker: a_env_done: posted-write report without a byte or wrong last");

  a_ready_slot :
  assert property (@(posedge clk) disable iff (jk_off) job_ready |-> !jm_slot_q)
  else $error("fc_job_ctrl_checker: a_ready_slot: job_ready high while the slot is full");

  a_ready_free :
  assert property (@(posedge clk) disable iff (jk_off) jm_up_q |-> job_ready == !jm_slot_q)
  else $error("fc_job_ctrl_checker: a_ready_free: job_ready low with the slot free");

  a_busy :
  assert property (@(posedge clk) disable iff (jk_off) busy == (jm_act_q || jm_slot_q))
  else $error("fc_job_ctrl_checker: a_busy: busy disagrees with the active job and the slot");

  // One done per accepted job, in order, in the cycle after it finishes.
  a_done_once :
  assert property (@(posedge clk) disable iff (jk_off) done_valid == jm_due_q)
  else $error("fc_job_ctrl_checker: a_done_once: done_valid not once per finished job");

  a_done_status :
  assert property (@(posedge clk) disable iff (jk_off) done_valid |-> done_error == jm_due_error_q &&
      done_illegal == jm_due_illegal_q)
  else $error("fc_job_ctrl_checker: a_done_status: done status is not the job's own");

  a_done_status_low :
  assert property (@(posedge clk) disable iff (jk_off) !done_valid |-> !done_error && !done_illegal)
  else $error("fc_job_ctrl_checker: a_done_status_low: status high without done_valid");

  a_no_xfer_quiet :
  assert property (@(posedge clk) disable iff (jk_off) jm_act_q && jm_act_no_xfer_q |-> !jc_rd_want)
  else $error("fc_job_ctrl_checker: a_no_xfer_quiet: a rejected or empty job asks for a read");

  a_rd_want :
  assert property (@(posedge clk) disable iff (jk_off) jc_rd_want == (jm_act_q && jm_issued_q !=
      jm_act_len_q))
  else $error("fc_job_ctrl_checker: a_rd_want: jc_rd_want disagrees with the words left");

  a_rd_addr :
  assert property (@(posedge clk) disable iff (jk_off) jc_rd_want |-> jc_rd_addr == jm_act_src_q +
      jm_issued_q[ADDR_W-1:0])
  else $error("fc_job_ctrl_checker: a_rd_addr: read address is not source plus words issued");

  a_rd_count :
  assert property (@(posedge clk) disable iff (jk_off) jm_act_q |-> jm_issued_q <= jm_act_len_q)
  else $error("fc_job_ctrl_checker: a_rd_count: more reads issued than the job's count");

  a_wr_addr :
  assert property (@(posedge clk) disable iff (jk_off) jm_act_q && !jm_act_no_xfer_q |->
      jc_wr_addr == jm_act_dst_q + jm_taken_q[ADDR_W-1:0] && jc_wr_last == ((jm_taken_q + 1'b1) ==
      jm_act_len_q))
  else $error("fc_job_ctrl_checker: a_wr_addr: write address or last flag wrong for the byte");

  a_mode_held :
  assert property (@(posedge clk) disable iff (jk_off) jm_act_q |-> jc_mode == jm_act_mode_q)
  else $error("fc_job_ctrl_checker: a_mode_held: jc_mode changed within the job");

endmodule
