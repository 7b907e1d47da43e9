// bs_loop_checker.sv: bound checker of pcm_bit_sync's loop, from the specification (Verilator
// builds): the filtered level and its transitions, the sampled configuration and both integral
// shifts, the phase equation and flip rule, one mid event and one wrap per cell, the detector's
// classes and error samples, the steps, the frequency term (clamp, shift by stat_lock, updates at
// sampling edges), the decision band, the counted samples and decisions, lock after a full window
// and the pull-in span: formal properties as SVA.

// verilator coverage_off
module bs_loop_checker (
    input logic        clk,
    input logic        rs_rst_n,
    input logic        restart,
    input logic        line_in,
    input logic        li_level,
    input logic        li_edge,
    input logic [ 2:0] cfg_line_code,
    input logic [31:0] cfg_nco_inc,
    input logic [ 3:0] cfg_kp_shift,
    input logic [ 3:0] cfg_ki_shift,
    input logic [ 1:0] cfg_lock_window,
    input logic [ 7:0] cfg_lock_count,
    input logic [ 7:0] cfg_unlock_count,
    input logic [ 7:0] cfg_dropout_bits,
    input logic [ 2:0] cf_code,
    input logic [ 3:0] cf_kp_shift,
    input logic [ 4:0] cf_ki_shift,
    input logic [ 4:0] cf_ki_lock_shift,
    input logic [ 7:0] cf_lock_count,
    input logic [ 7:0] cf_unlock_count,
    input logic [ 8:0] cf_dropout_bits,
    input logic [31:0] nc_phase,
    input logic [ 1:0] nc_phase_band,
    input logic [31:0] nc_step_q,
    input logic        nc_wrap,
    input logic        nc_mid,
    input logic [31:0] lf_pcorr,
    input logic [31:0] lf_freq,
    input logic [ 4:0] lf_ki_sel,
    input logic        lf_tr_valid,
    input logic        lf_tr_inphase,
    input logic        lf_tr_mid,
    input logic [ 7:0] lf_tr_err,
    input logic [20:0] id_sum_q,
    input logic [31:0] stat_freq_offset,
    input logic [31:0] cf_inc,
    input logic [31:0] cf_freq_limit,
    input logic        cf_biphase,
    input logic [ 1:0] cf_lock_window,
    input logic        lk_restart,
    input logic        lk_flip,
    input logic        stat_lock
);
  localparam logic [31:0] INC_MIN = 32'h0000_2000;
  localparam logic [31:0] INC_MAX_NRZ = 32'h2000_0000;
  localparam logic [31:0] INC_MAX_BIPHASE = 32'h1000_0000;
  localparam logic [2:0] CODE_NRZL = 3'd0;
  localparam logic [2:0] CODE_BIPHL = 3'd3;
  localparam logic [2:0] CODE_BIPHM = 3'd4;
  localparam logic [2:0] CODE_BIPHS = 3'd5;
  localparam logic [2:0] CODE_RESERVED = 3'd7;
  localparam int PULLIN_TRANSITIONS = 32;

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
  // Nor from a window that ends in the pull-in span, the first 32 transitions after the restart.
  a_lock_after_pullin :
  assert property (@(posedge clk) disable iff (!rs_rst_n) stat_lock && !ck_lock_prev |->
                   ck_edges > PULLIN_TRANSITIONS);
  a_no_lock_in_restart :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_restart_prev |-> !stat_lock ||
                   !ck_lock_prev);

  // ---------------------------------------------------------------- line input
  // The line as captured at the last seven edges, the newest in bit 0 (0 in reset, as the flops).
  logic [6:0] ck_line;
  logic       ck_level_prev;
  logic       ck_up;
  logic [2:0] ck_window;

  assign ck_window = ck_line[4:2];

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      ck_line       <= 7'd0;
      ck_level_prev <= 1'b0;
      ck_up         <= 1'b0;
    end else begin
      ck_line       <= {ck_line[5:0], line_in};
      ck_level_prev <= li_level;
      ck_up         <= 1'b1;
    end
  end

  // The level shown after edge E + 3 is the majority of the captures at E + 1, E and E - 1.
  a_level_majority :
  assert property (@(posedge clk) disable iff (!rs_rst_n) li_level == ((ck_window[0] &&
                   ck_window[1]) || (ck_window[0] && ck_window[2]) || (ck_window[1] &&
                   ck_window[2])));
  a_edge_is_change :
  assert property (@(posedge clk) disable iff (!rs_rst_n) li_edge == (li_level != ck_level_prev));
  // Transitions two clocks apart or more, unless the line toggled at five captures in a row.
  a_edges_apart :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up && li_edge && $past(
      li_edge
  ) |-> ck_line[6:2] == 5'b10101 || ck_line[6:2] == 5'b01010);

  // ---------------------------------------------------------------- configuration
  // The configuration as sampled at the last sampling edge, with the specification's clamps.
  logic [ 2:0] ck_code;
  logic [31:0] ck_inc;
  logic [ 3:0] ck_kp;
  logic [ 3:0] ck_ki;
  logic [ 1:0] ck_window_sel;
  logic [ 7:0] ck_lock_count;
  logic [ 7:0] ck_unlock_count;
  logic [ 8:0] ck_dropout;
  logic        ck_loaded;
  logic        ck_load_prev;
  logic [ 2:0] ck_code_in;
  logic [31:0] ck_inc_max_in;
  logic [31:0] ck_inc_in;
  logic [ 5:0] ck_lead_zeros;
  logic [ 5:0] ck_ki_sum;
  logic [ 5:0] ck_ki_floor;
  logic [ 5:0] ck_ki_locked;
  logic [ 5:0] ck_ki_lock_sum;
  // Both integral shifts of the configuration one clock before: each follows the sample by one
  // clock ("Loop filter").
  logic [ 4:0] ck_ki_before;
  logic [ 4:0] ck_ki_lock_before;

  always_comb begin
    ck_code_in = (cfg_line_code == CODE_RESERVED) ? CODE_NRZL : cfg_line_code;
    ck_inc_max_in = (ck_code_in == CODE_BIPHL || ck_code_in == CODE_BIPHM ||
                     ck_code_in == CODE_BIPHS) ? INC_MAX_BIPHASE : INC_MAX_NRZ;
    ck_inc_in     = (cfg_nco_inc < INC_MIN) ? INC_MIN :
        (cfg_nco_inc > ck_inc_max_in) ? ck_inc_max_in : cfg_nco_inc;
    // L, the leading zeros of the sampled increment; the acquiring shift ki + L, capped at 31.
    ck_lead_zeros = 6'd0;
    for (int i = 0; i < 32; i++) begin
      if (ck_inc[i]) ck_lead_zeros = 6'd31 - 6'(i);
    end
    ck_ki_sum = {2'b00, ck_ki} + ck_lead_zeros;
    if (ck_ki_sum > 6'd31) ck_ki_sum = 6'd31;
    // The in-lock shift max(ki, ceil((kp + 13) / 2)) + L, capped at 31, from the sampled kp.
    ck_ki_floor    = ({2'b00, ck_kp} + 6'd13) / 6'd2 + ({2'b00, ck_kp} + 6'd13) % 6'd2;
    ck_ki_locked   = ({2'b00, ck_ki} > ck_ki_floor) ? {2'b00, ck_ki} : ck_ki_floor;
    ck_ki_lock_sum = ck_ki_locked + ck_lead_zeros;
    if (ck_ki_lock_sum > 6'd31) ck_ki_lock_sum = 6'd31;
  end

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      ck_code           <= CODE_NRZL;
      ck_inc            <= INC_MIN;
      ck_kp             <= 4'd1;
      ck_ki             <= 4'd0;
      ck_window_sel     <= 2'd0;
      ck_lock_count     <= 8'd0;
      ck_unlock_count   <= 8'd0;
      ck_dropout        <= 9'd0;
      ck_loaded         <= 1'b0;
      ck_load_prev      <= 1'b0;
      ck_ki_before      <= 5'd0;
      ck_ki_lock_before <= 5'd0;
    end else begin
      ck_load_prev      <= lk_restart;
      ck_ki_before      <= ck_ki_sum[4:0];
      ck_ki_lock_before <= ck_ki_lock_sum[4:0];
      if (lk_restart) begin
        ck_loaded       <= 1'b1;
        ck_code         <= ck_code_in;
        ck_inc          <= ck_inc_in;
        ck_kp           <= (cfg_kp_shift == 4'd0) ? 4'd1 : cfg_kp_shift;
        ck_ki           <= cfg_ki_shift;
        ck_window_sel   <= cfg_lock_window;
        ck_lock_count   <= cfg_lock_count;
        ck_unlock_count <= cfg_unlock_count;
        ck_dropout      <= (cfg_dropout_bits == 8'd0) ? 9'd256 : {1'b0, cfg_dropout_bits};
      end
    end
  end

  a_cfg_code :
  assert property (@(posedge clk) disable iff (!rs_rst_n) cf_code == ck_code);
  a_cfg_biphase :
  assert property (@(posedge clk) disable iff (!rs_rst_n) cf_biphase == (ck_code == CODE_BIPHL ||
                   ck_code == CODE_BIPHM || ck_code == CODE_BIPHS));
  a_cfg_inc :
  assert property (@(posedge clk) disable iff (!rs_rst_n) cf_inc == ck_inc);
  a_cfg_kp :
  assert property (@(posedge clk) disable iff (!rs_rst_n) cf_kp_shift == ck_kp);
  a_cfg_lock :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_loaded |->
                   cf_lock_window == ck_window_sel && cf_lock_count == ck_lock_count &&
                   cf_unlock_count == ck_unlock_count && cf_dropout_bits == ck_dropout);
  // The integral shift follows the sampled increment one clock later.
  a_cfg_ki :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_loaded && !ck_load_prev |->
                   {1'b0, cf_ki_shift} == ck_ki_sum);
  // The in-lock integral shift, its floor from the sampled kp, follows the sample one clock later.
  a_cfg_ki_lock :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up |->
                   cf_ki_lock_shift == ck_ki_lock_before);

  // ---------------------------------------------------------------- NCO
  // phase(k+1) = (phase(k) + inc + f(k) + p(k) + flip(k) x 2^31) mod 2^32, inc + f reaching the
  // phase one clock after f. A wrap is an edge at which the sum carries out of 32 bits; a mid
  // event is the first edge of a cell at which the phase holds bit 31 set. A flip request waits
  // for the second edge after a wrap or mid event, taken only when the edge between was none and
  // the step alone would neither wrap there nor first reach 2^31 in the cell. An acquisition
  // restart (lk_restart high in the clock of a sampling edge) drops a flip not yet applied: the
  // request of that clock and one still waiting. Sums are taken 35 bits wide and signed (the
  // proportional step is signed), so none overflows.
  localparam logic signed [34:0] TURN = 35'sh1_0000_0000;
  localparam logic signed [34:0] HALF = 35'sh0_8000_0000;
  localparam logic [31:0] HALF_TURN = 32'h8000_0000;

  logic        [31:0] ck_phase;
  logic        [31:0] ck_step;
  logic               ck_pending;  // a flip requested, not yet applied
  logic               ck_half_seen;  // the cell has had its mid event
  logic        [ 1:0] ck_since;  // edges since the last event: 0 if the last edge was one, to 3
  logic               ck_wrap_next;
  logic               ck_mid_next;
  logic signed [34:0] ck_phase_wide;
  logic signed [34:0] ck_step_wide;
  logic signed [34:0] ck_pcorr_wide;
  logic signed [34:0] ck_plain_sum;
  logic        [31:0] ck_plain_phase;
  logic               ck_plain_wraps;
  logic               ck_plain_mid;
  logic               ck_request;
  logic               ck_flip;
  logic signed [34:0] ck_sum;
  logic        [31:0] ck_phase_next;
  logic               ck_wrap_now;
  logic               ck_mid_now;
  // What the outputs show: the last two edges' events ([0] the last), the phase the last edge
  // would have given without a flip, and the model's flip at the last edge. A phase half a turn
  // off the unflipped one is a flip the checker sees.
  logic        [ 1:0] ck_out_events;
  logic        [31:0] ck_out_plain;
  logic               ck_rule;
  logic               ck_flipped;
  // No flip request since the last sampling edge (high from reset): a flip then would be one
  // that a restart dropped.
  logic               ck_flip_stale;

  always_comb begin
    // The unflipped sum and the events it alone would make.
    ck_phase_wide  = {3'b000, ck_phase};
    ck_step_wide   = {3'b000, ck_step};
    ck_pcorr_wide  = {{3{lf_pcorr[31]}}, lf_pcorr};
    ck_plain_sum   = ck_phase_wide + ck_step_wide + ck_pcorr_wide;
    ck_plain_phase = ck_plain_sum[31:0];
    ck_plain_wraps = ck_plain_sum >= TURN;
    ck_plain_mid   = !ck_plain_wraps && !ck_half_seen && ck_plain_phase >= HALF_TURN;
    // The flip rule: this edge is V + 2 when the last edge (V + 1) was no event and the one
    // before it (V) was one.
    ck_request     = (lk_flip || ck_pending) && !lk_restart;
    ck_flip        = ck_request && ck_since == 2'd1 && !ck_plain_wraps && !ck_plain_mid;
    // The sum with the flip and the events of this edge.
    ck_sum         = ck_plain_sum + (ck_flip ? HALF : 35'sd0);
    ck_phase_next  = ck_sum[31:0];
    ck_wrap_now    = ck_sum >= TURN;
    ck_mid_now     = !ck_wrap_now && !ck_half_seen && ck_phase_next >= HALF_TURN;
    ck_flipped     = ck_up && nc_phase != ck_out_plain;
  end

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      ck_phase      <= 32'd0;
      ck_step       <= INC_MIN;
      ck_pending    <= 1'b0;
      ck_half_seen  <= 1'b0;
      ck_since      <= 2'd3;
      ck_wrap_next  <= 1'b0;
      ck_mid_next   <= 1'b0;
      ck_out_events <= 2'd0;
      ck_out_plain  <= 32'd0;
      ck_rule       <= 1'b0;
      ck_flip_stale <= 1'b1;
    end else begin
      ck_phase <= ck_phase_next;
      ck_step <= cf_inc + lf_freq;
      ck_pending <= ck_request && !ck_flip;
      ck_half_seen <= !ck_wrap_now && (ck_half_seen || ck_mid_now);
      ck_since <= (ck_wrap_now || ck_mid_now) ? 2'd0 : (ck_since == 2'd3) ? 2'd3 : ck_since + 2'd1;
      ck_wrap_next <= ck_wrap_now;
      ck_mid_next <= ck_mid_now;
      ck_out_events <= {ck_out_events[0], nc_wrap || nc_mid};
      ck_out_plain <= nc_phase + ck_step + lf_pcorr;
      ck_rule <= ck_flip;
      ck_flip_stale <= lk_restart || (ck_flip_stale && !lk_flip);
    end
  end

  // The phase equation with its flip rule, and the wrap and mid events of each edge.
  a_phase :
  assert property (@(posedge clk) disable iff (!rs_rst_n) nc_phase == ck_phase);
  a_wrap_event :
  assert property (@(posedge clk) disable iff (!rs_rst_n) nc_wrap == ck_wrap_next);
  a_mid_event :
  assert property (@(posedge clk) disable iff (!rs_rst_n) nc_mid == ck_mid_next);
  // The step register is the step the model adds (the decision band below reads it).
  a_step_register :
  assert property (@(posedge clk) disable iff (!rs_rst_n) nc_step_q == ck_step);
  // Each edge moves the phase by its step, or by its step and half a turn (a flip), and a flip
  // comes exactly where the rule puts it.
  a_step_or_flip :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up |->
                   nc_phase == ck_out_plain || nc_phase == (ck_out_plain ^ HALF_TURN));
  a_flip_rule :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up |-> ck_flipped == ck_rule);
  // A flip only at V + 2: an event two edges before, none at the edge before.
  a_flip_second_edge :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_flipped |-> ck_out_events == 2'b10);
  // From the first half the flip makes the mid event, from the second half (the phase at or
  // above 2^31 after the mid event) a wrap: either comes two edges after the event before it.
  a_flip_first_half :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_flipped && ck_mids == 0 |-> nc_mid);
  a_flip_second_half :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_flipped && ck_mids != 0 &&
                   ck_out_plain[31] |-> nc_wrap);
  // An acquisition restart drops a flip not yet applied: none at the sampling edge, and none
  // after it until a new request.
  a_no_flip_at_restart :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_flipped |-> !ck_restart_prev);
  a_restart_drops_pending :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_flipped |-> !ck_flip_stale);

  // ---------------------------------------------------------------- phase detector, loop filter
  // e read in the li_edge clock, both shifts in the next, the phase step and the frequency update
  // at the edge after that.
  logic        ck_edge1;
  logic        ck_edge2;
  logic        ck_edge3;
  logic [31:0] ck_err1;
  logic [31:0] ck_pstep2;
  logic [31:0] ck_ishift2;
  logic        ck_restart2;
  logic        ck_restart3;
  logic        ck_restarted;
  logic [31:0] ck_freq_next3;
  logic [31:0] ck_err;
  logic        ck_inphase;
  logic        ck_mid_class;
  logic [32:0] ck_freq_sum;
  logic [31:0] ck_freq_next;
  // The integral shift taken in this clock: the in-lock one when stat_lock is 1, the acquiring one
  // otherwise, each of the configuration one clock before. The shifts of a transition captured
  // four edges before a sampling edge, taken in the clock after that edge, use the configuration
  // before it, and the acquiring shift (stat_lock is 0 from that edge).
  logic [ 4:0] ck_ki_taken;

  always_comb begin
    // e: the phase, signed (NRZ codes, RNRZ-L), or its bits 30 to 0 as a signed 31-bit number.
    ck_err = cf_biphase ? {nc_phase[30], nc_phase[30:0]} : nc_phase;
    // In phase: -1/4 <= e < 1/4 bit (NRZ), -1/8 <= e < 1/8 bit (Bi-phase).
    ck_inphase = cf_biphase ?
        ($signed(ck_err) >= -32'sh2000_0000 && $signed(ck_err) < 32'sh2000_0000) :
        ($signed(ck_err) >= -32'sh4000_0000 && $signed(ck_err) < 32'sh4000_0000);
    // Mid: the phase from 1/4 to 3/4 bit; boundary otherwise.
    ck_mid_class = nc_phase >= 32'h4000_0000 && nc_phase < 32'hC000_0000;
    ck_ki_taken = stat_lock ? ck_ki_lock_before : ck_ki_before;
    // f := clamp(f - (e >>> (k + L)), inc/64), the shift of -e taken as ~e >>> s.
    ck_freq_sum = {lf_freq[31], lf_freq} + {ck_ishift2[31], ck_ishift2};
    ck_freq_next = ($signed(ck_freq_sum) > $signed({1'b0, cf_freq_limit})) ?
        cf_freq_limit : ($signed(ck_freq_sum) < -$signed({1'b0, cf_freq_limit})) ? -cf_freq_limit :
        ck_freq_sum[31:0];
  end

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      ck_edge1      <= 1'b0;
      ck_edge2      <= 1'b0;
      ck_edge3      <= 1'b0;
      ck_err1       <= 32'd0;
      ck_pstep2     <= 32'd0;
      ck_ishift2    <= 32'd0;
      ck_restart2   <= 1'b0;
      ck_restart3   <= 1'b0;
      ck_restarted  <= 1'b0;
      ck_freq_next3 <= 32'd0;
    end else begin
      ck_edge1 <= li_edge;
      ck_edge2 <= ck_edge1;
      ck_edge3 <= ck_edge2;
      if (li_edge) ck_err1 <= ck_err;
      // p = -(e >>> kp), the shift of -e taken as ~e >>> kp.
      ck_pstep2     <= 32'($signed(~ck_err1) >>> cf_kp_shift);
      ck_ishift2    <= 32'($signed(~ck_err1) >>> ck_ki_taken);
      ck_restart2   <= lk_restart;
      ck_restart3   <= ck_restart2;
      ck_restarted  <= lk_restart;
      ck_freq_next3 <= ck_freq_next;
    end
  end

  a_tr_valid :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up |-> lf_tr_valid == $past(li_edge));
  a_tr_inphase :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up && lf_tr_valid |->
                   lf_tr_inphase == $past(
      ck_inphase
  ));
  a_tr_mid :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up && lf_tr_valid |->
                   lf_tr_mid == $past(
      ck_mid_class
  ));
  // The proportional step: nonzero only in the clock two after a transition's.
  a_pstep :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up |->
                   lf_pcorr == (ck_edge2 ? ck_pstep2 : 32'd0));
  a_freq_restart :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_restarted |-> lf_freq == 32'd0);
  a_freq_update :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up && !ck_restarted && !ck_edge3 |->
                   lf_freq == $past(
      lf_freq
  ));
  // At a sampling edge X, with E the transition's capture edge: for E = X-6 (its update due at X)
  // and E = X-5 (due at X+1, its shift clock the sampling edge's) the update is lost, so f holds its
  // cleared value over X+1 (ck_restart3: the clock after X+1); for E = X-4 it is made at X+2, after
  // the clear, with the acquiring integral shift of the configuration before X (a_freq_value, the
  // shift the checker's own, taken one clock after each sample; a_unlocked_after_sampling:
  // stat_lock is 0 in the clock in which that transition's shifts are taken).
  a_freq_lost :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up && ck_restart3 && !ck_restarted |->
                   lf_freq == $past(
      lf_freq
  ));
  a_freq_value :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up && !ck_restarted && ck_edge3 &&
                   !ck_restart3 |-> lf_freq == ck_freq_next3);
  // The acquiring integral shift is ki + L of the configuration one clock before (from the first
  // sampling edge on: no transition reaches the shifts before it).
  a_ki_shift_follows :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up |-> cf_ki_shift == ck_ki_before);
  // The loop filter's select, by stat_lock of the same clock, checked in every clock: on a rated
  // line a transition's shifts fall in the clock just after stat_lock changes only next to a
  // restart or a dropout, so the frequency term alone would seldom show a select a clock late.
  a_ki_shift_taken :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up |-> lf_ki_sel == ck_ki_taken);
  // stat_lock is 0 in the clock after a sampling edge: the late update of E = X-4 is acquiring.
  a_unlocked_after_sampling :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_restarted |-> !stat_lock);

  // The error sample for the lock detector: e in units of 1/128 of the detector's half range
  // (2^-8 bit NRZ, 2^-9 bit Bi-phase), truncated toward minus infinity, taken with the phase and
  // the code of the li_edge clock; it fits 8 signed bits.
  logic [31:0] ck_err_scaled;

  always_comb ck_err_scaled = $signed(ck_err) >>> (cf_biphase ? 23 : 24);

  a_tr_err :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up && lf_tr_valid |->
                   {{24{lf_tr_err[7]}}, lf_tr_err} == $past(
      ck_err_scaled
  ));

  // ---------------------------------------------------------------- bit decision
  // The integrator's running sum (bound from its register: it reaches no port but through a
  // decision). A clock's sample stands for the middle of its clock period: the band is bits 30
  // and 29 of the clock's phase plus half its step, (phase[30:0] + step[31:1]) mod 2^31, the
  // phase of the clock in the half cell half a step on (the detector reads each transition in the
  // first clock that shows it, so in lock the NCO boundary lags the line's by about half a clock).
  // Bi-phase counts the sample only when the two band bits differ (1/8 to 3/8 or 5/8 to 7/8 of
  // the cell); the NRZ codes count every sample. A counted sample adds +1 (high) or -1 (low), the
  // sum saturating at a magnitude of 2^20 - 1; a wrap, and a mid event for Bi-phase, starts the
  // sum again from the sample of its own clock, 0 when that one is not counted.
  localparam logic signed [20:0] SUM_LIMIT = 21'sd1048575;

  logic        [30:0] ck_centre;
  logic        [ 1:0] ck_band;
  logic               ck_id_counted;
  logic               ck_id_restart;
  logic signed [20:0] ck_id_sample;
  logic signed [20:0] ck_id_sum;
  logic signed [20:0] ck_id_kept;
  logic signed [20:0] ck_id_added;

  always_comb begin
    ck_centre     = nc_phase[30:0] + ck_step[31:1];
    ck_band       = ck_centre[30:29];
    ck_id_counted = !cf_biphase || ck_band[1] != ck_band[0];
    ck_id_restart = nc_wrap || (nc_mid && cf_biphase);
    ck_id_sample  = li_level ? 21'sd1 : -21'sd1;
    ck_id_sum     = $signed(id_sum_q);
    // The sum after this clock's edge when its sample is not counted, and when it is.
    ck_id_kept    = ck_id_restart ? 21'sd0 : ck_id_sum;
    if (ck_id_restart) ck_id_added = ck_id_sample;
    else if ((ck_id_sum == SUM_LIMIT && li_level) || (ck_id_sum == -SUM_LIMIT && !li_level))
      ck_id_added = ck_id_sum;
    else ck_id_added = ck_id_sum + ck_id_sample;
  end

  // The NCO's band output is the band of the middle of the clock, whatever the code.
  a_phase_band :
  assert property (@(posedge clk) disable iff (!rs_rst_n) nc_phase_band == ck_band);
  // Bi-phase: a clock whose band bits are equal adds nothing (a restart takes 0 from it).
  a_biphase_band_gated :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up && $past(
      cf_biphase && !ck_id_counted
  ) |-> ck_id_sum == $past(
      ck_id_kept
  ));
  // Every other clock counts: every sample of the NRZ codes, Bi-phase inside the band.
  a_sample_counted :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_up && $past(
      ck_id_counted
  ) |-> ck_id_sum == $past(
      ck_id_added
  ));

  // How the sums decide, from the checker's own sums (not the integrator's registers): the
  // running sum of the counted samples as above, restarted at each wrap and, for Bi-phase, at each
  // mid event; s1 of the cell in progress (the sum at its mid event) and s2 of the cell before (the
  // sum at its closing wrap). In a wrap's clock the sum holds the closing cell's s (NRZ codes) or
  // s2 (Bi-phase), and the decisions are loaded at the edge that ends that clock. A decision is
  // checked only when every sample it weighs was taken in one code family since a wrap: a restart
  // that changes the family leaves the first decisions undefined ("Decoding"). The decisions are
  // read from the integrator's outputs by upward hierarchical name (the bind passes no port for
  // them); the NRZ codes and RNRZ-L decide the level s > 0, Bi-phase-L v(n) = s1(n) > s2(n),
  // Bi-phase-M and -S a(n) = s1(n) > s2(n-1); ties decide 0.
  logic signed [20:0] ck_run_sum;
  logic signed [20:0] ck_run_next;
  logic signed [20:0] ck_run_sample;
  logic signed [20:0] ck_half1;
  logic signed [20:0] ck_half2;
  // Events (wraps and mid events) in Bi-phase clocks since the last NRZ clock, to 3: 2 at a wrap
  // mean the closing cell's two halves, 3 the second half of the cell before as well.
  logic        [ 1:0] ck_biphase_events;
  // Every clock of the cell in progress NRZ, the cell begun at a wrap.
  logic               ck_nrz_cell;
  logic               ck_want_level;
  logic               ck_want_soft;
  logic               ck_want_head;
  logic               ck_check_level;
  logic               ck_check_soft;
  logic               ck_check_head;

  always_comb begin
    ck_run_sample = ck_id_counted ? ck_id_sample : 21'sd0;
    if (ck_id_restart) ck_run_next = ck_run_sample;
    else if ((ck_run_sum == SUM_LIMIT && ck_run_sample > 0) ||
             (ck_run_sum == -SUM_LIMIT && ck_run_sample < 0))
      ck_run_next = ck_run_sum;
    else ck_run_next = ck_run_sum + ck_run_sample;
  end

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      ck_run_sum        <= 21'sd0;
      ck_half1          <= 21'sd0;
      ck_half2          <= 21'sd0;
      ck_biphase_events <= 2'd0;
      ck_nrz_cell       <= 1'b0;
      ck_want_level     <= 1'b0;
      ck_want_soft      <= 1'b0;
      ck_want_head      <= 1'b0;
      ck_check_level    <= 1'b0;
      ck_check_soft     <= 1'b0;
      ck_check_head     <= 1'b0;
    end else begin
      ck_run_sum <= ck_run_next;
      if (nc_mid && cf_biphase) ck_half1 <= ck_run_sum;
      if (nc_wrap) ck_half2 <= ck_run_sum;
      if (!cf_biphase) ck_biphase_events <= 2'd0;
      else if ((nc_wrap || nc_mid) && ck_biphase_events != 2'd3)
        ck_biphase_events <= ck_biphase_events + 2'd1;
      ck_nrz_cell    <= !cf_biphase && (nc_wrap || ck_nrz_cell);
      ck_want_level  <= ck_run_sum > 21'sd0;
      ck_check_level <= nc_wrap && ck_nrz_cell;
      ck_want_soft   <= ck_half1 > ck_run_sum;
      ck_check_soft  <= nc_wrap && ck_biphase_events >= 2'd2;
      ck_want_head   <= ck_half1 > ck_half2;
      ck_check_head  <= nc_wrap && ck_biphase_events == 2'd3;
    end
  end

  a_level_decision :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_check_level |->
                   u_integrate.id_valid && u_integrate.id_level == ck_want_level);
  a_biphase_l_decision :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_check_soft |->
                   u_integrate.id_valid && u_integrate.id_soft == ck_want_soft);
  a_biphase_head_decision :
  assert property (@(posedge clk) disable iff (!rs_rst_n) ck_check_head |->
                   u_integrate.id_valid && u_integrate.id_head == ck_want_head);

endmodule
