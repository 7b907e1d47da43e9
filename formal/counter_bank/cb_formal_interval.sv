// cb_formal_interval.sv: formal harness for cb_interval from reset, every input free, lengths 0
// to 7. The harness keeps its own interval state from the specification ("Intervals", "Enable",
// "Sequence number and averaging period"), as the bound interval checker does.
module cb_formal_interval (
    input wire        clk,
    input wire        rst_n,
    input wire        enable,
    input wire        intv_strobe,
    input wire [23:0] intv_len,
    input wire [ 4:0] avg_len
);
  wire        iv_run;
  wire        iv_bnd;
  wire [15:0] iv_seq;
  wire        iv_first;
  wire        iv_last;

  cb_interval u_interval (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (enable),
      .intv_strobe(intv_strobe),
      .intv_len   (intv_len),
      .avg_len    (avg_len),
      .iv_run     (iv_run),
      .iv_bnd     (iv_bnd),
      .iv_seq     (iv_seq),
      .iv_first   (iv_first),
      .iv_last    (iv_last)
  );

  reg         fv_up_q;
  reg         fv_run_q;  // a counting edge follows: enable sampled high at the last edge
  reg         fv_timer_q;
  reg  [24:0] fv_left_q;  // edges to the timer boundary, counting this one
  reg         fv_strobe_q;  // a strobe sampled at a counting edge of the open interval
  reg  [ 3:0] fv_pos_q;  // position of the open interval in its period, from 0
  reg  [ 3:0] fv_last_q;  // N - 1 of the period
  reg  [15:0] fv_seq_q;
  wire        fv_open;  // this edge opens an interval: Ee or a boundary
  wire        fv_bnd;
  wire [ 3:0] fv_n_last;

  // N - 1 as the specification takes avg_len: 0 as 1, 17 to 31 as 16.
  assign fv_n_last = (avg_len == 5'd0) ? 4'd0 : (avg_len > 5'd16) ? 4'd15 : avg_len[3:0] - 4'd1;
  assign fv_bnd    = fv_run_q && (fv_timer_q ? (fv_left_q == 25'd1) : fv_strobe_q);
  assign fv_open   = (!fv_run_q && enable) || fv_bnd;

  initial assume (!rst_n);
  // Small interval lengths (0 to 7): the timer's rule does not depend on the length's width.
  always @(*) assume (intv_len < 24'd8);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_up_q     <= 1'b0;
      fv_run_q    <= 1'b0;
      fv_timer_q  <= 1'b0;
      fv_left_q   <= 25'd0;
      fv_strobe_q <= 1'b0;
      fv_pos_q    <= 4'd0;
      fv_last_q   <= 4'd0;
      fv_seq_q    <= 16'd0;
    end else begin
      fv_up_q  <= 1'b1;
      fv_run_q <= enable;
      if (fv_open) begin
        fv_timer_q <= (intv_len != 24'd0);
        // From Ee the first boundary is L + 1 edges on; from a boundary, L edges.
        fv_left_q  <= fv_bnd ? {1'b0, intv_len} : {1'b0, intv_len} + 25'd1;
      end else if (fv_left_q != 25'd0) begin
        fv_left_q <= fv_left_q - 25'd1;
      end
      // A strobe at Ee is ignored; in strobe mode a strobe at a counting edge makes the next one
      // a boundary; the mode of the interval a boundary opens is the length sampled there.
      fv_strobe_q <= fv_run_q && enable && intv_strobe &&
          (fv_bnd ? (intv_len == 24'd0) : !fv_timer_q);
      if (fv_bnd) fv_seq_q <= fv_seq_q + 16'd1;
      if (!fv_run_q && enable) begin
        fv_pos_q  <= 4'd0;
        fv_last_q <= fv_n_last;
      end else if (fv_bnd) begin
        if (fv_pos_q == fv_last_q) begin
          fv_pos_q  <= 4'd0;
          fv_last_q <= fv_n_last;
        end else begin
          fv_pos_q <= fv_pos_q + 4'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_timer_boundary : cover (iv_bnd && fv_timer_q && fv_seq_q == 16'd2);
      c_strobe_boundary : cover (iv_bnd && !fv_timer_q);
      c_period_end : cover (iv_bnd && iv_last && !iv_first);
      a_run : assert (iv_run == fv_run_q);
      // Boundaries only while running: timer boundaries exactly L edges apart (L + 1 after Ee),
      // strobe boundaries one edge after the strobe.
      a_boundary : assert (iv_bnd == fv_bnd);
      a_seq : assert (iv_seq == fv_seq_q);
      a_period :
      assert (!iv_bnd || (iv_first == (fv_pos_q == 4'd0) && iv_last == (fv_pos_q == fv_last_q)));
    end
  end

endmodule
