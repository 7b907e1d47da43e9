// bs_formal_outputs.sv: formal harness for bs_integrate and bs_decoder from reset, every input
// free: the line, the phase band, the code, the restart and the cell events, which come as
// bs_formal_nco proves them. Proves "Outputs and timing" (the strobe two edges after each wrap,
// out_bit and out_data loaded only with it, out_clk low from each strobe to two edges after the
// mid event), which samples the integrator's sum counts and how its sums decide ("Bit decision").
module bs_formal_outputs (
    input wire       clk,
    input wire       rst_n,
    input wire       li_level,
    input wire [1:0] nc_phase_band,
    input wire       nc_wrap,
    input wire       nc_mid,
    input wire [2:0] cf_code,
    input wire       lk_restart
);
  `include "bs_defs.vh"

  wire cf_biphase;
  wire id_valid;
  wire id_level;
  wire id_soft;
  wire id_head;
  wire id_head_prev;
  wire id_mid;
  wire out_strobe;
  wire out_bit;
  wire out_clk;
  wire out_data;

  assign cf_biphase = cf_code == BS_CODE_BIPHL || cf_code == BS_CODE_BIPHM ||
      cf_code == BS_CODE_BIPHS;

  bs_integrate u_integrate (
      .clk          (clk),
      .rst_n        (rst_n),
      .li_level     (li_level),
      .nc_phase_band(nc_phase_band),
      .nc_wrap      (nc_wrap),
      .nc_mid       (nc_mid),
      .cf_biphase   (cf_biphase),
      .id_valid     (id_valid),
      .id_level     (id_level),
      .id_soft      (id_soft),
      .id_head      (id_head),
      .id_head_prev (id_head_prev),
      .id_mid       (id_mid)
  );

  bs_decoder u_decoder (
      .clk         (clk),
      .rst_n       (rst_n),
      .id_valid    (id_valid),
      .id_level    (id_level),
      .id_soft     (id_soft),
      .id_head     (id_head),
      .id_head_prev(id_head_prev),
      .id_mid      (id_mid),
      .cf_code     (cf_code),
      .lk_restart  (lk_restart),
      .out_strobe  (out_strobe),
      .out_bit     (out_bit),
      .out_clk     (out_clk),
      .out_data    (out_data)
  );

  reg        fv_up_q;
  reg        fv_up2_q;
  // The cell events of the last two edges, and mid events since the last wrap.
  reg  [1:0] fv_wrap_q;
  reg  [1:0] fv_mid_q;
  reg        fv_mid_seen_q;
  reg        fv_wrapped_q;
  reg        fv_clk_prev_q;
  // Strobes since the last rise of out_clk (to 3), and a rise seen since reset.
  reg  [1:0] fv_strobes_q;
  reg        fv_rise_seen_q;

  wire       fv_rise;

  assign fv_rise = out_clk && !fv_clk_prev_q;

  // The integrator's running sum, read from its register by hierarchical name (a lemma: the sum
  // reaches no output but through a decision). Bi-phase counts a clock's sample only when the two
  // bits of nc_phase_band differ (bits 30 and 29 of the NCO phase at the middle of the clock, as
  // bs_formal_nco proves it: 1/8 to 3/8 and 5/8 to 7/8 of the cell); the NRZ codes count every
  // sample. A counted sample adds +1 (high) or -1 (low), the sum saturating at a magnitude
  // of 2^20 - 1 (a cell holds fewer than 2^20 samples); a wrap, and a mid event for Bi-phase,
  // starts the sum again from the sample of its own clock, 0 when that one is not counted.
  localparam signed [20:0] FV_SUM_LIMIT = 21'sd1048575;

  reg                fv_counted_q;
  reg                fv_gated_q;
  reg                fv_sum_restart_q;
  reg signed  [20:0] fv_sample_q;
  reg signed  [20:0] fv_sum_prev_q;

  wire               fv_counted;
  wire               fv_sum_restart;
  wire signed [20:0] fv_sample;
  wire signed [20:0] fv_sum;
  wire signed [20:0] fv_sum_added;

  assign fv_counted = !cf_biphase || nc_phase_band[1] != nc_phase_band[0];
  assign fv_sum_restart = nc_wrap || (nc_mid && cf_biphase);
  assign fv_sample = li_level ? 21'sd1 : -21'sd1;
  assign fv_sum = $signed(u_integrate.id_sum_q);
  assign fv_sum_added = (fv_sum_prev_q == FV_SUM_LIMIT && fv_sample_q > 0) ||
      (fv_sum_prev_q == -FV_SUM_LIMIT && fv_sample_q < 0) ? fv_sum_prev_q :
      fv_sum_prev_q + fv_sample_q;

  // "Bit decision" from the harness's own sums, kept apart from the integrator's registers: the
  // running sum of the counted samples as above, restarted at each wrap and, for Bi-phase, at each
  // mid event; s1 of the cell in progress (the sum at its mid event) and s2 of the cell before (the
  // sum at its closing wrap). At each wrap, in its clock, the sum holds the closing cell's s (NRZ
  // codes) or s2 (Bi-phase), and the decisions are loaded at the edge that ends that clock. A
  // decision is checked only when every sample it weighs was taken in one code family since a
  // wrap: a restart that changes the family leaves the first decisions undefined ("Decoding").
  reg signed  [20:0] fv_run_sum_q;
  reg signed  [20:0] fv_half1_q;
  reg signed  [20:0] fv_half2_q;
  // Events (wraps and mid events) in Bi-phase clocks since the last NRZ clock, to 3: 2 at a wrap
  // mean the closing cell's two halves, 3 the second half of the cell before as well.
  reg         [ 1:0] fv_biphase_events_q;
  // Every clock of the cell in progress NRZ, the cell begun at a wrap.
  reg                fv_nrz_cell_q;
  // The decisions the sums give, and which of them apply, for the clock after the wrap.
  reg                fv_want_level_q;
  reg                fv_want_soft_q;
  reg                fv_want_head_q;
  reg                fv_check_level_q;
  reg                fv_check_soft_q;
  reg                fv_check_head_q;
  reg                fv_tie_level_q;
  reg                fv_tie_soft_q;
  reg                fv_tie_head_q;

  wire signed [20:0] fv_run_sample;
  wire signed [20:0] fv_run_next;

  assign fv_run_sample = !fv_counted ? 21'sd0 : fv_sample;
  assign fv_run_next = fv_sum_restart ? fv_run_sample :
      (fv_run_sum_q == FV_SUM_LIMIT && fv_run_sample > 0) ||
      (fv_run_sum_q == -FV_SUM_LIMIT && fv_run_sample < 0) ? fv_run_sum_q :
      fv_run_sum_q + fv_run_sample;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_run_sum_q        <= 21'sd0;
      fv_half1_q          <= 21'sd0;
      fv_half2_q          <= 21'sd0;
      fv_biphase_events_q <= 2'd0;
      fv_nrz_cell_q       <= 1'b0;
      fv_want_level_q     <= 1'b0;
      fv_want_soft_q      <= 1'b0;
      fv_want_head_q      <= 1'b0;
      fv_check_level_q    <= 1'b0;
      fv_check_soft_q     <= 1'b0;
      fv_check_head_q     <= 1'b0;
      fv_tie_level_q      <= 1'b0;
      fv_tie_soft_q       <= 1'b0;
      fv_tie_head_q       <= 1'b0;
    end else begin
      fv_run_sum_q <= fv_run_next;
      if (nc_mid && cf_biphase) fv_half1_q <= fv_run_sum_q;
      if (nc_wrap) fv_half2_q <= fv_run_sum_q;
      if (!cf_biphase) begin
        fv_biphase_events_q <= 2'd0;
      end else if ((nc_wrap || nc_mid) && fv_biphase_events_q != 2'd3) begin
        fv_biphase_events_q <= fv_biphase_events_q + 2'd1;
      end
      fv_nrz_cell_q    <= !cf_biphase && (nc_wrap || fv_nrz_cell_q);
      // NRZ codes and RNRZ-L: the level is 1 when s > 0, a tie is 0.
      fv_want_level_q  <= fv_run_sum_q > 21'sd0;
      fv_check_level_q <= nc_wrap && fv_nrz_cell_q;
      fv_tie_level_q   <= fv_run_sum_q == 21'sd0;
      // Bi-phase-L across the mid-cell: v(n) = s1(n) > s2(n).
      fv_want_soft_q   <= fv_half1_q > fv_run_sum_q;
      fv_check_soft_q  <= nc_wrap && fv_biphase_events_q >= 2'd2;
      fv_tie_soft_q    <= fv_half1_q == fv_run_sum_q && fv_half1_q != 21'sd0;
      // Bi-phase-M and -S across the leading boundary: a(n) = s1(n) > s2(n-1).
      fv_want_head_q   <= fv_half1_q > fv_half2_q;
      fv_check_head_q  <= nc_wrap && fv_biphase_events_q == 2'd3;
      fv_tie_head_q    <= fv_half1_q == fv_half2_q && fv_half1_q != 21'sd0;
    end
  end

  // The first clock is in reset; after it rst_n is free (reset in operation).
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @* if (fv_first) assume (!rst_n);

  // The NCO's events as bs_formal_nco proves them; the code as bs_config gives it (7 read as 0),
  // changed only at a restart.
  always @* begin
    assume (!(nc_wrap && nc_mid));
    assume (!(nc_mid && fv_mid_seen_q));
    assume (!(nc_wrap && fv_wrapped_q && !fv_mid_seen_q));
    assume (cf_code != BS_CODE_RESERVED);
  end
  always @(posedge clk) begin
    if (fv_up_q && !$past(lk_restart)) assume (cf_code == $past(cf_code));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_up_q          <= 1'b0;
      fv_up2_q         <= 1'b0;
      fv_wrap_q        <= 2'd0;
      fv_mid_q         <= 2'd0;
      fv_mid_seen_q    <= 1'b0;
      fv_wrapped_q     <= 1'b0;
      fv_clk_prev_q    <= 1'b0;
      fv_strobes_q     <= 2'd0;
      fv_rise_seen_q   <= 1'b0;
      fv_counted_q     <= 1'b0;
      fv_gated_q       <= 1'b0;
      fv_sum_restart_q <= 1'b0;
      fv_sample_q      <= 21'sd0;
      fv_sum_prev_q    <= 21'sd0;
    end else begin
      fv_up_q          <= 1'b1;
      fv_up2_q         <= fv_up_q;
      fv_wrap_q        <= {fv_wrap_q[0], nc_wrap};
      fv_mid_q         <= {fv_mid_q[0], nc_mid};
      fv_clk_prev_q    <= out_clk;
      fv_counted_q     <= fv_counted;
      fv_gated_q       <= cf_biphase && !fv_counted;
      fv_sum_restart_q <= fv_sum_restart;
      fv_sample_q      <= fv_sample;
      fv_sum_prev_q    <= fv_sum;
      if (nc_wrap) begin
        fv_mid_seen_q <= 1'b0;
        fv_wrapped_q  <= 1'b1;
      end else if (nc_mid) begin
        fv_mid_seen_q <= 1'b1;
      end
      if (fv_rise) begin
        fv_rise_seen_q <= 1'b1;
        fv_strobes_q   <= out_strobe ? 2'd1 : 2'd0;
      end else if (out_strobe && fv_strobes_q != 2'd3) begin
        fv_strobes_q <= fv_strobes_q + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // One strobe per cell, on the outputs from W + 2.
      a_strobe : assert (out_strobe == fv_wrap_q[1]);
      // out_data carries the same bits as out_bit.
      a_data_is_bit : assert (out_data == out_bit);
      // out_clk is low in each strobe clock and rises two edges after the mid event.
      a_clk_low_at_strobe : assert (!out_strobe || !out_clk);
      a_clk_rise : assert (!fv_mid_q[1] || out_clk);
    end
    if (rst_n && fv_up_q) begin
      a_bit_with_strobe : assert (out_strobe || out_bit == $past(out_bit));
      a_clk_rise_at_mid : assert (!fv_rise || fv_mid_q[1]);
      a_clk_fall_at_strobe : assert (out_clk || !fv_clk_prev_q || out_strobe);
      // A rise of out_clk comes after exactly one strobe since the rise before.
      a_one_strobe_per_rise : assert (!(fv_rise && fv_rise_seen_q) || fv_strobes_q == 2'd1);
      // Bi-phase: a clock whose band bits are equal adds nothing (a restart takes 0 from it).
      a_biphase_band_gated :
      assert (!fv_gated_q || fv_sum == (fv_sum_restart_q ? 21'sd0 : fv_sum_prev_q));
      // Every other clock counts: every sample of the NRZ codes, Bi-phase inside the band.
      a_sample_counted :
      assert (!fv_counted_q || fv_sum == (fv_sum_restart_q ? fv_sample_q : fv_sum_added));
    end
    if (rst_n) begin
      // Lemmas for the prover: the integrator's sum and half-cell registers (named by hierarchy)
      // hold the harness's sums.
      a_run_sum_held : assert (fv_run_sum_q == fv_sum);
      a_half1_held : assert (fv_half1_q == $signed(u_integrate.id_half1_sum_q));
      a_half2_held : assert (fv_half2_q == $signed(u_integrate.id_half2_sum_q));
      // The decisions, loaded at W + 1 from the sums that "Bit decision" names; ties decide 0.
      a_level_decision : assert (!fv_check_level_q || (id_valid && id_level == fv_want_level_q));
      a_biphase_l_decision : assert (!fv_check_soft_q || (id_valid && id_soft == fv_want_soft_q));
      a_biphase_head_decision :
      assert (!fv_check_head_q || (id_valid && id_head == fv_want_head_q));
    end
    if (!rst_n) begin
      a_reset_outputs : assert (!out_strobe && !out_bit && !out_clk && !out_data);
    end
  end

  always @(posedge clk) begin
    if (rst_n && fv_up2_q) begin
      c_rise_after_strobe : cover (fv_rise && fv_rise_seen_q && fv_strobes_q == 2'd1);
      c_bit_one : cover (out_strobe && out_bit && !$past(out_bit));
      c_bit_zero_biphase : cover (out_strobe && !out_bit && $past(out_bit) && cf_biphase);
      c_restart_mid_cell : cover (lk_restart && out_clk);
      // A Bi-phase sample outside the band: a high level not added, and a half started from 0.
      c_band_skipped : cover (fv_gated_q && !fv_sum_restart_q && fv_sample_q > 0 && fv_sum < 0);
      c_band_restart_zero : cover (fv_gated_q && fv_sum_restart_q && fv_sum_prev_q != 21'sd0);
      // A tie of each decision, decided 0: an NRZ cell summing to 0, and Bi-phase halves of equal
      // nonzero sums.
      c_tie_level : cover (fv_check_level_q && fv_tie_level_q && !id_level);
      c_tie_biphase_l : cover (fv_check_soft_q && fv_tie_soft_q && !id_soft);
      c_tie_biphase_head : cover (fv_check_head_q && fv_tie_head_q && !id_head);
    end
  end

endmodule
