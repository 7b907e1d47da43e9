// bs_config.v: PCM bit synchronizer configuration registers.
// Samples every cfg field at each acquisition restart, clamps the increment to
// the code's rate range and extends the integral shifts (acquiring, and in lock
// with its floor) by the increment's leading zeros, so the integral gain is one
// fraction of the bit rate.

module bs_config (
    input  wire        clk,
    input  wire        rst_n,
    // Sampling edge: restart, reset release, loss of lock, dropout
    input  wire        lk_cfg_load,
    // Configuration ports
    input  wire [ 2:0] cfg_line_code,
    input  wire [31:0] cfg_nco_inc,
    input  wire [ 3:0] cfg_kp_shift,
    input  wire [ 3:0] cfg_ki_shift,
    input  wire [ 1:0] cfg_lock_window,
    input  wire [ 7:0] cfg_lock_count,
    input  wire [ 7:0] cfg_unlock_count,
    input  wire [ 7:0] cfg_dropout_bits,
    // Sampled configuration
    output wire [ 2:0] cf_code,
    output wire        cf_biphase,
    output wire [31:0] cf_inc,
    output wire [31:0] cf_freq_limit,
    output wire [ 3:0] cf_kp_shift,
    output wire [ 4:0] cf_ki_shift,
    output wire [ 4:0] cf_ki_lock_shift,
    output wire [ 1:0] cf_lock_window,
    output wire [ 7:0] cf_lock_count,
    output wire [ 7:0] cf_unlock_count,
    output wire [ 8:0] cf_dropout_bits
);

  `include "bs_defs.vh"

  reg     [  BS_CODE_W-1:0] cf_code_q;
  reg     [ BS_PHASE_W-1:0] cf_inc_q;
  reg     [  BS_GAIN_W-1:0] cf_kp_q;
  reg     [  BS_GAIN_W-1:0] cf_ki_q;
  reg     [ BS_SHIFT_W-1:0] cf_ki_eff_q;
  reg     [ BS_SHIFT_W-1:0] cf_ki_lock_q;
  reg     [BS_WINSEL_W-1:0] cf_window_q;
  reg     [   BS_WIN_W-1:0] cf_lock_count_q;
  reg     [   BS_WIN_W-1:0] cf_unlock_count_q;
  reg     [  BS_DROP_W-1:0] cf_dropout_q;

  reg     [  BS_CODE_W-1:0] cf_code_c;
  wire                      cf_biphase_c;
  wire    [ BS_PHASE_W-1:0] cf_inc_max_c;
  reg     [ BS_PHASE_W-1:0] cf_inc_c;
  reg     [ BS_SHIFT_W-1:0] cf_lead_zeros_c;
  wire    [   BS_SHIFT_W:0] cf_ki_sum_c;
  wire    [ BS_SHIFT_W-1:0] cf_ki_floor_c;
  wire    [ BS_SHIFT_W-1:0] cf_ki_locked_c;
  wire    [   BS_SHIFT_W:0] cf_ki_lock_sum_c;
  integer                   i;

  always @* begin
    if (cfg_line_code == BS_CODE_RESERVED) begin
      cf_code_c = BS_CODE_NRZL;
    end else begin
      cf_code_c = cfg_line_code;
    end
  end

  assign cf_biphase_c = (cf_code_c == BS_CODE_BIPHL) | (cf_code_c == BS_CODE_BIPHM) |
      (cf_code_c == BS_CODE_BIPHS);
  assign cf_inc_max_c = cf_biphase_c ? BS_INC_MAX_BIPH : BS_INC_MAX_NRZ;

  always @* begin
    if (cfg_nco_inc < BS_INC_MIN) begin
      cf_inc_c = BS_INC_MIN;
    end else if (cfg_nco_inc > cf_inc_max_c) begin
      cf_inc_c = cf_inc_max_c;
    end else begin
      cf_inc_c = cfg_nco_inc;
    end
  end

  // Leading zeros of the sampled increment (2 to 18 after the clamp): the
  // highest set bit wins, so the loop runs from the bottom up.
  always @* begin
    cf_lead_zeros_c = 5'd0;
    for (i = 0; i < BS_PHASE_W; i = i + 1) begin
      if (cf_inc_q[i]) begin
        cf_lead_zeros_c = BS_SHIFT_MAX - i[BS_SHIFT_W-1:0];
      end
    end
  end

  assign cf_ki_sum_c      = {1'b0, cf_lead_zeros_c} + {2'b00, cf_ki_q};
  // In lock the integral shift is held at or above its floor for the sampled kp ("Loop filter":
  // the frequency term's jitter wander within the defaults'); kp + 14 is at most 29, the floor 14.
  assign cf_ki_floor_c    = ({1'b0, cf_kp_q} + BS_KI_LOCK_BASE) >> 1;
  assign cf_ki_locked_c   = ({1'b0, cf_ki_q} > cf_ki_floor_c) ? {1'b0, cf_ki_q} : cf_ki_floor_c;
  assign cf_ki_lock_sum_c = {1'b0, cf_lead_zeros_c} + {1'b0, cf_ki_locked_c};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cf_code_q         <= BS_CODE_NRZL;
      cf_inc_q          <= BS_INC_MIN;
      cf_kp_q           <= BS_KP_MIN;
      cf_ki_q           <= {BS_GAIN_W{1'b0}};
      cf_ki_eff_q       <= {BS_SHIFT_W{1'b0}};
      cf_ki_lock_q      <= {BS_SHIFT_W{1'b0}};
      cf_window_q       <= {BS_WINSEL_W{1'b0}};
      cf_lock_count_q   <= {BS_WIN_W{1'b0}};
      cf_unlock_count_q <= {BS_WIN_W{1'b0}};
      cf_dropout_q      <= BS_DROP_ZERO;
    end else begin
      if (lk_cfg_load) begin
        cf_code_q         <= cf_code_c;
        cf_inc_q          <= cf_inc_c;
        cf_kp_q           <= (cfg_kp_shift < BS_KP_MIN) ? BS_KP_MIN : cfg_kp_shift;
        cf_ki_q           <= cfg_ki_shift;
        cf_window_q       <= cfg_lock_window;
        cf_lock_count_q   <= cfg_lock_count;
        cf_unlock_count_q <= cfg_unlock_count;
        cf_dropout_q      <= (cfg_dropout_bits == 8'd0) ? BS_DROP_ZERO : {1'b0, cfg_dropout_bits};
      end
      // Follows the sampled increment one clock later, off the port timing path:
      // only the update of a transition captured four edges before a sampling
      // edge, made after the clear, meets the old acquiring shift: one integrator step.
      cf_ki_eff_q <= cf_ki_sum_c[BS_SHIFT_W] ? BS_SHIFT_MAX : cf_ki_sum_c[BS_SHIFT_W-1:0];
      cf_ki_lock_q <= cf_ki_lock_sum_c[BS_SHIFT_W] ? BS_SHIFT_MAX :
          cf_ki_lock_sum_c[BS_SHIFT_W-1:0];
    end
  end

  assign cf_code = cf_code_q;
  assign cf_biphase      = (cf_code_q == BS_CODE_BIPHL) | (cf_code_q == BS_CODE_BIPHM) |
      (cf_code_q == BS_CODE_BIPHS);
  assign cf_inc = cf_inc_q;
  assign cf_freq_limit = cf_inc_q >> BS_CLAMP_SHIFT;
  assign cf_kp_shift = cf_kp_q;
  assign cf_ki_shift = cf_ki_eff_q;
  assign cf_ki_lock_shift = cf_ki_lock_q;
  assign cf_lock_window = cf_window_q;
  assign cf_lock_count = cf_lock_count_q;
  assign cf_unlock_count = cf_unlock_count_q;
  assign cf_dropout_bits = cf_dropout_q;

endmodule
