// wp_sync_bit.v: two-flop synchronizer wrapper for independent single bits.
// Each bit is synchronized on its own, so it must never carry a bus whose bits
// have to be seen together; WIDTH only saves writing one instance per bit.

module wp_sync_bit #(
    parameter integer WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] in_async,
    output wire [WIDTH-1:0] out_sync
);

  // The first flop may go metastable; the second gives it a full clock period
  // to settle. A change on in_async is seen on out_sync after the second or the
  // third rising clk edge, depending on where it falls against the first.
  reg [WIDTH-1:0] sb_meta_q;
  reg [WIDTH-1:0] sb_sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_meta_q <= {WIDTH{1'b0}};
      sb_sync_q <= {WIDTH{1'b0}};
    end else begin
      sb_meta_q <= in_async;
      sb_sync_q <= sb_meta_q;
    end
  end

  assign out_sync = sb_sync_q;

endmodule
