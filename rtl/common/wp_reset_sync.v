// wp_reset_sync.v: reset synchronizer wrapper shared by every word-pack block.
// Asserts asynchronously with rst_n, releases two clk edges after rst_n rises,
// so that no flop of the block sees a reset release close to a clock edge.

module wp_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rs_rst_n
);

  // Two-flop release chain: the first flop may go metastable on release, the
  // second gives it a full clock period to settle.
  reg rs_meta_q;
  reg rs_sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_meta_q <= 1'b0;
      rs_sync_q <= 1'b0;
    end else begin
      rs_meta_q <= 1'b1;
      rs_sync_q <= rs_meta_q;
    end
  end

  assign rs_rst_n = rs_sync_q;

endmodule
