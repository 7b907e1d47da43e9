// cb_counter_checker.sv: bound checker for the counters and the snapshot bank ("Intervals",
// "Counters and accumulators"): saturation, one step per edge, restart at a boundary, the
// snapshot taken at the take edge and held from one take to the next.
module cb_counter_checker #(
    parameter integer NUM_CH = 16
) (
    input logic                 clk,
    input logic                 rs_rst_n,
    input logic [         13:0] cn_count_q[0:NUM_CH-1],
    input logic [   NUM_CH-1:0] ei_cnt_en,
    input logic                 iv_run,
    input logic                 iv_bnd,
    input logic                 dm_take,
    input logic [NUM_CH*14-1:0] cn_snap,
    input logic                 busy,
    input logic                 wr_req,
    input logic                 wr_gnt
);
  localparam logic [13:0] CNT_MAX = 14'h3fff;

  // Off in reset and at the first edge after it, where $past still reads the reset values.
  logic cc_armed_q;
  always @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) cc_armed_q <= 1'b0;
    else cc_armed_q <= 1'b1;
  end

  // A take while busy is only at a post (the dump checker holds it to the last one).
  a_take_with_boundary :
  assert property (@(posedge clk) disable iff (!rs_rst_n) dm_take |-> iv_bnd &&
      (!busy || (wr_req && wr_gnt)))
  else $error("cb_counter_checker: a_take_with_boundary: snapshot taken without a boundary");

  // The bank holds its words from one take to the next, so through the whole dump.
  a_snap_stable :
  assert property (@(posedge clk) disable iff (!rs_rst_n || !cc_armed_q) !$past(
      dm_take
  ) |-> $stable(
      cn_snap
  ))
  else $error("cb_counter_checker: a_snap_stable: snapshot bank changed without a take");

  // Each counter and its inputs as sampled at the last edge, for a next-state check.
  logic [NUM_CH*14-1:0] cc_count;
  logic [NUM_CH*14-1:0] cc_count_prev_q;
  logic [   NUM_CH-1:0] cc_en_prev_q;
  logic                 cc_run_prev_q;
  logic                 cc_bnd_prev_q;
  logic                 cc_take_prev_q;

  always @(posedge clk) begin
    cc_count_prev_q <= cc_count;
    cc_en_prev_q    <= ei_cnt_en;
    cc_run_prev_q   <= iv_run;
    cc_bnd_prev_q   <= iv_bnd;
    cc_take_prev_q  <= dm_take;
  end

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_ch
      logic [13:0] cc_prev;
      logic [13:0] cc_expect;
      assign cc_count[ch*14+:14] = cn_count_q[ch];
      assign cc_prev = cc_count_prev_q[ch*14+:14];
      // Stopped: zero. Boundary: the boundary clock's own enable. Otherwise +1 per enable and
      // never past the ceiling: the 14-bit counter can only go above 16,383 by wrapping, which
      // this next-state check rules out.
      assign cc_expect = !cc_run_prev_q ? 14'd0 : cc_bnd_prev_q ? {13'd0, cc_en_prev_q[ch]} :
          (cc_en_prev_q[ch] && cc_prev != CNT_MAX) ? cc_prev + 14'd1 : cc_prev;

      a_count_step :
      assert property (@(posedge clk) disable iff (!rs_rst_n || !cc_armed_q)
          cn_count_q[ch] == cc_expect)
      else $error("cb_counter_checker: a_count_step: counter %0d stepped wrongly", ch);

      a_snap_at_take :
      assert property (@(posedge clk) disable iff (!rs_rst_n || !cc_armed_q)
          cc_take_prev_q |-> cn_snap[ch*14+:14] == cc_prev)
      else $error("cb_counter_checker: a_snap_at_take: snapshot %0d differs from its counter", ch);
    end
  endgenerate

endmodule
