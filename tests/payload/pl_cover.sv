// pl_cover.sv: cover properties of the payload's test plan, one label each, seen from the
// top-level nets of fast_payload that the bind names ("Unit interfaces"). Bound by
// pl_cover_bind.sv, compiled in Verilator builds only; a point counts when it is hit in any test.
module pl_cover #(
    parameter integer NUM_CH = 16,
    parameter integer CODE_DEPTH = 512
) (
    input logic        clk,
    input logic        rs_rst_n,
    input logic        enable,
    input logic        cb_wr_req,
    input logic        fc_rd_req,
    input logic        js_start,
    input logic        pk_commit,
    input logic        cf_out_valid,
    input logic        ff_in_ready,
    input logic [15:0] cf_level,
    input logic        dump_valid,
    input logic        dump_avg,
    input logic [15:0] packets_dropped,
    input logic [15:0] collisions,
    input logic [15:0] fifo_high_water,
    input logic        busy
);
  localparam integer PKT_LEN = NUM_CH + 8;

  logic cv_run_q;  // from a start to its commit
  // Not reset: it keeps the last edge's busy into the first edge of a reset.
  logic cv_busy_prev_q;
  logic cv_off;

  assign cv_off = !rs_rst_n;

  always @(posedge clk) cv_busy_prev_q <= busy;

  always @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) cv_run_q <= 1'b0;
    else if (js_start) cv_run_q <= 1'b1;
    else if (pk_commit) cv_run_q <= 1'b0;
  end

  // A read that waits for the counter bank's writes.
  cp_read_waits_for_write :
  cover property (@(posedge clk) disable iff (cv_off) fc_rd_req && cb_wr_req);

  cp_dump_with_averages :
  cover property (@(posedge clk) disable iff (cv_off) dump_valid && dump_avg);

  // The next job starts at the edge after a commit.
  cp_back_to_back_jobs :
  cover property (@(posedge clk) disable iff (cv_off) pk_commit ##2 js_start);

  cp_job_dropped :
  cover property (@(posedge clk) disable iff (cv_off) packets_dropped != $past(packets_dropped));

  // No room for a packet: the FIFO holds more than CODE_DEPTH - PKT_LEN bytes.
  cp_fifo_no_room :
  cover property (@(posedge clk) disable iff (cv_off) 32'(cf_level) > CODE_DEPTH - PKT_LEN);

  cp_collision_counted :
  cover property (@(posedge clk) disable iff (cv_off) collisions != $past(collisions));

  // A job rejected by the compressor (fc_done_error) is reached only in the reject build, whose
  // runs make coverage does not read; pl_error requires it there.

  cp_enable_low_job_running :
  cover property (@(posedge clk) disable iff (cv_off) !enable && cv_run_q);

  cp_enable_low_at_dump :
  cover property (@(posedge clk) disable iff (cv_off) !enable && dump_valid);

  // A data slot with the FIFO empty: fill between packets.
  cp_fill_slot :
  cover property (@(posedge clk) disable iff (cv_off) ff_in_ready && !cf_out_valid);

  cp_byte_taken :
  cover property (@(posedge clk) disable iff (cv_off) ff_in_ready && cf_out_valid);

  cp_high_water_two_packets :
  cover property (@(posedge clk) disable iff (cv_off) 32'(fifo_high_water) >= 2 * PKT_LEN);

  // Reset that arrives while a job waits or runs: busy as sampled at the edge before.
  cp_reset_while_busy :
  cover property (@(posedge clk) !rs_rst_n && cv_busy_prev_q);

endmodule
