// fc_port_checker.sv: bound checker for the fast_compressor ports, written from
// the specification; it counts jobs, dones, reads and writes from the ports
// alone. Source-side faults (stray rd_valid, unstable job offer) are reported
// with $warning and counted, never assumed away.
module fc_port_checker #(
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
    input logic              rd_req,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              rd_gnt,
    input logic [      15:0] rd_data,
    input logic              rd_valid,
    input logic              wr_req,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [       7:0] wr_data,
    input logic              wr_illegal,
    input logic              wr_last,
    input logic              wr_gnt
);
  `include "fc_defs.vh"

  // A reset pulse that falls and rises between two clock edges is not seen at
  // either edge; these flops stretch it so that an attempt spanning the pulse
  // is disabled as the reset requires.
  logic pc_rst_hit_q;
  logic pc_rst_hit2_q;
  logic pc_off;

  localparam integer CNT_W = 32;
  localparam integer JOB_W = ADDR_W + 2;
  localparam integer FIELD_W = FC_MODE_W + 3 * ADDR_W + 1;

  logic               pc_job_take;
  logic               pc_rd_post;
  logic               pc_rd_return;
  logic               pc_wr_post;
  logic [  CNT_W-1:0] pc_jobs_q;
  logic [  CNT_W-1:0] pc_dones_q;
  logic [  CNT_W-1:0] pc_jobs_open;
  logic [        1:0] pc_rd_out_q;
  // Reads returned and writes posted in the job now in the datapath; a posted
  // last write closes the job, and the next read opens another.
  logic [  JOB_W-1:0] pc_job_rd_q;
  logic [  JOB_W-1:0] pc_job_wr_q;
  logic               pc_job_illegal_q;
  logic               pc_rd_first_q;
  logic [ ADDR_W-1:0] pc_rd_prev_addr_q;
  logic               pc_wr_first_q;
  logic [ ADDR_W-1:0] pc_wr_prev_addr_q;
  logic               pc_job_wait_q;
  logic [FIELD_W-1:0] pc_job_fields_q;
  logic [FIELD_W-1:0] pc_job_fields;
  // Reported source-side events, readable by a test through the bind instance.
  logic [  CNT_W-1:0] pc_stray_rd_valid_cnt_q;
  logic [  CNT_W-1:0] pc_job_unstable_cnt_q;
  // Declared with a value so that the first clock edge of a run that starts
  // in reset is not checked against flops the reset has not reached yet.
  logic               pc_rst_prev_q = 1'b0;

  assign pc_job_take   = job_valid && job_ready;
  assign pc_rd_post    = rd_req && rd_gnt;
  // An answer counts for the read granted in the same cycle (latency 0) or for the one
  // outstanding; any other rd_valid is stray.
  assign pc_rd_return  = rd_valid && (pc_rd_out_q != 2'd0 || pc_rd_post);
  assign pc_wr_post    = wr_req && wr_gnt;
  assign pc_jobs_open  = pc_jobs_q - pc_dones_q;
  assign pc_job_fields = {job_mode, job_src_addr, job_dst_addr, job_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_jobs_q               <= {CNT_W{1'b0}};
      pc_dones_q              <= {CNT_W{1'b0}};
      pc_rd_out_q             <= 2'd0;
      pc_job_rd_q             <= {JOB_W{1'b0}};
      pc_job_wr_q             <= {JOB_W{1'b0}};
      pc_job_illegal_q        <= 1'b0;
      pc_rd_first_q           <= 1'b1;
      pc_rd_prev_addr_q       <= {ADDR_W{1'b0}};
      pc_wr_first_q           <= 1'b1;
      pc_wr_prev_addr_q       <= {ADDR_W{1'b0}};
      pc_job_wait_q           <= 1'b0;
      pc_job_fields_q         <= {FIELD_W{1'b0}};
      pc_stray_rd_valid_cnt_q <= {CNT_W{1'b0}};
      pc_job_unstable_cnt_q   <= {CNT_W{1'b0}};
    end else begin
      if (pc_job_take) pc_jobs_q <= pc_jobs_q + 1'b1;
      if (done_valid) pc_dones_q <= pc_dones_q + 1'b1;
      if (pc_rd_post && !pc_rd_return && (pc_rd_out_q != 2'd3)) pc_rd_out_q <= pc_rd_out_q + 2'd1;
      if (!pc_rd_post && pc_rd_return) pc_rd_out_q <= pc_rd_out_q - 2'd1;
      if (rd_valid && !pc_rd_return) begin
        pc_stray_rd_valid_cnt_q <= pc_stray_rd_valid_cnt_q + 1'b1;
        // The first few are printed; the rest are counted and summed up at the end.
        if (pc_stray_rd_valid_cnt_q < 4)
          $warning("fc_port_checker: stray rd_valid, no read granted or outstanding (reported)");
      end
      if (pc_rd_post) begin
        pc_rd_first_q     <= 1'b0;
        pc_rd_prev_addr_q <= rd_addr;
      end
      if (pc_wr_post && wr_last) begin
        pc_job_rd_q      <= {JOB_W{1'b0}};
        pc_job_wr_q      <= {JOB_W{1'b0}};
        pc_job_illegal_q <= 1'b0;
        pc_rd_first_q    <= 1'b1;
        pc_wr_first_q    <= 1'b1;
      end else begin
        if (pc_rd_return) pc_job_rd_q <= pc_job_rd_q + 1'b1;
        if (pc_wr_post) begin
          pc_job_wr_q       <= pc_job_wr_q + 1'b1;
          pc_job_illegal_q  <= pc_job_illegal_q || wr_illegal;
          pc_wr_first_q     <= 1'b0;
          pc_wr_prev_addr_q <= wr_addr;
        end
      end
      if (pc_job_wait_q && !job_valid) begin
        pc_job_unstable_cnt_q <= pc_job_unstable_cnt_q + 1'b1;
        $warning("fc_port_checker: job_valid withdrawn before job_ready (reported)");
      end else if (pc_job_wait_q && (pc_job_fields != pc_job_fields_q)) begin
        pc_job_unstable_cnt_q <= pc_job_unstable_cnt_q + 1'b1;
        $warning("fc_port_checker: job fields changed while valid and not ready (reported)");
      end
      pc_job_wait_q   <= job_valid && !job_ready;
      pc_job_fields_q <= pc_job_fields;
    end
  end

  always @(posedge clk) begin
    pc_rst_prev_q <= !rst_n;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_rst_hit_q  <= 1'b1;
      pc_rst_hit2_q <= 1'b1;
    end else begin
      pc_rst_hit_q  <= 1'b0;
      pc_rst_hit2_q <= pc_rst_hit_q;
    end
  end

  assign pc_off = !rst_n || pc_rst_hit_q || pc_rst_hit2_q;

  a_rd_req_held :
  assert property (@(posedge clk) disable iff (pc_off) rd_req && !rd_gnt |=> rd_req)
  else $error("fc_port_checker: a_rd_req_held: rd_req withdrawn before its grant");

  a_rd_addr_stable :
  assert property (@(posedge clk) disable iff (pc_off) rd_req && !rd_gnt |=> $stable(rd_addr))
  else $error("fc_port_checker: a_rd_addr_stable: rd_addr changed before its grant");

  // The fetch raises a request only with no read outstanding, so at most one read is in
  // flight: a read answered in its grant cycle leaves none outstanding.
  a_rd_one_outstanding :
  assert property (@(posedge clk) disable iff (pc_off) rd_req |-> pc_rd_out_q == 2'd0)
  else $error("fc_port_checker: a_rd_one_outstanding: read requested with a read outstanding");

  a_rd_one_in_flight :
  assert property (@(posedge clk) disable iff (pc_off) pc_rd_out_q <= 2'd1)
  else $error("fc_port_checker: a_rd_one_in_flight: more than one read granted and not answered");

  a_rd_addr_step :
  assert property (@(posedge clk) disable iff (pc_off) pc_rd_post && !pc_rd_first_q |-> rd_addr ==
      pc_rd_prev_addr_q + 1'b1)
  else $error("fc_port_checker: a_rd_addr_step: read address did not advance by one in the job");

  a_wr_req_held :
  assert property (@(posedge clk) disable iff (pc_off) wr_req && !wr_gnt |=> wr_req)
  else $error("fc_port_checker: a_wr_req_held: wr_req withdrawn before its grant");

  a_wr_payload_stable :
  assert property (@(posedge clk) disable iff (pc_off) wr_req && !wr_gnt |=> $stable(
      {wr_addr, wr_data, wr_illegal, wr_last}
  ))
  else
    $error("fc_port_checker: a_wr_payload_stable: write address or payload changed before grant");

  a_wr_addr_step :
  assert property (@(posedge clk) disable iff (pc_off) pc_wr_post && !pc_wr_first_q |-> wr_addr ==
      pc_wr_prev_addr_q + 1'b1)
  else $error("fc_port_checker: a_wr_addr_step: write address did not advance by one in the job");

  a_wr_has_word :
  assert property (@(posedge clk) disable iff (pc_off) pc_wr_post |-> pc_job_wr_q < pc_job_rd_q)
  else $error("fc_port_checker: a_wr_has_word: write posted with no word returned for it");

  // At the last write every word of the job has been returned and written.
  a_wr_last_closes :
  assert property (@(posedge clk) disable iff (pc_off) pc_wr_post && wr_last |->
      pc_job_wr_q + 1'b1 == pc_job_rd_q && pc_rd_out_q == 2'd0)
  else $error("fc_port_checker: a_wr_last_closes: last write with words of the job unwritten");

  a_done_after_last :
  assert property (@(posedge clk) disable iff (pc_off) pc_wr_post && wr_last |=> done_valid &&
      !done_error && done_illegal == $past(
      pc_job_illegal_q || wr_illegal
  ))
  else $error("fc_port_checker: a_done_after_last: no done, or wrong status, after the last write");

  a_done_status_low :
  assert property (@(posedge clk) disable iff (pc_off) !done_valid |-> !done_illegal && !done_error)
  else $error("fc_port_checker: a_done_status_low: done_illegal or done_error without done_valid");

  a_done_has_job :
  assert property (@(posedge clk) disable iff (pc_off) done_valid |-> pc_jobs_open != {CNT_W{1'b0}})
  else $error("fc_port_checker: a_done_has_job: more dones than accepted jobs");

  // Two dones in a row need two jobs open; with one open the pulse is one cycle.
  a_done_pulse :
  assert property (@(posedge clk) disable iff (pc_off) done_valid && pc_jobs_open == 1 |=>
      !done_valid)
  else $error("fc_port_checker: a_done_pulse: done_valid longer than one cycle");

  a_idle_all_done :
  assert property (@(posedge clk) disable iff (pc_off) !busy |-> pc_jobs_open == {
      {(CNT_W - 1) {1'b0}}, done_valid
  })
  else $error("fc_port_checker: a_idle_all_done: busy low with an accepted job not done");

  a_job_ready_reset :
  assert property (@(posedge clk) !rst_n && pc_rst_prev_q |-> !job_ready)
  else $error("fc_port_checker: a_job_ready_reset: job_ready high in reset");

  a_outputs_reset :
  assert property (@(posedge clk) !rst_n && pc_rst_prev_q |-> {
      done_valid,
      done_illegal,
      done_error,
      busy,
      rd_req,
      rd_addr,
      wr_req,
      wr_addr,
      wr_data,
      wr_illegal,
      wr_last
  } == '0)
  else $error("fc_port_checker: a_outputs_reset: an output is not at its reset value in reset");

  // A two-state simulator never sees X; the check stands for four-state tools.
  a_known :
  assert property (@(posedge clk) disable iff (pc_off) !$isunknown(
      {
        job_ready,
        done_valid,
        done_illegal,
        done_error,
        busy,
        rd_req,
        rd_addr,
        wr_req,
        wr_addr,
        wr_data,
        wr_illegal,
        wr_last
      }
  ))
  else $error("fc_port_checker: a_known: X on an output after reset");

  final begin
    if (pc_stray_rd_valid_cnt_q != 0)
      $display("fc_port_checker: %0d stray rd_valid reported", pc_stray_rd_valid_cnt_q);
    if (pc_job_unstable_cnt_q != 0)
      $display("fc_port_checker: %0d unstable job offers reported", pc_job_unstable_cnt_q);
  end

endmodule
