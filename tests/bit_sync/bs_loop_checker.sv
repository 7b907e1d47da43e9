// bs_loop_checker.sv: bound checker of pcm_bit_sync's loop, written from the specification ("NCO
// and bit timing", "Loop filter", "Lock detection", "Configuration"): one mid event and one wrap
// per cell, the frequency term and the port inside the clamp inc/64, the sampled increment inside
// its range, lock only after a full window of transitions. Verilator builds only.

// verilator coverage_off
module bs_loop_checker (
    input logic        clk,
    input logic        rs_rst_n,
    input logic        restart,
    input logic        li_edge,
    input logic        nc_wrap,
    input logic        nc_mid,
    input logic [31:0] lf_freq,
    input logic [31:0] stat_freq_offset,
    input logic [31:0] cf_inc,
    input logic [31:0] cf_freq_limit,
    input logic        cf_biphase,
    input logic [ 1:0] cf_lock_window,
    input logic        lk_restart,
    input logic        stat_lock
);
  localparam logic [31:0] INC_MIN = 32'h0000_2000;
  localparam logic [31:0] INC_MAX_NRZ = 32'h2000_0000;
  localparam logic [31:0] INC_MAX_BIPHASE = 32'h1000_0000;

  logic          ck_wrap_seen;
  integer        ck_mids;  // mid events since the last wrap
  integer        ck_edges;  // transitions since the last acquisition restart, saturating
  logic          ck_restart_prev;
  logic          ck_lock_prev;
  logic   [31:0] ck_freq_mag;
  logic   [31:0] ck_port_mag;

  always_comb begin
    ck_freq_mag = lf_freq[31] ? -lf_freq : lf_freq;
    ck_port_mag = stat_freq_offset[31] ? -stat_freq_offset : stat_freq_offset;
  end

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      ck_wrap_seen    <= 1'b0;
      ck_mids         <= 0;
      ck_edges        <= 0;
      ck_restart_prev <= 1'b1;
      ck_lock_prev    <= 1'b0;
    end else begin
      ck_restart_prev <= lk_restart || restart;
      ck_lock_prev    <= stat_lock;
      if (nc_wrap) begin
        ck_wrap_seen <= 1'b1;
        ck_mids      <= 0;
      end else if (nc_mid) begin
        ck_mids <= ck_mids + 1;
      end
      // The edge of a restart clock is counted in the new window: never fewer than the block's.
      if (lk_restart || restart) ck_edges <= li_edge ? 1 : 0;
      else if (li_edge && ck_edges < 1000) ck_edges <= ck_edges + 1;
    end
  end

  a_wrap_not_mid :
  assert property (@(posedge clk) disable iff (!rs_rst_n) !(nc_wrap && nc_mid));
  a_one_mid_per_cell :
  assert property (@(posedge clk) disable iff (!rs_rst_n) nc_wrap && ck_wrap_seen |-> ck_mids == 1);
  a_mid_once :
  assert property (@(posedge clk) disable iff (!rs_rst_n) nc_mid |-> ck_mids == 0);
  a_freq_clamp :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_freq_mag <= cf_freq_limit);
  a_clamp_is_inc_64 :
  assert property (@(posedge clk) disable iff (!rs_rst_n) cf_freq_limit == cf_inc >> 6);
  a_port_clamp :
  assert property (@(posedge clk) disable iff (!rs_rst_n) !ck_restart_prev |->
                   ck_port_mag <= cf_freq_limit);
  a_inc_range :
  assert property (@(posedge clk) disable iff (!rs_rst_n) cf_inc >= INC_MIN &&
                   cf_inc <= (cf_biphase ? INC_MAX_BIPHASE : INC_MAX_NRZ));
  a_lock_after_window :
  assert property (@(posedge clk) disable iff (!rs_rst_n) stat_lock && !ck_lock_prev |->
                   ck_edges >= (16 << cf_lock_window));
  a_no_lock_in_restart :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_restart_prev |-> !stat_lock ||
                   !ck_lock_prev);

endmodule
