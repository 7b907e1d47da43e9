// bs_loop_filter.v: PCM bit synchronizer phase detector and loop filter.
// The NCO phase at each transition is the phase error (folded onto the half bit for Bi-phase);
// a proportional shift of it steps the phase once, an integral shift of it (in lock held at its
// floor) moves the frequency term, clamped to the capture range. Each transition goes to the
// lock detector classed, with a coarse error sample.

module bs_loop_filter (
    input  wire        clk,
    input  wire        rst_n,
    // Transitions and the phase they are read against
    input  wire        li_edge,
    input  wire [31:0] nc_phase,
    // Sampled configuration
    input  wire        cf_biphase,
    input  wire [ 3:0] cf_kp_shift,
    input  wire [ 4:0] cf_ki_shift,
    input  wire [ 4:0] cf_ki_lock_shift,
    input  wire [31:0] cf_freq_limit,
    // Acquisition restart: the frequency term starts again from zero
    input  wire        lk_restart,
    // Lock state: the integral shift in lock
    input  wire        lk_locked,
    // Corrections to the NCO
    output wire [31:0] lf_pcorr,
    output wire [31:0] lf_freq,
    // Each transition, classed for the lock detector
    output wire        lf_tr_valid,
    output wire        lf_tr_inphase,
    output wire        lf_tr_mid,
    output wire [ 7:0] lf_tr_err
);

  `include "bs_defs.vh"

  reg  [BS_PHASE_W-1:0] lf_err_q;
  reg                   lf_tr_valid_q;
  reg                   lf_tr_inphase_q;
  reg                   lf_tr_mid_q;
  reg  [  BS_ERR_W-1:0] lf_tr_err_q;
  reg  [BS_PHASE_W-1:0] lf_pcorr_q;
  reg  [BS_PHASE_W-1:0] lf_icorr_q;
  reg                   lf_icorr_valid_q;
  reg  [BS_PHASE_W-1:0] lf_freq_q;
  reg  [BS_PHASE_W-1:0] lf_neg_limit_q;

  wire [BS_PHASE_W-1:0] lf_err_c;
  wire                  lf_inphase_c;
  wire [  BS_ERR_W-1:0] lf_err_sample_c;
  wire [BS_PHASE_W-1:0] lf_err_inv_c;
  wire [BS_PHASE_W-1:0] lf_pshift_c;
  wire [BS_SHIFT_W-1:0] lf_ki_sel_c;
  wire [BS_PHASE_W-1:0] lf_ishift_c;
  wire [  BS_PHASE_W:0] lf_freq_sum_c;
  wire [  BS_PHASE_W:0] lf_low_limit_c;
  wire                  lf_above_c;
  wire                  lf_below_c;
  reg  [BS_PHASE_W-1:0] lf_freq_d;

  // NRZ: the phase itself, signed, is the distance to the nearest boundary.
  // Bi-phase: bits 30 to 0, signed, are the distance to the nearest boundary
  // or mid-cell, so both kinds of transition pull the same way.
  assign lf_err_c = cf_biphase ? {nc_phase[30], nc_phase[30:0]} : nc_phase;
  // In phase: within half the detector's range (1/4 bit NRZ, 1/8 bit Bi-phase).
  assign lf_inphase_c = cf_biphase ? (nc_phase[30] == nc_phase[29]) :
      (nc_phase[31] == nc_phase[30]);
  // The error's top bits with the detector's half range at 128 (1/2 bit NRZ,
  // 1/4 bit Bi-phase): one sample width for both families, in whose units the
  // lock detector's mean limits are set.
  assign lf_err_sample_c = cf_biphase ? nc_phase[30:23] : nc_phase[31:24];

  // -(e >>> s) taken as ~e >>> s: one unit of bias, no carry chain.
  assign lf_err_inv_c = ~lf_err_q;
  assign lf_pshift_c = $signed(lf_err_inv_c) >>> cf_kp_shift;
  // In lock a smaller integral gain: at kp 2 the acquisition's Ki lets edge jitter swing the
  // frequency term to its clamp, and the phase then slips half a bit past the Bi-phase fold.
  assign lf_ki_sel_c = lk_locked ? cf_ki_lock_shift : cf_ki_shift;
  assign lf_ishift_c = $signed(lf_err_inv_c) >>> lf_ki_sel_c;

  assign lf_freq_sum_c = {lf_freq_q[BS_PHASE_W-1], lf_freq_q} +
      {lf_icorr_q[BS_PHASE_W-1], lf_icorr_q};
  assign lf_above_c = $signed(lf_freq_sum_c) > $signed({1'b0, cf_freq_limit});
  assign lf_low_limit_c = {lf_neg_limit_q[BS_PHASE_W-1], lf_neg_limit_q};
  assign lf_below_c = $signed(lf_freq_sum_c) < $signed(lf_low_limit_c);

  always @* begin
    if (lf_above_c) begin
      lf_freq_d = cf_freq_limit;
    end else if (lf_below_c) begin
      lf_freq_d = lf_neg_limit_q;
    end else begin
      lf_freq_d = lf_freq_sum_c[BS_PHASE_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_err_q         <= {BS_PHASE_W{1'b0}};
      lf_tr_valid_q    <= 1'b0;
      lf_tr_inphase_q  <= 1'b0;
      lf_tr_mid_q      <= 1'b0;
      lf_tr_err_q      <= {BS_ERR_W{1'b0}};
      lf_pcorr_q       <= {BS_PHASE_W{1'b0}};
      lf_icorr_q       <= {BS_PHASE_W{1'b0}};
      lf_icorr_valid_q <= 1'b0;
      lf_freq_q        <= {BS_PHASE_W{1'b0}};
      lf_neg_limit_q   <= {BS_PHASE_W{1'b0}};
    end else begin
      // Stage 1: the phase of the transition's clock.
      lf_tr_valid_q <= li_edge;
      if (li_edge) begin
        lf_err_q        <= lf_err_c;
        lf_tr_inphase_q <= lf_inphase_c;
        lf_tr_mid_q     <= nc_phase[31] ^ nc_phase[30];
        lf_tr_err_q     <= lf_err_sample_c;
      end
      // Stage 2: both shifts; the phase step is zero in every other clock, so
      // the NCO adds it without a select.
      lf_pcorr_q       <= lf_tr_valid_q ? lf_pshift_c : {BS_PHASE_W{1'b0}};
      lf_icorr_q       <= lf_ishift_c;
      lf_icorr_valid_q <= lf_tr_valid_q & ~lk_restart;
      // Stage 3: the integral, clamped to +-inc/64.
      lf_neg_limit_q   <= ~cf_freq_limit + 32'd1;
      if (lk_restart) begin
        lf_freq_q <= {BS_PHASE_W{1'b0}};
      end else if (lf_icorr_valid_q) begin
        lf_freq_q <= lf_freq_d;
      end
    end
  end

  assign lf_pcorr      = lf_pcorr_q;
  assign lf_freq       = lf_freq_q;
  assign lf_tr_valid   = lf_tr_valid_q;
  assign lf_tr_inphase = lf_tr_inphase_q;
  assign lf_tr_mid     = lf_tr_mid_q;
  assign lf_tr_err     = lf_tr_err_q;

endmodule
