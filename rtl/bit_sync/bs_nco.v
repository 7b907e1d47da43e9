// bs_nco.v: PCM bit synchronizer numerically controlled oscillator.
// A 32-bit phase turns once per bit cell at inc plus the frequency term, takes
// the proportional phase steps and the half-bit flip, and marks each cell's
// end (wrap) and its middle (mid) as registered events, and gives the bit
// decision the quarter of the half cell that each clock's sample stands for.

module bs_nco (
    input  wire        clk,
    input  wire        rst_n,
    // Rate and corrections
    input  wire [31:0] cf_inc,
    input  wire [31:0] lf_freq,
    input  wire [31:0] lf_pcorr,
    input  wire        lk_flip,
    // Acquisition restart: a flip not yet applied belongs to the old acquisition
    input  wire        lk_restart,
    // Phase and cell events
    output wire [31:0] nc_phase,
    output wire [ 1:0] nc_phase_band,
    output wire        nc_wrap,
    output wire        nc_mid
);

  `include "bs_defs.vh"

  reg  [BS_PHASE_W-1:0] nc_phase_q;
  reg  [BS_PHASE_W-1:0] nc_step_q;
  reg                   nc_mid_done_q;
  reg                   nc_flip_pend_q;
  reg                   nc_wrap_q;
  reg                   nc_mid_q;
  reg                   nc_event_q;

  wire [BS_PHASE_W+1:0] nc_total_c;
  wire                  nc_carry_c;
  wire                  nc_flip_req_c;
  wire                  nc_flip_c;
  wire [BS_PHASE_W-1:0] nc_phase_d;
  wire                  nc_wrap_c;
  wire                  nc_mid_c;
  wire [BS_PHASE_W-2:0] nc_centre_c;

  // Phase step and frequency term are signed; on the rated line the sum never
  // goes below zero (each step is -Kp times the distance it corrects), so a
  // carry out of 32 bits is a forward wrap, the only kind taken.
  assign nc_total_c = {2'b00, nc_phase_q} + {2'b00, nc_step_q} +
      {{2{lf_pcorr[BS_PHASE_W-1]}}, lf_pcorr};
  assign nc_carry_c = (nc_total_c[BS_PHASE_W+1:BS_PHASE_W] == 2'b01);

  // A flip is applied at the second edge after a wrap or mid event, so the
  // event it makes (the mid event from the first half, a wrap from the second)
  // comes two edges after the one before it and, a half cell being at least
  // 7.8 steps at the Bi-phase rates, at least two before the next: every
  // out_clk phase next to a flip lasts two clocks or more. It waits out an edge that would wrap or
  // first cross the middle by itself, so no edge is both a wrap and a mid event
  // and no cell loses its mid event; it then waits for the next event. An
  // acquisition restart drops it: the new configuration may not be Bi-phase,
  // nor its rate one whose half cell leaves room for the flip.
  assign nc_flip_req_c = (lk_flip | nc_flip_pend_q) & ~lk_restart;
  assign nc_flip_c = nc_flip_req_c & nc_event_q & ~nc_wrap_q & ~nc_mid_q & ~nc_carry_c &
      (nc_mid_done_q | ~nc_total_c[BS_PHASE_W-1]);
  assign nc_phase_d = {nc_total_c[BS_PHASE_W-1] ^ nc_flip_c, nc_total_c[BS_PHASE_W-2:0]};
  assign nc_wrap_c = nc_carry_c | (nc_flip_c & nc_total_c[BS_PHASE_W-1]);
  // Once per cell: a step that takes the phase back below the middle after its
  // mid event makes no second one.
  assign nc_mid_c = nc_phase_d[BS_PHASE_W-1] & ~nc_mid_done_q & ~nc_wrap_c;

  // A clock's sample stands for the middle of its clock period, half a step
  // past the phase of the clock: the detector reads each transition in the
  // first clock that shows it, so in lock the boundary lags the line's
  // transitions by half a clock on average, and the decision's counted band
  // is placed on the line's cells, not on the NCO's. Bits 30 and 29 are all
  // the band needs; the carry into bit 31 is dropped.
  assign nc_centre_c = nc_phase_q[BS_PHASE_W-2:0] + nc_step_q[BS_PHASE_W-1:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nc_phase_q     <= {BS_PHASE_W{1'b0}};
      nc_step_q      <= BS_INC_MIN;
      nc_mid_done_q  <= 1'b0;
      nc_flip_pend_q <= 1'b0;
      nc_wrap_q      <= 1'b0;
      nc_mid_q       <= 1'b0;
      nc_event_q     <= 1'b0;
    end else begin
      nc_phase_q     <= nc_phase_d;
      nc_step_q      <= cf_inc + lf_freq;
      nc_flip_pend_q <= nc_flip_req_c & ~nc_flip_c;
      if (nc_wrap_c) begin
        nc_mid_done_q <= 1'b0;
      end else if (nc_mid_c) begin
        nc_mid_done_q <= 1'b1;
      end
      nc_wrap_q  <= nc_wrap_c;
      nc_mid_q   <= nc_mid_c;
      // The edge before this one was a wrap or mid event.
      nc_event_q <= nc_wrap_q | nc_mid_q;
    end
  end

  assign nc_phase      = nc_phase_q;
  assign nc_phase_band = nc_centre_c[BS_PHASE_W-2:BS_PHASE_W-3];
  assign nc_wrap       = nc_wrap_q;
  assign nc_mid        = nc_mid_q;

endmodule
