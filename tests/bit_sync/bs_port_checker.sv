// bs_port_checker.sv: bound checker of pcm_bit_sync's outputs, written from the specification
// ("Outputs and timing", "Lock detection", "Test plan"): one strobe per out_clk rise, out_bit and
// out_data change only with a strobe, the strobe interval within the rate range of the sampled
// increment, the loss counter never down and saturating. Verilator builds only.

// verilator coverage_off
module bs_port_checker (
    input logic        clk,
    input logic        rs_rst_n,
    input logic        out_strobe,
    input logic        out_bit,
    input logic        out_clk,
    input logic        out_data,
    input logic        stat_lock,
    input logic [15:0] stat_lock_losses,
    input logic [31:0] cf_inc,
    input logic [ 3:0] cf_kp_shift,
    input logic        cf_biphase,
    input logic        lk_restart
);
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;

  // Strobes since the last out_clk rise, counted from the first rise after reset.
  logic          ck_rise_seen;
  integer        ck_strobes;
  // Clocks since the last strobe, and whether the interval saw a restart or an unlocked clock.
  logic   [63:0] ck_interval;
  logic          ck_strobe_seen;
  logic          ck_restarted;
  logic          ck_unlocked;
  logic          ck_clk_prev;
  // Rate range of one cell in clocks: 2^32 / inc at the frequency term's clamp (+-1/64), each of
  // up to two proportional steps per cell (2^-kp of at most 1/2 bit; 1/4 for Bi-phase) and one
  // clock of rounding; unlocked Bi-phase also a half-bit flip (the cell cut by half a bit).
  logic   [63:0] ck_nominal;
  logic   [63:0] ck_step;
  logic   [63:0] ck_min;
  logic   [63:0] ck_max;

  always_comb begin
    ck_nominal = (cf_inc == 32'd0) ? 64'd0 : (64'd1 << 32) / {32'd0, cf_inc};
    ck_step    = (cf_biphase ? ck_nominal >> 2 : ck_nominal >> 1) >> cf_kp_shift;
    ck_min     = ck_nominal * 64 / 65 - 2 * ck_step - 1;
    if (cf_biphase && ck_unlocked) ck_min = ck_min / 2;
    ck_max = (ck_nominal * 64 + 62) / 63 + 2 * ck_step + 1;
  end

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      ck_rise_seen   <= 1'b0;
      ck_strobes     <= 0;
      ck_interval    <= 64'd0;
      ck_strobe_seen <= 1'b0;
      ck_restarted   <= 1'b0;
      ck_unlocked    <= 1'b0;
      ck_clk_prev    <= 1'b0;
    end else begin
      ck_clk_prev <= out_clk;
      if (out_clk && !ck_clk_prev) begin
        ck_rise_seen <= 1'b1;
        ck_strobes   <= out_strobe ? 1 : 0;
      end else if (out_strobe) begin
        ck_strobes <= ck_strobes + 1;
      end
      if (out_strobe) begin
        ck_strobe_seen <= 1'b1;
        ck_interval    <= 64'd1;
        ck_restarted   <= lk_restart;
        ck_unlocked    <= !stat_lock;
      end else begin
        ck_interval  <= ck_interval + 64'd1;
        ck_restarted <= ck_restarted || lk_restart;
        ck_unlocked  <= ck_unlocked || !stat_lock;
      end
    end
  end

  // A rise of out_clk comes after exactly one strobe since the rise before.
  a_one_strobe_per_rise :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_clk && !ck_clk_prev &&
                   ck_rise_seen |-> ck_strobes == 1);
  a_bit_with_strobe :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_bit != $past(out_bit) |-> out_strobe);
  a_data_with_strobe :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_data != $past(
      out_data
  ) |-> out_strobe);
  a_strobe_one_clock :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_strobe |=> !out_strobe);
  a_strobe_rate :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_strobe && ck_strobe_seen &&
                   !ck_restarted && !lk_restart |->
                   ck_interval >= ck_min && ck_interval <= ck_max);
  a_losses_step :
  assert property (@(posedge clk) disable iff (!rs_rst_n) stat_lock_losses == $past(
      stat_lock_losses
  ) || stat_lock_losses == $past(
      stat_lock_losses
  ) + 16'd1);
  a_losses_saturate :
  assert property (@(posedge clk) disable iff (!rs_rst_n) $past(
      stat_lock_losses
  ) == COUNT_MAX |-> stat_lock_losses == COUNT_MAX);

endmodule
