// cb_event_in.v: FAST counter bank event inputs.
// Each asynchronous discriminator input gets its own two-flop synchronizer and
// a delay flop; the count enable is one clock per rising edge of the
// synchronized level, three edges after the pin.

module cb_event_in #(
    parameter integer NUM_CH = 16
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [NUM_CH-1:0] ev_in,
    output wire [NUM_CH-1:0] ei_cnt_en
);

  wire [NUM_CH-1:0] ei_sync;
  reg  [NUM_CH-1:0] ei_prev_q;

  // The channels are independent bits, so one wrapper instance serves them all.
  wp_sync_bit #(
      .WIDTH(NUM_CH)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_async(ev_in),
      .out_sync(ei_sync)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ei_prev_q <= {NUM_CH{1'b0}};
    end else begin
      ei_prev_q <= ei_sync;
    end
  end

  assign ei_cnt_en = ei_sync & ~ei_prev_q;

endmodule
