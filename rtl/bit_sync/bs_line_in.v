// bs_line_in.v: PCM bit synchronizer line input.
// The asynchronous line through a two-flop synchronizer, a 3-sample majority
// filter that removes one-sample glitches, and the transition detector.

module bs_line_in (
    input  wire clk,
    input  wire rst_n,
    // Line, asynchronous to clk
    input  wire line_in,
    // Filtered level and its transitions
    output wire li_level,
    output wire li_edge
);

  wire       li_sync;
  reg  [1:0] li_hist_q;
  reg        li_level_q;
  reg        li_edge_q;
  wire       li_major_c;

  wp_sync_bit #(
      .WIDTH(1)
  ) u_sync_bit (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_async(line_in),
      .out_sync(li_sync)
  );

  // Two of the last three samples: a pulse of one sample never wins, a run of
  // two or more passes one clock later.
  assign li_major_c = (li_sync & li_hist_q[0]) | (li_sync & li_hist_q[1]) |
      (li_hist_q[0] & li_hist_q[1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      li_hist_q  <= 2'b00;
      li_level_q <= 1'b0;
      li_edge_q  <= 1'b0;
    end else begin
      li_hist_q  <= {li_hist_q[0], li_sync};
      li_level_q <= li_major_c;
      li_edge_q  <= li_major_c ^ li_level_q;
    end
  end

  assign li_level = li_level_q;
  assign li_edge  = li_edge_q;

endmodule
