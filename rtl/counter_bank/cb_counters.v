// cb_counters.v: FAST counter bank counters and snapshot bank.
// NUM_CH 14-bit counters that saturate at 16,383. At a boundary each counter is
// copied into the snapshot bank and restarted in the same edge with that clock's
// count enable, so no event is lost or counted twice.

module cb_counters #(
    parameter integer NUM_CH = 16
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [   NUM_CH-1:0] ei_cnt_en,
    input  wire                 iv_run,
    input  wire                 iv_bnd,
    input  wire                 dm_take,
    output wire [NUM_CH*14-1:0] cn_snap
);

  `include "cb_defs.vh"

  reg [CB_CNT_W-1:0] cn_count_q[0:NUM_CH-1];
  reg [CB_CNT_W-1:0] cn_snap_q [0:NUM_CH-1];

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_ch
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cn_count_q[ch] <= {CB_CNT_W{1'b0}};
        end else if (!iv_run) begin
          cn_count_q[ch] <= {CB_CNT_W{1'b0}};
        end else if (iv_bnd) begin
          cn_count_q[ch] <= {{(CB_CNT_W - 1) {1'b0}}, ei_cnt_en[ch]};
        end else if (ei_cnt_en[ch] && (cn_count_q[ch] != CB_CNT_MAX)) begin
          cn_count_q[ch] <= cn_count_q[ch] + 1'b1;
        end
      end

      // Snapshot words are read only by the dump that took them, so they need
      // no reset.
      always @(posedge clk) begin
        if (dm_take) begin
          cn_snap_q[ch] <= cn_count_q[ch];
        end
      end

      assign cn_snap[ch*CB_CNT_W+:CB_CNT_W] = cn_snap_q[ch];
    end
  endgenerate

endmodule
