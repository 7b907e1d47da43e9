// cb_interval.v: FAST counter bank interval timing.
// Runs while enable is high; ends each interval on the registered strobe or on
// the interval timer, numbers the intervals and tracks the averaging period.
// intv_len is sampled at the edge that opens an interval, avg_len at the edge
// that opens a period.

module cb_interval (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        intv_strobe,
    input  wire [23:0] intv_len,
    input  wire [ 4:0] avg_len,
    output wire        iv_run,
    output wire        iv_bnd,
    output wire [15:0] iv_seq,
    output wire        iv_first,
    output wire        iv_last
);

  `include "cb_defs.vh"

  reg                 iv_run_q;
  reg                 iv_strobe_q;
  reg                 iv_strobe_mode_q;
  reg  [CB_LEN_W-1:0] iv_left_q;
  reg  [CB_SEQ_W-1:0] iv_seq_q;
  reg  [CB_POS_W-1:0] iv_pos_q;
  reg  [CB_POS_W-1:0] iv_pos_last_q;

  wire                iv_timer_due;
  wire                iv_len_is_strobe;
  wire [CB_POS_W-1:0] iv_avg_pos_last;

  assign iv_timer_due = (iv_left_q == {CB_LEN_W{1'b0}});
  assign iv_len_is_strobe = (intv_len == {CB_LEN_W{1'b0}});
  assign iv_bnd = iv_run_q & (iv_strobe_mode_q ? iv_strobe_q : iv_timer_due);
  assign iv_first = (iv_pos_q == {CB_POS_W{1'b0}});
  assign iv_last = (iv_pos_q == iv_pos_last_q);

  // N - 1 for the period's last position; out-of-range lengths take the nearest
  // legal one, so every port value gives a defined period.
  assign iv_avg_pos_last = (avg_len == {CB_AVG_W{1'b0}}) ? {CB_POS_W{1'b0}} :
      (avg_len > CB_AVG_MAX) ? {CB_POS_W{1'b1}} : avg_len[CB_POS_W-1:0] - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iv_run_q         <= 1'b0;
      iv_strobe_q      <= 1'b0;
      iv_strobe_mode_q <= 1'b0;
      iv_left_q        <= {CB_LEN_W{1'b0}};
      iv_seq_q         <= {CB_SEQ_W{1'b0}};
      iv_pos_q         <= {CB_POS_W{1'b0}};
      iv_pos_last_q    <= {CB_POS_W{1'b0}};
    end else begin
      iv_run_q    <= enable;
      // A strobe sampled at the enable-rise edge is dropped, so that the first
      // interval holds at least one counting edge.
      iv_strobe_q <= intv_strobe & iv_run_q;
      if (iv_run_q) begin
        if (iv_bnd) begin
          // The boundary clock's own count enable belongs to the new interval,
          // so the timer reloads one short of the length.
          iv_strobe_mode_q <= iv_len_is_strobe;
          iv_left_q        <= intv_len - 1'b1;
          iv_seq_q         <= iv_seq_q + 1'b1;
          if (iv_last) begin
            iv_pos_q      <= {CB_POS_W{1'b0}};
            iv_pos_last_q <= iv_avg_pos_last;
          end else begin
            iv_pos_q <= iv_pos_q + 1'b1;
          end
        end else if (!iv_timer_due) begin
          iv_left_q <= iv_left_q - 1'b1;
        end
      end else begin
        // Stopped: the next rise opens a new period. The edge that samples
        // enable high loads the full length, because the clock after it is the
        // first counting clock of the interval.
        iv_pos_q <= {CB_POS_W{1'b0}};
        if (enable) begin
          iv_strobe_mode_q <= iv_len_is_strobe;
          iv_left_q        <= intv_len;
          iv_pos_last_q    <= iv_avg_pos_last;
        end
      end
    end
  end

  assign iv_run = iv_run_q;
  assign iv_seq = iv_seq_q;

endmodule
