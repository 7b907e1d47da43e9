// cb_formal_counters.sv: formal harness for cb_counters from reset, every input free but dm_take
// (only with iv_bnd, as cb_dump drives it). A reference count per channel, saturating at 16,383,
// is checked against every snapshot, so a counter that wrapped or stepped wrongly is seen.
module cb_formal_counters #(
    parameter integer NUM_CH = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire [NUM_CH-1:0] ei_cnt_en,
    input wire              iv_run,
    input wire              iv_bnd,
    input wire              dm_take
);
  localparam [14:0] CNT_MAX = 15'd16383;

  wire [NUM_CH*14-1:0] cn_snap;

  cb_counters #(
      .NUM_CH(NUM_CH)
  ) u_counters (
      .clk      (clk),
      .rst_n    (rst_n),
      .ei_cnt_en(ei_cnt_en),
      .iv_run   (iv_run),
      .iv_bnd   (iv_bnd),
      .dm_take  (dm_take),
      .cn_snap  (cn_snap)
  );

  reg fv_up_q;
  reg fv_take_q;

  initial assume (!rst_n);
  always @(*) assume (!dm_take || iv_bnd);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_up_q   <= 1'b0;
      fv_take_q <= 1'b0;
    end else begin
      fv_up_q   <= 1'b1;
      fv_take_q <= dm_take;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_take_counted : cover (fv_take_q && cn_snap[13:0] == 14'd3);
      c_take_restart : cover (fv_take_q && dm_take && cn_snap[13:0] == 14'd1);
    end
  end

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_ch
      // Stopped: zero; at a boundary the boundary clock's own enable; else +1 up to 16,383.
      reg  [14:0] fv_ref_q;
      wire [14:0] fv_snap;
      assign fv_snap = {1'b0, cn_snap[ch*14+:14]};
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) fv_ref_q <= 15'd0;
        else if (!iv_run) fv_ref_q <= 15'd0;
        else if (iv_bnd) fv_ref_q <= {14'd0, ei_cnt_en[ch]};
        else if (ei_cnt_en[ch] && fv_ref_q != CNT_MAX) fv_ref_q <= fv_ref_q + 15'd1;
      end
      always @(posedge clk) begin
        if (rst_n) begin
          // Unlabelled: a label inside the generate loop would be one cell name per channel.
          assert (fv_ref_q <= CNT_MAX);
        end
        if (rst_n && fv_up_q) begin
          // The snapshot is the count at the take edge, and holds until the next take.
          assert (!fv_take_q || fv_snap == $past(fv_ref_q));
          assert (fv_take_q || cn_snap[ch*14+:14] == $past(cn_snap[ch*14+:14]));
        end
      end
    end
  endgenerate

endmodule
