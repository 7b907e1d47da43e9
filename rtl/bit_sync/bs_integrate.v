// bs_integrate.v: PCM bit synchronizer integrate-and-dump bit decision.
// Sums +1 per high and -1 per low sample over each cell (over the middle half
// of each half cell for Bi-phase) and decides at the cell's end: the NRZ level,
// the Bi-phase-L bit across its mid-cell and the first-half level across its
// leading boundary.

module bs_integrate (
    input  wire       clk,
    input  wire       rst_n,
    // Filtered line level, one sample per clock
    input  wire       li_level,
    // NCO phase bits 30 and 29 at the middle of the clock: the quarter of the
    // half cell
    input  wire [1:0] nc_phase_band,
    // Cell events and code
    input  wire       nc_wrap,
    input  wire       nc_mid,
    input  wire       cf_biphase,
    // Decisions, loaded at the end of each cell
    output wire       id_valid,
    output wire       id_level,
    output wire       id_soft,
    output wire       id_head,
    output wire       id_head_prev,
    output wire       id_mid
);

  `include "bs_defs.vh"

  localparam [BS_SUM_W-1:0] BS_SUM_ONE = 21'd1;
  localparam [BS_SUM_W-1:0] BS_SUM_MINUS_ONE = {BS_SUM_W{1'b1}};
  localparam [BS_SUM_W-1:0] BS_SUM_MAX = {1'b0, {(BS_SUM_W - 1) {1'b1}}};
  localparam [BS_SUM_W-1:0] BS_SUM_MIN = {1'b1, {(BS_SUM_W - 2) {1'b0}}, 1'b1};

  reg  [BS_SUM_W-1:0] id_sum_q;
  reg  [BS_SUM_W-1:0] id_half1_sum_q;
  reg  [BS_SUM_W-1:0] id_half2_sum_q;
  reg                 id_valid_q;
  reg                 id_level_q;
  reg                 id_soft_q;
  reg                 id_head_q;
  reg                 id_head_prev_q;
  reg                 id_mid_q;

  wire                id_counted_c;
  wire [BS_SUM_W-1:0] id_first_c;
  reg  [BS_SUM_W-1:0] id_next_c;
  wire                id_restart_c;

  // Bi-phase counts only the samples 1/8 to 3/8 and 5/8 to 7/8 of the cell
  // (phase bits 30 and 29 differ at the middle of the sample's clock): an
  // edge within the rated 1/8 bit of jitter reaches them only by the loop's
  // phase error, so a half-cell sum keeps its sign where one over the whole
  // half could tie at 16 clocks a bit. NRZ cells have no transition inside
  // them and count every sample.
  assign id_counted_c = ~cf_biphase | (nc_phase_band[1] ^ nc_phase_band[0]);
  // The sample of the event's clock is the first of the new cell or half.
  assign id_first_c   = ~id_counted_c ? {BS_SUM_W{1'b0}} : li_level ? BS_SUM_ONE : BS_SUM_MINUS_ONE;
  assign id_restart_c = nc_wrap | (nc_mid & cf_biphase);

  // Saturating, so a cell longer than the sum holds (only past the clamped
  // rate range) keeps its sign.
  always @* begin
    if (~id_counted_c) begin
      id_next_c = id_sum_q;
    end else if (li_level) begin
      id_next_c = (id_sum_q == BS_SUM_MAX) ? id_sum_q : id_sum_q + BS_SUM_ONE;
    end else begin
      id_next_c = (id_sum_q == BS_SUM_MIN) ? id_sum_q : id_sum_q - BS_SUM_ONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_sum_q       <= {BS_SUM_W{1'b0}};
      id_half1_sum_q <= {BS_SUM_W{1'b0}};
      id_half2_sum_q <= {BS_SUM_W{1'b0}};
      id_valid_q     <= 1'b0;
      id_level_q     <= 1'b0;
      id_soft_q      <= 1'b0;
      id_head_q      <= 1'b0;
      id_head_prev_q <= 1'b0;
      id_mid_q       <= 1'b0;
    end else begin
      id_sum_q   <= id_restart_c ? id_first_c : id_next_c;
      id_valid_q <= nc_wrap;
      id_mid_q   <= nc_mid;
      if (nc_mid & cf_biphase) begin
        id_half1_sum_q <= id_sum_q;
      end
      if (nc_wrap) begin
        // Ties decide 0. Both Bi-phase decisions straddle a transition that is
        // always there (mid-cell for -L, the boundary for -M and -S), so each
        // weighs the counted samples of two half cells.
        id_level_q     <= $signed(id_sum_q) > 0;
        id_soft_q      <= $signed(id_half1_sum_q) > $signed(id_sum_q);
        id_head_q      <= $signed(id_half1_sum_q) > $signed(id_half2_sum_q);
        id_head_prev_q <= id_head_q;
        id_half2_sum_q <= id_sum_q;
      end
    end
  end

  assign id_valid     = id_valid_q;
  assign id_level     = id_level_q;
  assign id_soft      = id_soft_q;
  assign id_head      = id_head_q;
  assign id_head_prev = id_head_prev_q;
  assign id_mid       = id_mid_q;

endmodule
