// fx_place.v: stage 2 of the FAST expander, and its output register.
// One shifter for all modes places the mantissa under the leading one, with
// the half-step bit below it for mid-step; the step is the row minus the
// mantissa width. A reserved-mode beat gives value 0 and step 0, flagged.

module fx_place #(
    parameter integer TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    // Decoded beat from stage 1
    input  wire             fx_valid_s1,
    input  wire [      3:0] fx_msl_s1,
    input  wire [      1:0] fx_pair_s1,
    input  wire             fx_lead_s1,
    input  wire [      5:0] fx_mant_s1,
    input  wire             fx_mid_s1,
    input  wire             fx_error_s1,
    input  wire             fx_last_s1,
    input  wire [TAG_W-1:0] fx_tag_s1,
    output wire             fx_ready_s2,
    // Count stream to the consumer
    output wire             count_valid,
    input  wire             count_ready,
    output wire [     15:0] count_value,
    output wire [      3:0] count_step,
    output wire             count_error,
    output wire             count_last,
    output wire [TAG_W-1:0] count_tag
);

  `include "fx_defs.vh"

  // Output register: every top-level count output comes from here.
  reg                   count_valid_q;
  reg  [FX_VALUE_W-1:0] count_value_q;
  reg  [ FX_STEP_W-1:0] count_step_q;
  reg                   count_error_q;
  reg                   count_last_q;
  reg  [     TAG_W-1:0] count_tag_q;

  wire [  FX_SIG_W-1:0] fx_sig;
  wire [FX_VALUE_W-1:0] fx_placed;
  wire [ FX_STEP_W-1:0] fx_row_step;
  wire [FX_VALUE_W-1:0] fx_value;
  wire [ FX_STEP_W-1:0] fx_step;
  wire                  fx_load;

  // Significand: leading one, mantissa left-aligned, then the half-step bit,
  // so the mantissa lands under the leading one whatever its width. A function
  // behind a continuous assignment, so that simulators evaluate it from time 0.
  function automatic [FX_SIG_W-1:0] fx_sig_of;
    input [FX_PAIR_W-1:0] pair;
    input lead;
    input [FX_MANT_W-1:0] mant;
    input half;
    begin
      case (pair)
        FX_MANT_6: fx_sig_of = {lead, mant[5:0], half};
        FX_MANT_5: fx_sig_of = {lead, mant[4:0], half, 1'b0};
        FX_MANT_4: fx_sig_of = {lead, mant[3:0], half, 2'b00};
        default:   fx_sig_of = {lead, mant[2:0], half, 3'b000};
      endcase
    end
  endfunction

  assign fx_sig      = fx_sig_of(fx_pair_s1, fx_lead_s1, fx_mant_s1, fx_mid_s1);

  // The one shifter: the significand's top bit moves from bit 15 down to the
  // row. Bits shifted out below bit 0 are dropped, so where the step is one
  // count the half-step bit falls off and mid-step gives the floor.
  assign fx_placed   = {fx_sig, {(FX_VALUE_W - FX_SIG_W) {1'b0}}} >> (FX_ROW_TOP - fx_msl_s1);
  assign fx_row_step = fx_msl_s1 - (FX_MANT_MIN + {2'b00, fx_pair_s1});

  assign fx_value    = fx_error_s1 ? {FX_VALUE_W{1'b0}} : fx_placed;
  assign fx_step     = fx_error_s1 ? {FX_STEP_W{1'b0}} : fx_row_step;

  // The register loads when empty or when its beat leaves at this edge.
  assign fx_ready_s2 = ~count_valid_q | count_ready;
  assign fx_load     = fx_valid_s1 & fx_ready_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
      count_value_q <= {FX_VALUE_W{1'b0}};
      count_step_q  <= {FX_STEP_W{1'b0}};
      count_error_q <= 1'b0;
      count_last_q  <= 1'b0;
      count_tag_q   <= {TAG_W{1'b0}};
    end else begin
      if (fx_ready_s2) begin
        count_valid_q <= fx_valid_s1;
      end
      if (fx_load) begin
        count_value_q <= fx_value;
        count_step_q  <= fx_step;
        count_error_q <= fx_error_s1;
        count_last_q  <= fx_last_s1;
        count_tag_q   <= fx_tag_s1;
      end
    end
  end

  assign count_valid = count_valid_q;
  assign count_value = count_value_q;
  assign count_step  = count_step_q;
  assign count_error = count_error_q;
  assign count_last  = count_last_q;
  assign count_tag   = count_tag_q;

endmodule
