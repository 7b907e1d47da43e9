// fast_counter_bank.v: FAST counter bank top level, instances and wiring only.
// NUM_CH 14-bit particle counters with snapshot at each interval boundary,
// 16-bit averaging accumulators, and a request/grant write port into the
// accumulation memory's burst and averaged regions.

module fast_counter_bank #(
    parameter integer NUM_CH = 16,
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              rst_n,
    // Discriminator pulses, asynchronous
    input  wire [NUM_CH-1:0] ev_in,
    // Interval timing and configuration
    input  wire              enable,
    input  wire              intv_strobe,
    input  wire [      23:0] intv_len,
    input  wire [       4:0] avg_len,
    input  wire [ADDR_W-1:0] burst_base,
    input  wire [ADDR_W-1:0] avg_base,
    // Write port
    output wire              wr_req,
    output wire [ADDR_W-1:0] wr_addr,
    output wire [      15:0] wr_data,
    input  wire              wr_gnt,
    // Status
    output wire              dump_valid,
    output wire              dump_bank,
    output wire              dump_avg,
    output wire              dump_avg_bank,
    output wire [      15:0] dump_seq,
    output wire              dump_sat,
    output wire              dump_partial,
    output wire              overrun,
    output wire [      15:0] overrun_count,
    output wire              busy
);

  wire                 rs_rst_n;
  wire [   NUM_CH-1:0] ei_cnt_en;
  wire                 iv_run;
  wire                 iv_bnd;
  wire [         15:0] iv_seq;
  wire                 iv_first;
  wire                 iv_last;
  wire [NUM_CH*14-1:0] cn_snap;
  wire                 dm_take;

  wp_reset_sync u_reset_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .rs_rst_n(rs_rst_n)
  );

  cb_event_in #(
      .NUM_CH(NUM_CH)
  ) u_event_in (
      .clk      (clk),
      .rst_n    (rs_rst_n),
      .ev_in    (ev_in),
      .ei_cnt_en(ei_cnt_en)
  );

  cb_interval u_interval (
      .clk        (clk),
      .rst_n      (rs_rst_n),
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

  cb_counters #(
      .NUM_CH(NUM_CH)
  ) u_counters (
      .clk      (clk),
      .rst_n    (rs_rst_n),
      .ei_cnt_en(ei_cnt_en),
      .iv_run   (iv_run),
      .iv_bnd   (iv_bnd),
      .dm_take  (dm_take),
      .cn_snap  (cn_snap)
  );

  cb_dump #(
      .NUM_CH(NUM_CH),
      .ADDR_W(ADDR_W)
  ) u_dump (
      .clk          (clk),
      .rst_n        (rs_rst_n),
      .iv_bnd       (iv_bnd),
      .iv_seq       (iv_seq),
      .iv_first     (iv_first),
      .iv_last      (iv_last),
      .burst_base   (burst_base),
      .avg_base     (avg_base),
      .cn_snap      (cn_snap),
      .dm_take      (dm_take),
      .wr_req       (wr_req),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .wr_gnt       (wr_gnt),
      .dump_valid   (dump_valid),
      .dump_bank    (dump_bank),
      .dump_avg     (dump_avg),
      .dump_avg_bank(dump_avg_bank),
      .dump_seq     (dump_seq),
      .dump_sat     (dump_sat),
      .dump_partial (dump_partial),
      .overrun      (overrun),
      .overrun_count(overrun_count),
      .busy         (busy)
  );

endmodule
