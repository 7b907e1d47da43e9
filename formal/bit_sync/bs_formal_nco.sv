// bs_formal_nco.sv: formal harness for bs_nco from reset, every input free within what the other
// units give it: the clamped increment, the frequency term inside its clamp, proportional steps of
// at most 1/4 turn, flip requests and acquisition restarts at any clock. Proves the specification's
// "NCO and bit timing": the phase equation with the flip rule, the wrap and mid events, the flip
// only at the second edge after an event, none that a restart dropped, never a wrap and a mid event
// on one edge, one mid event and one wrap per cell; and the decision band ("Bit decision").
module bs_formal_nco (
    input wire        clk,
    input wire        rst_n,
    input wire [31:0] cf_inc,
    input wire [31:0] lf_freq,
    input wire [31:0] lf_pcorr,
    input wire        lk_flip,
    input wire        lk_restart
);
  `include "bs_defs.vh"

  wire [31:0] nc_phase;
  wire [ 1:0] nc_phase_band;
  wire        nc_wrap;
  wire        nc_mid;

  bs_nco u_nco (
      .clk          (clk),
      .rst_n        (rst_n),
      .cf_inc       (cf_inc),
      .lf_freq      (lf_freq),
      .lf_pcorr     (lf_pcorr),
      .lk_flip      (lk_flip),
      .lk_restart   (lk_restart),
      .nc_phase     (nc_phase),
      .nc_phase_band(nc_phase_band),
      .nc_wrap      (nc_wrap),
      .nc_mid       (nc_mid)
  );

  // Integer sums are taken 35 bits wide and signed: the phase and the step are below 2^32, the
  // proportional step is signed, so no sum of them overflows.
  localparam signed [34:0] FV_TURN = 35'sh1_0000_0000;
  localparam signed [34:0] FV_HALF = 35'sh0_8000_0000;

  // ---------------------------------------------------------------- the specification's NCO
  // phase(k+1) = (phase(k) + inc + f(k) + p(k) + flip(k) x 2^31) mod 2^32, inc + f reaching the
  // phase one clock after f. A wrap is an edge at which the sum carries out of 32 bits; a mid
  // event is the first edge of a cell at which the phase holds bit 31 set. A flip request waits
  // for the second edge after a wrap or mid event, taken only when the edge between was none and
  // the step alone would neither wrap there nor first reach 2^31 in the cell. An acquisition
  // restart (lk_restart high in the clock of a sampling edge) drops a flip not yet applied: the
  // request of that clock and one still waiting.
  reg                fv_up_q;
  reg         [31:0] fv_phase_q;
  reg         [31:0] fv_step_q;
  reg                fv_pending_q;  // a flip requested, not yet applied
  reg                fv_half_seen_q;  // the cell has had its mid event
  reg         [ 1:0] fv_since_q;  // edges since the last event: 0 if the last edge was one, to 3
  reg                fv_wrap_q;
  reg                fv_mid_q;

  wire signed [34:0] fv_phase_wide;
  wire signed [34:0] fv_step_wide;
  wire signed [34:0] fv_pcorr_wide;
  wire signed [34:0] fv_plain_sum;
  wire        [31:0] fv_plain_phase;
  wire               fv_plain_wraps;
  wire               fv_plain_mid;
  wire               fv_request;
  wire               fv_second_after;
  wire               fv_flip;
  wire signed [34:0] fv_sum;
  wire        [31:0] fv_phase_next;
  wire               fv_wrap;
  wire               fv_mid;

  // The unflipped sum and the events it alone would make.
  assign fv_phase_wide   = {3'b000, fv_phase_q};
  assign fv_step_wide    = {3'b000, fv_step_q};
  assign fv_pcorr_wide   = {{3{lf_pcorr[31]}}, lf_pcorr};
  assign fv_plain_sum    = fv_phase_wide + fv_step_wide + fv_pcorr_wide;
  assign fv_plain_phase  = fv_plain_sum[31:0];
  assign fv_plain_wraps  = fv_plain_sum >= FV_TURN;
  assign fv_plain_mid    = !fv_plain_wraps && !fv_half_seen_q && fv_plain_phase >= BS_HALF_TURN;
  // The flip rule: this edge is V + 2 when the last edge (V + 1) was no event and the one before
  // it (V) was one.
  assign fv_request      = (lk_flip || fv_pending_q) && !lk_restart;
  assign fv_second_after = fv_since_q == 2'd1;
  assign fv_flip         = fv_request && fv_second_after && !fv_plain_wraps && !fv_plain_mid;
  // The sum with the flip and the events of this edge.
  assign fv_sum          = fv_plain_sum + (fv_flip ? FV_HALF : 35'sd0);
  assign fv_phase_next   = fv_sum[31:0];
  assign fv_wrap         = fv_sum >= FV_TURN;
  assign fv_mid          = !fv_wrap && !fv_half_seen_q && fv_phase_next >= BS_HALF_TURN;

  // The decision band: bits 30 and 29 of the phase at the middle of the clock, the clock's phase
  // plus half of its step (the step register: what the phase adds at the clock's end), modulo a
  // turn. Bit 31, the half, plays no part: the band is a quarter of the half cell.
  wire [31:0] fv_centre;
  wire [ 1:0] fv_band;

  assign fv_centre = fv_phase_q + {1'b0, fv_step_q[31:1]};
  assign fv_band   = fv_centre[30:29];

  // ---------------------------------------------------------------- what the outputs show
  // The last two edges' events as the outputs showed them ([0] the last), mid events since the
  // last wrap (to 3), a wrap seen since reset, and the phase the last edge would have given
  // without a flip: a phase that differs from it by half a turn is a flip the harness sees.
  reg  [ 1:0] fv_out_events_q;
  reg  [ 1:0] fv_mids_q;
  reg         fv_wrapped_q;
  reg  [31:0] fv_out_plain_q;
  reg         fv_rule_q;
  // The last edge was a sampling edge; no flip request has come since the last sampling edge
  // (high from reset, none having come): a flip then would be one the restart dropped.
  reg         fv_restart_prev_q;
  reg         fv_stale_q;

  wire        fv_flipped;

  assign fv_flipped = fv_up_q && nc_phase != fv_out_plain_q;

  // Cover bookkeeping: a request held at a V + 2 that the step alone would make a wrap ([0]) or
  // a mid event ([1]); a request raised after its half cell's V + 2 had passed; an event seen.
  reg  [ 1:0] fv_waited_q;
  reg         fv_late_q;
  reg         fv_event_seen_q;
  // A request pending at a sampling edge that is the V + 2 the rule would have applied it at.
  reg         fv_drop_due_q;

  wire [31:0] fv_freq_mag;
  wire [31:0] fv_pcorr_mag;

  assign fv_freq_mag  = lf_freq[31] ? -lf_freq : lf_freq;
  assign fv_pcorr_mag = lf_pcorr[31] ? -lf_pcorr : lf_pcorr;

  // The first clock is in reset; after it rst_n is free (reset in operation).
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @* if (fv_first) assume (!rst_n);

  // The inputs as the other units give them (bs_formal_config, bs_formal_filter): inc clamped to
  // 2^13 .. 2^29, |f| <= inc/64, |p| <= 2^30 (at most 1/2 of a half-bit error at kp >= 1). Flip
  // requests are free; one that comes while another waits is the same flip.
  always @* begin
    assume (cf_inc >= BS_INC_MIN && cf_inc <= BS_INC_MAX_NRZ);
    assume (fv_freq_mag <= (cf_inc >> BS_CLAMP_SHIFT));
    assume (fv_pcorr_mag <= 32'h4000_0000);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_up_q           <= 1'b0;
      fv_phase_q        <= 32'd0;
      fv_step_q         <= BS_INC_MIN;
      fv_pending_q      <= 1'b0;
      fv_half_seen_q    <= 1'b0;
      fv_since_q        <= 2'd3;
      fv_wrap_q         <= 1'b0;
      fv_mid_q          <= 1'b0;
      fv_out_events_q   <= 2'd0;
      fv_mids_q         <= 2'd0;
      fv_wrapped_q      <= 1'b0;
      fv_out_plain_q    <= 32'd0;
      fv_rule_q         <= 1'b0;
      fv_restart_prev_q <= 1'b0;
      fv_stale_q        <= 1'b1;
      fv_drop_due_q     <= 1'b0;
      fv_waited_q       <= 2'd0;
      fv_late_q         <= 1'b0;
      fv_event_seen_q   <= 1'b0;
    end else begin
      fv_up_q <= 1'b1;
      fv_phase_q <= fv_phase_next;
      fv_step_q <= cf_inc + lf_freq;
      fv_pending_q <= fv_request && !fv_flip;
      fv_half_seen_q <= !fv_wrap && (fv_half_seen_q || fv_mid);
      fv_since_q <= (fv_wrap || fv_mid) ? 2'd0 : (fv_since_q == 2'd3) ? 2'd3 : fv_since_q + 2'd1;
      fv_wrap_q <= fv_wrap;
      fv_mid_q <= fv_mid;
      fv_out_events_q <= {fv_out_events_q[0], nc_wrap || nc_mid};
      if (nc_wrap) begin
        fv_mids_q    <= 2'd0;
        fv_wrapped_q <= 1'b1;
      end else if (nc_mid && fv_mids_q != 2'd3) begin
        fv_mids_q <= fv_mids_q + 2'd1;
      end
      fv_out_plain_q <= nc_phase + fv_step_q + lf_pcorr;
      fv_rule_q <= fv_flip;
      fv_restart_prev_q <= lk_restart;
      fv_stale_q <= lk_restart || (fv_stale_q && !lk_flip);
      fv_drop_due_q <= lk_restart && fv_pending_q && fv_second_after && !fv_plain_wraps &&
          !fv_plain_mid;
      if (fv_wrap || fv_mid) fv_event_seen_q <= 1'b1;
      // Kept through the edge that applies the flip, for the cover in the clock after it.
      if (fv_rule_q || !fv_request) begin
        fv_waited_q <= 2'd0;
        fv_late_q   <= 1'b0;
      end else begin
        if (fv_second_after && fv_plain_wraps) fv_waited_q[0] <= 1'b1;
        if (fv_second_after && fv_plain_mid) fv_waited_q[1] <= 1'b1;
        if (lk_flip && !fv_pending_q && fv_event_seen_q && fv_since_q >= 2'd2) fv_late_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // The phase equation with its flip rule, and the wrap and mid events of each edge.
      a_phase : assert (nc_phase == fv_phase_q);
      a_wrap : assert (nc_wrap == fv_wrap_q);
      a_mid : assert (nc_mid == fv_mid_q);
      a_wrap_not_mid : assert (!(nc_wrap && nc_mid));
      a_mid_once : assert (!nc_mid || fv_mids_q == 2'd0);
      a_one_mid_per_cell : assert (!(nc_wrap && fv_wrapped_q) || fv_mids_q == 2'd1);
      // The band the bit decision reads, against the harness's phase and step.
      a_phase_band : assert (nc_phase_band == fv_band);
    end
    if (rst_n && fv_up_q) begin
      // Each edge moves the phase by its step, or by its step and half a turn (a flip), and a
      // flip comes exactly where the rule puts it.
      a_step_or_flip :
      assert (nc_phase == fv_out_plain_q || nc_phase == (fv_out_plain_q ^ BS_HALF_TURN));
      a_flip_rule : assert (fv_flipped == fv_rule_q);
      // A flip only at V + 2: an event two edges before, none at the edge before.
      a_flip_second_edge : assert (!fv_flipped || fv_out_events_q == 2'b10);
      // From the first half the flip makes the mid event, from the second half (the phase at or
      // above 2^31 after the mid event) a wrap: either comes two edges after the event before it.
      a_flip_first_half : assert (!(fv_flipped && fv_mids_q == 2'd0) || nc_mid);
      a_flip_second_half :
      assert (!(fv_flipped && fv_mids_q != 2'd0 && fv_out_plain_q[31]) || nc_wrap);
      // An acquisition restart drops a flip not yet applied: none at the sampling edge, and none
      // after it until a new request.
      a_no_flip_at_restart : assert (!(fv_flipped && fv_restart_prev_q));
      a_restart_drops_pending : assert (!(fv_flipped && fv_stale_q));
    end
    // Lemmas: the model's state held by the NCO's own registers (named by hierarchy), with the
    // output bookkeeping, so that the properties above are inductive for k-induction.
    if (rst_n) begin
      a_lemma_step : assert (u_nco.nc_step_q == fv_step_q);
      a_lemma_pending : assert (u_nco.nc_flip_pend_q == fv_pending_q);
      a_lemma_half_seen : assert (u_nco.nc_mid_done_q == fv_half_seen_q);
      a_lemma_last_event : assert (u_nco.nc_event_q == fv_out_events_q[0]);
      a_lemma_since : assert ((fv_since_q == 2'd0) == (fv_wrap_q || fv_mid_q));
      a_lemma_out_events : assert (fv_since_q != 2'd1 || fv_out_events_q[0]);
      a_lemma_out_quiet : assert (fv_since_q < 2'd2 || !fv_out_events_q[0]);
      a_lemma_out_second : assert (fv_since_q != 2'd2 || fv_out_events_q[1]);
      a_lemma_out_quiet2 : assert (fv_since_q != 2'd3 || !fv_out_events_q[1]);
      a_lemma_mids :
      assert (fv_mids_q == (nc_wrap ? 2'd1 : nc_mid ? 2'd0 : {1'b0, fv_half_seen_q}));
      a_lemma_pending_fresh : assert (!(fv_pending_q && fv_stale_q));
      a_lemma_restart_stale : assert (!fv_restart_prev_q || fv_stale_q);
    end
  end

  always @(posedge clk) begin
    if (rst_n && fv_up_q) begin
      c_wrap_after_mid : cover (nc_wrap && fv_wrapped_q && fv_mids_q == 2'd1);
      // A flip two edges after a wrap, making the mid event; two after a mid event, a wrap.
      c_flip_after_wrap : cover (fv_flipped && nc_mid && fv_wrapped_q && fv_mids_q == 2'd0);
      c_flip_after_mid : cover (fv_flipped && nc_wrap && fv_mids_q == 2'd1);
      // A request held at a V + 2 where the step alone would wrap, or first reach 2^31, then
      // applied two edges after that natural event.
      c_flip_waits_wrap : cover (fv_flipped && fv_waited_q[0]);
      c_flip_waits_mid : cover (fv_flipped && fv_waited_q[1]);
      // A request raised after its half cell's V + 2, held across the half cell to the next one.
      c_flip_waits_half_cell : cover (fv_flipped && fv_late_q);
      c_step_back_after_mid : cover (fv_half_seen_q && !nc_phase[31] && !nc_wrap);
      // A pending flip dropped by a restart at the V + 2 that would have applied it: no flip.
      c_restart_drops_pending : cover (fv_drop_due_q && !fv_flipped);
      // Both band values the decision tells apart (counted: the bits differ; not counted: they
      // are equal), and the half step moving the band across a 1/8 border both ways: a clock
      // whose own phase lies outside the counted band and its middle inside, and the reverse.
      c_band_counted : cover (nc_phase_band[1] != nc_phase_band[0]);
      c_band_not_counted : cover (nc_phase_band[1] == nc_phase_band[0]);
      c_band_enters_by_half_step :
      cover (nc_phase[30] == nc_phase[29] && nc_phase_band[1] != nc_phase_band[0]);
      c_band_leaves_by_half_step :
      cover (nc_phase[30] != nc_phase[29] && nc_phase_band[1] == nc_phase_band[0]);
    end
  end

endmodule
