// bs_formal_filter.sv: formal harness for bs_config and bs_loop_filter from reset, every input
// free (configuration ports, sampling edge, lock state, transitions, NCO phase). Proves the
// specification's "Phase detector" and "Loop filter": each transition's error, classes and error
// sample, the proportional step, the frequency term's update with their timing (an update lost or
// made after the clear at a sampling edge) and its integral shift (in lock or acquiring, by the
// lock state of the clock in which the shifts are taken), and its clamp inc/64.
// BS_FORMAL_DETECTOR and BS_FORMAL_FREQ select the property groups of the .sby file's tasks.
module bs_formal_filter (
    input wire        clk,
    input wire        rst_n,
    input wire        lk_restart,
    // stat_lock at the top level: a flop of the lock detector, any value in any clock here.
    input wire        lk_locked,
    input wire [ 2:0] cfg_line_code,
    input wire [31:0] cfg_nco_inc,
    input wire [ 3:0] cfg_kp_shift,
    input wire [ 3:0] cfg_ki_shift,
    input wire        li_edge,
    input wire [31:0] nc_phase
);
  `include "bs_defs.vh"

  wire [ 2:0] cf_code;
  wire        cf_biphase;
  wire [31:0] cf_inc;
  wire [31:0] cf_freq_limit;
  wire [ 3:0] cf_kp_shift;
  wire [ 4:0] cf_ki_shift;
  wire [ 4:0] cf_ki_lock_shift;
  wire [ 1:0] cf_lock_window;
  wire [ 7:0] cf_lock_count;
  wire [ 7:0] cf_unlock_count;
  wire [ 8:0] cf_dropout_bits;
  wire [31:0] lf_pcorr;
  wire [31:0] lf_freq;
  wire        lf_tr_valid;
  wire        lf_tr_inphase;
  wire        lf_tr_mid;
  wire [ 7:0] lf_tr_err;

  // The lock settings do not reach the loop filter: tied off.
  bs_config u_config (
      .clk             (clk),
      .rst_n           (rst_n),
      .lk_cfg_load     (lk_restart),
      .cfg_line_code   (cfg_line_code),
      .cfg_nco_inc     (cfg_nco_inc),
      .cfg_kp_shift    (cfg_kp_shift),
      .cfg_ki_shift    (cfg_ki_shift),
      .cfg_lock_window (2'd0),
      .cfg_lock_count  (8'd0),
      .cfg_unlock_count(8'd0),
      .cfg_dropout_bits(8'd0),
      .cf_code         (cf_code),
      .cf_biphase      (cf_biphase),
      .cf_inc          (cf_inc),
      .cf_freq_limit   (cf_freq_limit),
      .cf_kp_shift     (cf_kp_shift),
      .cf_ki_shift     (cf_ki_shift),
      .cf_ki_lock_shift(cf_ki_lock_shift),
      .cf_lock_window  (cf_lock_window),
      .cf_lock_count   (cf_lock_count),
      .cf_unlock_count (cf_unlock_count),
      .cf_dropout_bits (cf_dropout_bits)
  );

  bs_loop_filter u_loop_filter (
      .clk             (clk),
      .rst_n           (rst_n),
      .li_edge         (li_edge),
      .nc_phase        (nc_phase),
      .cf_biphase      (cf_biphase),
      .cf_kp_shift     (cf_kp_shift),
      .cf_ki_shift     (cf_ki_shift),
      .cf_ki_lock_shift(cf_ki_lock_shift),
      .cf_freq_limit   (cf_freq_limit),
      .lk_restart      (lk_restart),
      .lk_locked       (lk_locked),
      .lf_pcorr        (lf_pcorr),
      .lf_freq         (lf_freq),
      .lf_tr_valid     (lf_tr_valid),
      .lf_tr_inphase   (lf_tr_inphase),
      .lf_tr_mid       (lf_tr_mid),
      .lf_tr_err       (lf_tr_err)
  );

  reg         fv_up_q;
  // The pipeline of the specification: e read in the li_edge clock, both shifts in the next, the
  // phase step and the frequency update at the edge after that.
  reg         fv_edge1_q;
  reg         fv_edge2_q;
  reg         fv_edge3_q;
  reg  [31:0] fv_err1_q;
  reg  [31:0] fv_pstep2_q;
  reg  [31:0] fv_ishift2_q;
  reg         fv_restart2_q;
  reg         fv_restart3_q;
  reg  [31:0] fv_freq_next3_q;
  reg         fv_restarted_q;
  // The lock state of the clock in which the shifts of the update at stage 3 (and of the one at
  // stage 2) were taken, and whether the two shifts give that update different integral terms.
  reg         fv_locked2_q;
  reg         fv_locked3_q;
  reg         fv_shift_matters2_q;
  reg         fv_shift_matters3_q;

  wire [31:0] fv_err;
  wire        fv_inphase;
  wire        fv_mid;
  wire [31:0] fv_err_scaled;
  wire [31:0] fv_pstep;
  wire [31:0] fv_ishift;
  wire [31:0] fv_ishift_other;
  wire [32:0] fv_freq_sum;
  wire [32:0] fv_limit;
  wire [31:0] fv_freq_next;
  wire [31:0] fv_freq_mag;

  // The integral shift ki + L of the configuration in force: ki as sampled at the last sampling
  // edge, L the leading zeros of the sampled increment (cf_inc, the clamped increment of that edge
  // as bs_formal_config proves it), capped at 31. The loop filter takes it one clock later (the
  // shift follows each sample by one clock), so the shifts of a transition captured four edges
  // before a sampling edge, taken in the clock after that edge, use the configuration before it.
  // In lock the shift is max(ki, ceil((kp + 13) / 2)) + L, capped at 31, with the same timing; kp
  // is the sampled one (cf_kp_shift, 0 read as 1, as bs_formal_config proves it).
  reg  [ 3:0] fv_ki_q;
  reg  [ 4:0] fv_ki_before_q;
  reg  [ 4:0] fv_ki_lock_before_q;
  reg  [ 5:0] fv_lead_zeros;
  reg  [ 5:0] fv_ki_sum;
  reg  [ 5:0] fv_ki_lock_sum;
  wire [ 4:0] fv_kp_plus_13;
  wire [ 4:0] fv_ki_floor;
  wire [ 4:0] fv_ki_locked;
  // The shift of the lock state in the clock in which the shifts are taken, and the other one.
  wire [ 4:0] fv_ki_taken;
  wire [ 4:0] fv_ki_not_taken;

  // L, the leading zeros of the sampled increment, once for both shifts.
  always @(*) begin
    fv_lead_zeros = 6'd0;
    for (int i = 0; i < 32; i++) begin
      if (cf_inc[i]) fv_lead_zeros = 6'd31 - 6'(i);
    end
    fv_ki_sum = {2'b00, fv_ki_q} + fv_lead_zeros;
    if (fv_ki_sum > 6'd31) fv_ki_sum = 6'd31;
  end

  assign fv_kp_plus_13 = {1'b0, cf_kp_shift} + 5'd13;
  assign fv_ki_floor   = fv_kp_plus_13 / 5'd2 + {4'd0, fv_kp_plus_13[0]};
  assign fv_ki_locked  = ({1'b0, fv_ki_q} >= fv_ki_floor) ? {1'b0, fv_ki_q} : fv_ki_floor;
  always @(*) begin
    fv_ki_lock_sum = {1'b0, fv_ki_locked} + fv_lead_zeros;
    if (fv_ki_lock_sum > 6'd31) fv_ki_lock_sum = 6'd31;
  end
  assign fv_ki_taken = lk_locked ? fv_ki_lock_before_q : fv_ki_before_q;
  assign fv_ki_not_taken = lk_locked ? fv_ki_before_q : fv_ki_lock_before_q;

  // e: the phase as a signed number (NRZ codes, RNRZ-L), or bits 30 to 0 of it as a signed 31-bit
  // number (Bi-phase: the distance to the nearest boundary or mid-cell).
  assign fv_err = cf_biphase ? {nc_phase[30], nc_phase[30:0]} : nc_phase;
  // In phase: -1/4 <= e < 1/4 bit (NRZ), -1/8 <= e < 1/8 bit (Bi-phase).
  assign fv_inphase = cf_biphase ? ($signed(
      fv_err
  ) >= -32'sh2000_0000 && $signed(
      fv_err
  ) < 32'sh2000_0000) : ($signed(
      fv_err
  ) >= -32'sh4000_0000 && $signed(
      fv_err
  ) < 32'sh4000_0000);
  // Mid: the phase from 1/4 to 3/4 bit; boundary otherwise (within 1/4 bit of 0).
  assign fv_mid = nc_phase >= 32'h4000_0000 && nc_phase < 32'hC000_0000;
  // The error sample for the lock detector: e in units of 1/128 of the detector's half range
  // (2^-8 bit NRZ, 2^-9 bit Bi-phase), truncated toward minus infinity; it fits 8 signed bits.
  assign fv_err_scaled = $signed(fv_err) >>> (cf_biphase ? 23 : 24);
  // p = -(e >>> kp) and the integral term -(e >>> (k + L)), each taken as ~e >>> s.
  assign fv_pstep = $signed(~fv_err1_q) >>> cf_kp_shift;
  assign fv_ishift = $signed(~fv_err1_q) >>> fv_ki_taken;
  assign fv_ishift_other = $signed(~fv_err1_q) >>> fv_ki_not_taken;
  // f := clamp(f - (e >>> (k + L)), inc/64).
  assign fv_freq_sum = {lf_freq[31], lf_freq} + {fv_ishift2_q[31], fv_ishift2_q};
  assign fv_limit = {1'b0, cf_freq_limit};
  assign fv_freq_next = ($signed(
      fv_freq_sum
  ) > $signed(
      fv_limit
  )) ? cf_freq_limit : ($signed(
      fv_freq_sum
  ) < -$signed(
      fv_limit
  )) ? -cf_freq_limit : fv_freq_sum[31:0];
  assign fv_freq_mag = lf_freq[31] ? -lf_freq : lf_freq;

  // The first clock is in reset; after it rst_n is free (reset in operation).
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @* if (fv_first) assume (!rst_n);
  // As in the block: the first edge after the reset release samples the configuration.
  always @* if (rst_n && !fv_up_q) assume (lk_restart);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_up_q             <= 1'b0;
      fv_edge1_q          <= 1'b0;
      fv_edge2_q          <= 1'b0;
      fv_edge3_q          <= 1'b0;
      fv_err1_q           <= 32'd0;
      fv_pstep2_q         <= 32'd0;
      fv_ishift2_q        <= 32'd0;
      fv_restart2_q       <= 1'b0;
      fv_restart3_q       <= 1'b0;
      fv_freq_next3_q     <= 32'd0;
      fv_restarted_q      <= 1'b0;
      fv_locked2_q        <= 1'b0;
      fv_locked3_q        <= 1'b0;
      fv_shift_matters2_q <= 1'b0;
      fv_shift_matters3_q <= 1'b0;
      fv_ki_q             <= 4'd0;
      fv_ki_before_q      <= 5'd0;
      fv_ki_lock_before_q <= 5'd0;
    end else begin
      fv_up_q    <= 1'b1;
      fv_edge1_q <= li_edge;
      fv_edge2_q <= fv_edge1_q;
      fv_edge3_q <= fv_edge2_q;
      if (li_edge) fv_err1_q <= fv_err;
      fv_pstep2_q         <= fv_pstep;
      fv_ishift2_q        <= fv_ishift;
      fv_restart2_q       <= lk_restart;
      fv_restart3_q       <= fv_restart2_q;
      fv_freq_next3_q     <= fv_freq_next;
      fv_restarted_q      <= lk_restart;
      fv_locked2_q        <= lk_locked;
      fv_locked3_q        <= fv_locked2_q;
      fv_shift_matters2_q <= fv_ishift != fv_ishift_other;
      fv_shift_matters3_q <= fv_shift_matters2_q;
      if (lk_restart) fv_ki_q <= cfg_ki_shift;
      fv_ki_before_q      <= fv_ki_sum[4:0];
      fv_ki_lock_before_q <= fv_ki_lock_sum[4:0];
    end
  end

  always @(posedge clk) begin
`ifdef BS_FORMAL_DETECTOR
    if (rst_n && fv_up_q) begin
      a_tr_valid : assert (lf_tr_valid == $past(li_edge));
      a_tr_inphase : assert (!lf_tr_valid || lf_tr_inphase == $past(fv_inphase));
      a_tr_mid : assert (!lf_tr_valid || lf_tr_mid == $past(fv_mid));
      // The error sample of each transition, taken with the li_edge clock's phase and code.
      a_tr_err : assert (!lf_tr_valid || {{24{lf_tr_err[7]}}, lf_tr_err} == $past(fv_err_scaled));
      // The proportional step: nonzero only in the clock two after a transition's, -(e >>> kp).
      a_pstep : assert (lf_pcorr == (fv_edge2_q ? fv_pstep2_q : 32'd0));
    end
    // The error register (named by hierarchy) holds the harness's e: a lemma for the prover.
    if (rst_n) begin
      a_err_held : assert (u_loop_filter.lf_err_q == fv_err1_q);
    end
`endif
`ifdef BS_FORMAL_FREQ
    if (rst_n && fv_up_q) begin
      // The frequency term: cleared at a sampling edge, updated at the step's edge, held otherwise.
      a_freq_restart : assert (!fv_restarted_q || lf_freq == 32'd0);
      a_freq_update : assert (fv_restarted_q || fv_edge3_q || lf_freq == $past(lf_freq));
      // At a sampling edge X, with E the transition's capture edge: for E = X-6 (its update due at
      // X) and E = X-5 (due at X+1, its shift clock the sampling edge's) the update is lost, so f
      // holds its cleared value over X+1 (fv_restart3_q: the clock after X+1); for E = X-4 it is
      // made at X+2, after the clear, with the integral shift of the configuration before X
      // (a_freq_value and a_freq_value_in_lock, its shifts taken in the clock after X).
      a_freq_lost : assert (!fv_restart3_q || fv_restarted_q || lf_freq == $past(lf_freq));
      // Each update made: with the acquiring shift when lk_locked was 0 in the clock in which its
      // shifts were taken, with the in-lock shift when it was 1.
      a_freq_value :
      assert (fv_restarted_q || !fv_edge3_q || fv_restart3_q || fv_locked3_q ||
              lf_freq == fv_freq_next3_q);
      a_freq_value_in_lock :
      assert (fv_restarted_q || !fv_edge3_q || fv_restart3_q || !fv_locked3_q ||
              lf_freq == fv_freq_next3_q);
      // The integral shifts the loop filter takes are ki + L and, in lock, max(ki, ceil((kp + 13) /
      // 2)) + L of the configuration one clock before.
      a_ki_shift_follows : assert (cf_ki_shift == fv_ki_before_q);
      a_ki_lock_shift_follows : assert (cf_ki_lock_shift == fv_ki_lock_before_q);
      // Always inside the clamp.
      a_freq_clamp : assert (fv_freq_mag <= cf_freq_limit);
    end
    // The pipeline's registers (named by hierarchy) hold the harness's values: lemmas that make
    // the checks above inductive for the prover.
    if (rst_n) begin
      a_err_held_freq : assert (u_loop_filter.lf_err_q == fv_err1_q);
      a_ishift_held : assert (u_loop_filter.lf_icorr_q == fv_ishift2_q);
      a_ki_held : assert (u_config.cf_ki_q == fv_ki_q);
      a_update_held : assert (u_loop_filter.lf_icorr_valid_q == (fv_edge2_q && !fv_restart2_q));
    end
    if (rst_n && fv_up_q && !fv_restarted_q) begin
      a_neg_limit_held : assert (u_loop_filter.lf_neg_limit_q == -cf_freq_limit);
    end
`endif
  end

  always @(posedge clk) begin
    if (rst_n && fv_up_q) begin
      c_freq_at_high_clamp : cover (lf_freq == cf_freq_limit && cf_freq_limit != 32'd0);
      c_freq_at_low_clamp : cover (lf_freq == -cf_freq_limit && cf_freq_limit != 32'd0);
      c_pstep_biphase : cover (lf_pcorr != 32'd0 && cf_biphase);
      c_inphase : cover (lf_tr_valid && lf_tr_inphase && lf_tr_mid);
      // An error sample of each sign in each code family (the family of the li_edge clock).
      c_err_nrz_negative : cover (lf_tr_valid && !$past(cf_biphase) && lf_tr_err[7]);
      c_err_nrz_positive :
      cover (lf_tr_valid && !$past(cf_biphase) && !lf_tr_err[7] && lf_tr_err != 8'd0);
      c_err_biphase_negative : cover (lf_tr_valid && $past(cf_biphase) && lf_tr_err[7]);
      c_err_biphase_positive :
      cover (lf_tr_valid && $past(cf_biphase) && !lf_tr_err[7] && lf_tr_err != 8'd0);
      // A transition read in the clock of a sampling edge that changes the code family: its
      // sample is scaled with the code before the edge.
      c_err_code_change :
      cover (lf_tr_valid && $past(lk_restart) && $past(cf_biphase) != cf_biphase);
      // An update lost at a sampling edge (E = X-5) that would have moved f, and one made after the
      // clear (E = X-4) with a shift that the sampling edge changed.
      c_freq_update_lost :
      cover (fv_edge3_q && fv_restart3_q && !fv_restarted_q && fv_freq_next3_q != lf_freq);
      c_freq_update_after_clear :
      cover (fv_edge3_q && $past(
          fv_restart3_q
      ) && !fv_restart3_q && !fv_restarted_q && lf_freq != 32'd0 && $past(
          cf_ki_shift, 2
      ) != cf_ki_shift);
      // An update made with each shift where the other would have given another integral term.
      c_update_acquiring_shift :
      cover (fv_edge3_q && !fv_restart3_q && !fv_restarted_q && !fv_locked3_q &&
             fv_shift_matters3_q && lf_freq != 32'd0);
      c_update_in_lock_shift :
      cover (fv_edge3_q && !fv_restart3_q && !fv_restarted_q && fv_locked3_q &&
             fv_shift_matters3_q && lf_freq != 32'd0);
      // Two transitions in flight, one clock apart, lk_locked changing between the clocks in which
      // their shifts are taken (rising: the earlier acquiring, the later in lock; falling: the
      // reverse); each choice changes its integral term, and neither update is lost.
      c_lock_rises_in_flight :
      cover (fv_edge3_q && fv_edge2_q && !fv_restart3_q && !fv_restart2_q && !fv_restarted_q &&
             !lk_restart && !fv_locked3_q && fv_locked2_q && fv_shift_matters3_q &&
             fv_shift_matters2_q);
      c_lock_falls_in_flight :
      cover (fv_edge3_q && fv_edge2_q && !fv_restart3_q && !fv_restart2_q && !fv_restarted_q &&
             !lk_restart && fv_locked3_q && !fv_locked2_q && fv_shift_matters3_q &&
             fv_shift_matters2_q);
    end
  end

endmodule
