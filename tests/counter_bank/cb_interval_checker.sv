// cb_interval_checker.sv: bound checker for the interval timing ("Intervals", "Enable",
// "Sequence number and averaging period"): boundaries only while running, timer boundaries
// exactly L edges apart, strobe boundaries one edge after the strobe, the sequence number, and
// the period position against N.
module cb_interval_checker (
    input logic        clk,
    input logic        rs_rst_n,
    input logic        enable,
    input logic        intv_strobe,
    input logic [23:0] intv_len,
    input logic [ 4:0] avg_len,
    input logic        iv_run,
    input logic        iv_bnd,
    input logic [15:0] iv_seq,
    input logic        iv_first,
    input logic        iv_last
);
  logic        ic_timer_q;
  logic [24:0] ic_left_q;  // edges to the timer boundary, counting this one
  logic [ 3:0] ic_pos_q;  // position of the open interval in its period, from 0
  logic [ 3:0] ic_last_q;  // N - 1 of the period
  logic        ic_strobe_q;  // a strobe sampled at a counting edge of the open interval
  logic        ic_armed_q;
  logic        ic_enable_q;  // enable as sampled at the last edge
  logic        ic_open;  // this edge opens an interval: Ee or a boundary
  logic [ 3:0] ic_n_last;

  // N - 1 as the specification takes avg_len: 0 as 1, 17 to 31 as 16.
  assign ic_n_last = (avg_len == 5'd0) ? 4'd0 : (avg_len > 5'd16) ? 4'd15 : 4'(avg_len - 5'd1);
  assign ic_open   = (!iv_run && enable) || iv_bnd;

  always @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      ic_timer_q  <= 1'b0;
      ic_left_q   <= '0;
      ic_pos_q    <= '0;
      ic_last_q   <= '0;
      ic_strobe_q <= 1'b0;
      ic_armed_q  <= 1'b0;
      ic_enable_q <= 1'b0;
    end else begin
      ic_armed_q  <= 1'b1;
      ic_enable_q <= enable;
      if (ic_open) begin
        ic_timer_q <= (intv_len != 24'd0);
        // From Ee the first boundary is L + 1 edges on; from a boundary, L edges.
        ic_left_q  <= iv_bnd ? {1'b0, intv_len} : {1'b0, intv_len} + 25'd1;
      end else if (ic_left_q != 25'd0) begin
        ic_left_q <= ic_left_q - 25'd1;
      end
      ic_strobe_q <= iv_run && enable && intv_strobe && (iv_bnd ? (intv_len == 24'd0) :
          !ic_timer_q);
      if (!iv_run && enable) begin
        ic_pos_q  <= '0;
        ic_last_q <= ic_n_last;
      end else if (iv_bnd) begin
        if (ic_pos_q == ic_last_q) begin
          ic_pos_q  <= '0;
          ic_last_q <= ic_n_last;
        end else begin
          ic_pos_q <= ic_pos_q + 4'd1;
        end
      end
    end
  end

  // Running from the edge after enable is sampled high, stopped from the edge after it is low.
  a_run :
  assert property (@(posedge clk) disable iff (!rs_rst_n || !ic_armed_q) iv_run == ic_enable_q)
  else $error("cb_interval_checker: a_run: iv_run does not follow enable by one edge");

  a_bnd_running :
  assert property (@(posedge clk) disable iff (!rs_rst_n) iv_bnd |-> iv_run)
  else $error("cb_interval_checker: a_bnd_running: boundary while stopped");

  a_timer_boundary :
  assert property (@(posedge clk) disable iff (!rs_rst_n || !ic_armed_q) iv_run && ic_timer_q |->
      iv_bnd == (ic_left_q == 25'd1))
  else $error("cb_interval_checker: a_timer_boundary: timer boundary not L edges after the last");

  a_strobe_boundary :
  assert property (@(posedge clk) disable iff (!rs_rst_n || !ic_armed_q) iv_run && !ic_timer_q |->
      iv_bnd == ic_strobe_q)
  else $error("cb_interval_checker: a_strobe_boundary: strobe boundary not one edge after it");

  a_seq_step :
  assert property (@(posedge clk) disable iff (!rs_rst_n) 1'b1 |=> iv_seq == ($past(
      iv_bnd
  ) ? $past(
      iv_seq
  ) + 16'd1 : $past(
      iv_seq
  )))
  else $error("cb_interval_checker: a_seq_step: sequence number not one per boundary");

  a_period_position :
  assert property (@(posedge clk) disable iff (!rs_rst_n || !ic_armed_q) iv_bnd |->
      iv_first == (ic_pos_q == 4'd0) && iv_last == (ic_pos_q == ic_last_q))
  else $error("cb_interval_checker: a_period_position: iv_first or iv_last disagrees with N");

endmodule
