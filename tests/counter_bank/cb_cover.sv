// cb_cover.sv: cover properties of the specification's "Cover points" table, one label each,
// seen from the ports of fast_counter_bank and the internal nets the bind names. Bound by
// cb_cover_bind.sv, compiled in Verilator builds only; a point counts when it is hit in any
// test (tests/coverage_report.sh).
module cb_cover #(
    parameter integer NUM_CH = 16,
    parameter integer ADDR_W = 10
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rs_rst_n,
    input logic              enable,
    input logic [      23:0] intv_len,
    input logic [       4:0] avg_len,
    input logic [NUM_CH-1:0] ei_cnt_en,
    input logic              iv_run,
    input logic              iv_bnd,
    input logic              iv_first,
    input logic              iv_last,
    input logic              dm_take,
    input logic [      13:0] cn_count_q   [0:NUM_CH-1],
    input logic              skid_full,
    input logic              wr_req,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [      15:0] wr_data,
    input logic              wr_gnt,
    input logic              dump_valid,
    input logic              dump_bank,
    input logic              dump_avg,
    input logic              dump_avg_bank,
    input logic              overrun,
    input logic [      15:0] overrun_count,
    input logic              busy
);
  localparam integer WAIT_W = 8;
  // A grant delay of this many cycles or more counts as "many": the tests' hold-offs are
  // hundreds of cycles.
  localparam logic [WAIT_W-1:0] WAIT_MANY = 8'd100;
  localparam logic [WAIT_W-1:0] WAIT_MAX = 8'hff;
  localparam logic [7:0] WORDS_BURST = 8'(NUM_CH);
  localparam logic [7:0] WORDS_AVG = 8'(2 * NUM_CH);

  logic              cv_off;
  logic              cv_post;
  logic              cv_stop_edge;  // Ee or Ef seen from the interval state
  logic              cv_fall;
  logic [       4:0] cv_period_q;  // intervals of the open period before this one
  logic              cv_strobe_mode_q;
  logic [       7:0] cv_words_q;
  logic              cv_dump_avg_q;
  logic              cv_last_post;
  logic [ADDR_W-1:0] cv_prev_addr_q;
  logic [WAIT_W-1:0] cv_wait_q;
  logic [NUM_CH-1:0] cv_sat_en;
  logic              cv_ovr_sat_q;
  logic              cv_avg_word;

  assign cv_off = !rst_n || !rs_rst_n;
  assign cv_post = wr_req && wr_gnt;
  assign cv_stop_edge = !iv_run && enable;
  assign cv_fall = iv_run && !enable;
  assign cv_avg_word = cv_words_q >= WORDS_BURST;
  assign cv_last_post = cv_post && (cv_words_q + 8'd1 == (cv_dump_avg_q ? WORDS_AVG : WORDS_BURST));

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_sat
      assign cv_sat_en[ch] = ei_cnt_en[ch] && (cn_count_q[ch] == 14'h3fff) && iv_run && !iv_bnd;
    end
  endgenerate

  always @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      cv_period_q      <= '0;
      cv_strobe_mode_q <= 1'b0;
      cv_words_q       <= '0;
      cv_dump_avg_q    <= 1'b0;
      cv_prev_addr_q   <= '0;
      cv_wait_q        <= '0;
      cv_ovr_sat_q     <= 1'b0;
    end else begin
      if (cv_stop_edge || (iv_bnd && iv_last)) cv_period_q <= '0;
      else if (iv_bnd) cv_period_q <= cv_period_q + 5'd1;
      if (cv_stop_edge || iv_bnd) cv_strobe_mode_q <= (intv_len == 24'd0);
      // A take at a last post restarts the count: that post closes the dump before.
      if (dm_take) begin
        cv_words_q    <= '0;
        cv_dump_avg_q <= iv_last;
      end else if (cv_post) begin
        cv_words_q <= cv_words_q + 8'd1;
      end
      if (cv_post) cv_prev_addr_q <= wr_addr;
      if (cv_post || !wr_req) cv_wait_q <= '0;
      else if (cv_wait_q != WAIT_MAX) cv_wait_q <= cv_wait_q + 1'b1;
      cv_ovr_sat_q <= (overrun_count == 16'hffff);
    end
  end

  // Cover point: count enable at a boundary edge, and at the edge before.
  cp_count_at_boundary :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && |ei_cnt_en);
  cp_count_before_boundary :
  cover property (@(posedge clk) disable iff (cv_off) iv_run && !iv_bnd && |ei_cnt_en ##1 iv_bnd);

  // Cover point: every channel counting in one clock.
  cp_every_channel_counting :
  cover property (@(posedge clk) disable iff (cv_off) iv_run && &ei_cnt_en);

  // Cover point: counter at 16,383 with a count enable.
  cp_counter_full_enable :
  cover property (@(posedge clk) disable iff (cv_off) |cv_sat_en);

  // Cover point: accumulator add that clips at 65,535 (seen as an averaged word at the ceiling).
  cp_acc_clip :
  cover property (@(posedge clk) disable iff (cv_off) cv_post && cv_avg_word && wr_data == 16'hffff);

  // Cover point: each N from 1 to 16 (a period ended at its N-th interval); avg_len 0 and above
  // 16 sampled at a period start.
  cp_n_1 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd0);
  cp_n_2 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd1);
  cp_n_3 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd2);
  cp_n_4 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd3);
  cp_n_5 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd4);
  cp_n_6 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd5);
  cp_n_7 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd6);
  cp_n_8 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd7);
  cp_n_9 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd8);
  cp_n_10 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd9);
  cp_n_11 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd10);
  cp_n_12 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd11);
  cp_n_13 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd12);
  cp_n_14 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd13);
  cp_n_15 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd14);
  cp_n_16 :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && iv_last && cv_period_q == 5'd15);
  cp_avg_len_0 :
  cover property (@(posedge clk) disable iff (cv_off)
      (cv_stop_edge || (iv_bnd && iv_last)) && avg_len == 5'd0);
  cp_avg_len_above_16 :
  cover property (@(posedge clk) disable iff (cv_off)
      (cv_stop_edge || (iv_bnd && iv_last)) && avg_len > 5'd16);

  // Cover point: dump with and without averages; each bank of each region.
  cp_dump_with_avg :
  cover property (@(posedge clk) disable iff (cv_off) dump_valid && dump_avg);
  cp_dump_without_avg :
  cover property (@(posedge clk) disable iff (cv_off) dump_valid && !dump_avg);
  cp_burst_bank_0 :
  cover property (@(posedge clk) disable iff (cv_off) dump_valid && !dump_bank);
  cp_burst_bank_1 :
  cover property (@(posedge clk) disable iff (cv_off) dump_valid && dump_bank);
  cp_avg_bank_0 :
  cover property (@(posedge clk) disable iff (cv_off) dump_valid && dump_avg && !dump_avg_bank);
  cp_avg_bank_1 :
  cover property (@(posedge clk) disable iff (cv_off) dump_valid && dump_avg && dump_avg_bank);

  // Cover point: address wrap inside a dump (a word after the region's first at a lower address).
  cp_addr_wrap_burst :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_post && cv_words_q != 8'd0 && !cv_avg_word && wr_addr < cv_prev_addr_q);
  cp_addr_wrap_avg :
  cover property (@(posedge clk) disable iff (cv_off)
      cv_post && cv_words_q > WORDS_BURST && wr_addr < cv_prev_addr_q);

  // Cover point: strobe and timer boundaries; switch between them.
  cp_strobe_boundary :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && cv_strobe_mode_q);
  cp_timer_boundary :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && !cv_strobe_mode_q);
  cp_switch_timer_to_strobe :
  cover property (@(posedge clk) disable iff (cv_off)
      iv_bnd && !cv_strobe_mode_q && intv_len == 24'd0);
  cp_switch_strobe_to_timer :
  cover property (@(posedge clk) disable iff (cv_off)
      iv_bnd && cv_strobe_mode_q && intv_len != 24'd0);

  // Cover point: enable fall mid-interval, mid-dump, at a boundary.
  cp_enable_fall_mid_interval :
  cover property (@(posedge clk) disable iff (cv_off) cv_fall && !iv_bnd);
  cp_enable_fall_mid_dump :
  cover property (@(posedge clk) disable iff (cv_off) cv_fall && busy);
  cp_enable_fall_at_boundary :
  cover property (@(posedge clk) disable iff (cv_off) cv_fall && iv_bnd);

  // Cover point: overrun of a first, a middle, an N-th interval.
  cp_overrun_first :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && !dm_take && iv_first);
  cp_overrun_middle :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && !dm_take && !iv_first && !iv_last);
  cp_overrun_nth :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && !dm_take && iv_last && !iv_first);

  // Cover point: boundary at the last-post edge of a burst and of an averaged dump (the snapshot
  // is taken); boundary one clock before the last post (overrun) and one after (block idle).
  cp_take_at_last_post_burst :
  cover property (@(posedge clk) disable iff (cv_off) dm_take && cv_last_post && !cv_dump_avg_q);
  cp_take_at_last_post_avg :
  cover property (@(posedge clk) disable iff (cv_off) dm_take && cv_last_post && cv_dump_avg_q);
  cp_overrun_before_last_post :
  cover property (@(posedge clk) disable iff (cv_off) iv_bnd && !dm_take ##1 cv_last_post);
  cp_boundary_after_last_post :
  cover property (@(posedge clk) disable iff (cv_off) cv_last_post ##1 iv_bnd && dm_take && !busy);

  // Cover point: overrun_count saturated (an overrun while the count is already 65,535).
  cp_overrun_count_saturated :
  cover property (@(posedge clk) disable iff (cv_off) overrun && cv_ovr_sat_q);

  // Cover point: grant delay 0, 1 and many cycles; skid entry full.
  cp_grant_delay_0 :
  cover property (@(posedge clk) disable iff (cv_off) cv_post && cv_wait_q == '0);
  cp_grant_delay_1 :
  cover property (@(posedge clk) disable iff (cv_off) cv_post && cv_wait_q == 8'd1);
  cp_grant_delay_many :
  cover property (@(posedge clk) disable iff (cv_off) cv_post && cv_wait_q >= WAIT_MANY);
  cp_skid_full :
  cover property (@(posedge clk) disable iff (cv_off) skid_full);

  // Cover point: reset mid-interval, mid-dump, with a request waiting. Sampled at the falling
  // edge of rst_n, before the flops clear; this also catches a pulse shorter than a clock.
  cp_reset_mid_interval :
  cover property (@(negedge rst_n) rs_rst_n && iv_run && !busy);
  cp_reset_mid_dump :
  cover property (@(negedge rst_n) rs_rst_n && busy);
  cp_reset_request_waiting :
  cover property (@(negedge rst_n) rs_rst_n && wr_req && !wr_gnt);

endmodule
