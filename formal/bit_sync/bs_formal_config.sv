// bs_formal_config.sv: formal harness for bs_config from reset, every input free (the sampling
// edge included). Proves the specification's "Configuration", "Loop filter" and "Reset and restart":
// each field is taken only at a sampling edge, with its clamp, the integral shifts are ki and in
// lock max(ki, ceil((kp + 13) / 2)), each plus the increment's leading zeros (capped at 31), and
// the frequency clamp is inc/64.
module bs_formal_config (
    input wire        clk,
    input wire        rst_n,
    input wire        lk_cfg_load,
    input wire [ 2:0] cfg_line_code,
    input wire [31:0] cfg_nco_inc,
    input wire [ 3:0] cfg_kp_shift,
    input wire [ 3:0] cfg_ki_shift,
    input wire [ 1:0] cfg_lock_window,
    input wire [ 7:0] cfg_lock_count,
    input wire [ 7:0] cfg_unlock_count,
    input wire [ 7:0] cfg_dropout_bits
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

  bs_config u_config (
      .clk             (clk),
      .rst_n           (rst_n),
      .lk_cfg_load     (lk_cfg_load),
      .cfg_line_code   (cfg_line_code),
      .cfg_nco_inc     (cfg_nco_inc),
      .cfg_kp_shift    (cfg_kp_shift),
      .cfg_ki_shift    (cfg_ki_shift),
      .cfg_lock_window (cfg_lock_window),
      .cfg_lock_count  (cfg_lock_count),
      .cfg_unlock_count(cfg_unlock_count),
      .cfg_dropout_bits(cfg_dropout_bits),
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

  reg            fv_up_q;
  // A sampling edge has been seen since reset: the fields without a stated reset value are checked
  // from then on.
  reg            fv_loaded_q;
  // The configuration as sampled at the last sampling edge, with the specification's clamps.
  reg     [ 2:0] fv_code_q;
  reg     [31:0] fv_inc_q;
  reg     [ 3:0] fv_kp_q;
  reg     [ 3:0] fv_ki_q;
  reg     [ 1:0] fv_window_q;
  reg     [ 7:0] fv_lock_count_q;
  reg     [ 7:0] fv_unlock_count_q;
  reg     [ 8:0] fv_dropout_q;

  wire    [ 2:0] fv_code_in;
  wire           fv_biphase_in;
  wire    [31:0] fv_inc_max_in;
  wire    [31:0] fv_inc_in;
  wire           fv_biphase;
  reg     [ 5:0] fv_ki_sum;
  // In lock: the floor ceil((kp + 13) / 2) of the sampled kp, the larger of it and ki, and that
  // plus L before and after the cap at 31.
  wire    [ 4:0] fv_kp_plus_13;
  wire    [ 4:0] fv_ki_floor;
  wire    [ 4:0] fv_ki_locked;
  reg     [ 5:0] fv_ki_lock_uncapped;
  wire    [ 5:0] fv_ki_lock_sum;
  // A sample taken and no sampling edge at the last edge: both shifts show the sampled values.
  reg            fv_load_prev_q;
  wire           fv_shifts_settled;
  integer        i;
  integer        j;

  assign fv_code_in = (cfg_line_code == BS_CODE_RESERVED) ? BS_CODE_NRZL : cfg_line_code;
  assign fv_biphase_in = fv_code_in == BS_CODE_BIPHL || fv_code_in == BS_CODE_BIPHM ||
      fv_code_in == BS_CODE_BIPHS;
  // 2^13 to 2^29 for the NRZ codes and RNRZ-L, 2^13 to 2^28 for Bi-phase.
  assign fv_inc_max_in = fv_biphase_in ? 32'h1000_0000 : 32'h2000_0000;
  assign fv_inc_in = (cfg_nco_inc < 32'h0000_2000) ? 32'h0000_2000 :
      (cfg_nco_inc > fv_inc_max_in) ? fv_inc_max_in : cfg_nco_inc;
  assign fv_biphase = fv_code_q == BS_CODE_BIPHL || fv_code_q == BS_CODE_BIPHM ||
      fv_code_q == BS_CODE_BIPHS;

  // L: the leading zeros of the sampled increment (2^L < 2^32/inc <= 2^(L+1)).
  always @(*) begin
    fv_ki_sum = {2'b00, fv_ki_q};
    for (i = 0; i < 32; i = i + 1) begin
      if (fv_inc_q[i]) fv_ki_sum = {2'b00, fv_ki_q} + 6'd31 - i[5:0];
    end
    if (fv_ki_sum > 6'd31) fv_ki_sum = 6'd31;
  end

  assign fv_kp_plus_13 = {1'b0, fv_kp_q} + 5'd13;
  assign fv_ki_floor   = fv_kp_plus_13 / 5'd2 + {4'd0, fv_kp_plus_13[0]};
  assign fv_ki_locked  = ({1'b0, fv_ki_q} >= fv_ki_floor) ? {1'b0, fv_ki_q} : fv_ki_floor;
  always @(*) begin
    fv_ki_lock_uncapped = {1'b0, fv_ki_locked};
    for (j = 0; j < 32; j = j + 1) begin
      if (fv_inc_q[j]) fv_ki_lock_uncapped = {1'b0, fv_ki_locked} + 6'd31 - j[5:0];
    end
  end
  assign fv_ki_lock_sum = (fv_ki_lock_uncapped > 6'd31) ? 6'd31 : fv_ki_lock_uncapped;

  always @(posedge clk) fv_load_prev_q <= lk_cfg_load;
  assign fv_shifts_settled = fv_loaded_q && !fv_load_prev_q;

  // The first clock is in reset; after it rst_n is free (reset in operation).
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @* if (fv_first) assume (!rst_n);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_up_q           <= 1'b0;
      fv_loaded_q       <= 1'b0;
      fv_code_q         <= BS_CODE_NRZL;
      fv_inc_q          <= 32'h0000_2000;
      fv_kp_q           <= 4'd1;
      fv_ki_q           <= 4'd0;
      fv_window_q       <= 2'd0;
      fv_lock_count_q   <= 8'd0;
      fv_unlock_count_q <= 8'd0;
      fv_dropout_q      <= 9'd0;
    end else begin
      fv_up_q <= 1'b1;
      if (lk_cfg_load) begin
        fv_loaded_q       <= 1'b1;
        fv_code_q         <= fv_code_in;
        fv_inc_q          <= fv_inc_in;
        fv_kp_q           <= (cfg_kp_shift == 4'd0) ? 4'd1 : cfg_kp_shift;
        fv_ki_q           <= cfg_ki_shift;
        fv_window_q       <= cfg_lock_window;
        fv_lock_count_q   <= cfg_lock_count;
        fv_unlock_count_q <= cfg_unlock_count;
        fv_dropout_q      <= (cfg_dropout_bits == 8'd0) ? 9'd256 : {1'b0, cfg_dropout_bits};
      end
    end
  end

  always @(posedge clk) begin
    // Reset: NRZ-L, increment 2^13, kp 1.
    if (rst_n) begin
      a_code : assert (cf_code == fv_code_q);
      a_biphase : assert (cf_biphase == fv_biphase);
      a_inc : assert (cf_inc == fv_inc_q);
      a_freq_limit : assert (cf_freq_limit == fv_inc_q >> 6);
      a_kp : assert (cf_kp_shift == fv_kp_q);
    end
    if (rst_n && fv_loaded_q) begin
      a_window : assert (cf_lock_window == fv_window_q);
      a_lock_count : assert (cf_lock_count == fv_lock_count_q);
      a_unlock_count : assert (cf_unlock_count == fv_unlock_count_q);
      a_dropout : assert (cf_dropout_bits == fv_dropout_q);
    end
    // The integral shift follows the sampled increment one clock later.
    if (rst_n && fv_loaded_q && !$past(lk_cfg_load)) begin
      a_ki : assert ({1'b0, cf_ki_shift} == fv_ki_sum);
      a_ki_lock : assert ({1'b0, cf_ki_lock_shift} == fv_ki_lock_sum);
    end
    // In the clock after a sampling edge both shifts are still those of the configuration before
    // it (a loop-filter update made after the clear takes the old shift).
    if (rst_n && $past(rst_n) && $past(fv_loaded_q) && $past(lk_cfg_load)) begin
      a_ki_before : assert ({1'b0, cf_ki_shift} == $past(fv_ki_sum));
      a_ki_lock_before : assert ({1'b0, cf_ki_lock_shift} == $past(fv_ki_lock_sum));
    end
  end

  always @(posedge clk) begin
    if (rst_n && fv_up_q) begin
      c_inc_low : cover (fv_loaded_q && cf_inc == 32'h0000_2000 && cfg_nco_inc == 32'd0);
      c_inc_high_biphase : cover (cf_inc == 32'h1000_0000 && cf_biphase);
      c_inc_high_nrz : cover (cf_inc == 32'h2000_0000 && !cf_biphase);
      c_code_reserved : cover ($past(lk_cfg_load) && $past(cfg_line_code) == BS_CODE_RESERVED);
      c_ki_capped : cover (fv_loaded_q && !$past(lk_cfg_load) && cf_ki_shift == 5'd31);
      // The in-lock shift: raised to the floor above ki, ki above the floor, and the cap at 31
      // reached by the in-lock shift where the acquiring one is below it.
      c_ki_lock_floor :
      cover (fv_shifts_settled && fv_ki_floor > {1'b0, fv_ki_q} && cf_ki_lock_shift != cf_ki_shift &&
             cf_ki_lock_shift != 5'd31);
      c_ki_lock_above_floor :
      cover (fv_shifts_settled && {1'b0, fv_ki_q} > fv_ki_floor && cf_ki_lock_shift == cf_ki_shift &&
             cf_ki_lock_shift != 5'd31);
      c_ki_lock_capped :
      cover (fv_shifts_settled && fv_ki_lock_uncapped > 6'd31 && cf_ki_lock_shift == 5'd31 &&
             cf_ki_shift != 5'd31);
      c_dropout_256 : cover (fv_loaded_q && cf_dropout_bits == 9'd256);
      c_held : cover (fv_loaded_q && !$past(lk_cfg_load) && $past(cfg_lock_count) != cf_lock_count);
    end
  end

endmodule
