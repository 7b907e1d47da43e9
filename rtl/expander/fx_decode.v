// fx_decode.v: stage 1 of the FAST expander.
// Decodes the characteristic of a code, for the beat's mode, into the map row
// (MSL), the mantissa width and the implied leading one, and holds the decoded
// beat in a two-entry skid buffer whose ready comes from a flop.

module fx_decode #(
    parameter integer TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    // Code stream from the sender
    input  wire             code_valid,
    output wire             code_ready,
    input  wire [      7:0] code_byte,
    input  wire [      1:0] code_mode,
    input  wire             code_last,
    input  wire [TAG_W-1:0] code_tag,
    input  wire             rule_mid,
    // Decoded beat to stage 2
    output wire             fx_valid_s1,
    output wire [      3:0] fx_msl_s1,
    output wire [      1:0] fx_pair_s1,
    output wire             fx_lead_s1,
    output wire [      5:0] fx_mant_s1,
    output wire             fx_mid_s1,
    output wire             fx_error_s1,
    output wire             fx_last_s1,
    output wire [TAG_W-1:0] fx_tag_s1,
    input  wire             fx_ready_s2
);

  `include "fx_defs.vh"

  localparam integer SLICE_W = FX_BEAT_W + TAG_W;

  // Decoded row of the characteristic: {row, pair, lead}.
  wire [FX_MSL_W+FX_PAIR_W:0] fx_row;
  wire                        fx_row_error;
  wire [         SLICE_W-1:0] fx_beat_in;
  wire [         SLICE_W-1:0] fx_beat_s1;

  // One item per row of the maps; the row number is the MSL of the map. The
  // all-zero characteristic is the linear band (MSL 0 to 2, or 0 to 7 in
  // 12->8): no implied one, placed as the row above it. A function behind a
  // continuous assignment, so that simulators evaluate it from time 0.
  function automatic [FX_MSL_W+FX_PAIR_W:0] fx_row_of;
    input [FX_MODE_W-1:0] mode;
    input [FX_CODE_W-1:0] code;
    begin
      case (mode)
        FX_MODE_14TO8: begin
          casez (code)
            8'b11??????: fx_row_of = {4'd13, FX_MANT_6, 1'b1};
            8'b101?????: fx_row_of = {4'd12, FX_MANT_5, 1'b1};
            8'b100?????: fx_row_of = {4'd11, FX_MANT_5, 1'b1};
            8'b011?????: fx_row_of = {4'd10, FX_MANT_5, 1'b1};
            8'b0101????: fx_row_of = {4'd9, FX_MANT_4, 1'b1};
            8'b0100????: fx_row_of = {4'd8, FX_MANT_4, 1'b1};
            8'b0011????: fx_row_of = {4'd7, FX_MANT_4, 1'b1};
            8'b0010????: fx_row_of = {4'd6, FX_MANT_4, 1'b1};
            8'b00011???: fx_row_of = {4'd5, FX_MANT_3, 1'b1};
            8'b00010???: fx_row_of = {4'd4, FX_MANT_3, 1'b1};
            8'b00001???: fx_row_of = {4'd3, FX_MANT_3, 1'b1};
            default:     fx_row_of = {FX_LINEAR_ROW_WIDE, FX_MANT_3, 1'b0};
          endcase
        end
        FX_MODE_16TO8: begin
          casez (code)
            8'b111?????: fx_row_of = {4'd15, FX_MANT_5, 1'b1};
            8'b110?????: fx_row_of = {4'd14, FX_MANT_5, 1'b1};
            8'b101?????: fx_row_of = {4'd13, FX_MANT_5, 1'b1};
            8'b100?????: fx_row_of = {4'd12, FX_MANT_5, 1'b1};
            8'b0111????: fx_row_of = {4'd11, FX_MANT_4, 1'b1};
            8'b0110????: fx_row_of = {4'd10, FX_MANT_4, 1'b1};
            8'b0101????: fx_row_of = {4'd9, FX_MANT_4, 1'b1};
            8'b0100????: fx_row_of = {4'd8, FX_MANT_4, 1'b1};
            8'b0011????: fx_row_of = {4'd7, FX_MANT_4, 1'b1};
            8'b0010????: fx_row_of = {4'd6, FX_MANT_4, 1'b1};
            8'b00011???: fx_row_of = {4'd5, FX_MANT_3, 1'b1};
            8'b00010???: fx_row_of = {4'd4, FX_MANT_3, 1'b1};
            8'b00001???: fx_row_of = {4'd3, FX_MANT_3, 1'b1};
            default:     fx_row_of = {FX_LINEAR_ROW_WIDE, FX_MANT_3, 1'b0};
          endcase
        end
        FX_MODE_12TO8: begin
          casez (code)
            8'b111?????: fx_row_of = {4'd14, FX_MANT_5, 1'b1};
            8'b110?????: fx_row_of = {4'd13, FX_MANT_5, 1'b1};
            8'b101?????: fx_row_of = {4'd12, FX_MANT_5, 1'b1};
            8'b100?????: fx_row_of = {4'd11, FX_MANT_5, 1'b1};
            8'b011?????: fx_row_of = {4'd10, FX_MANT_5, 1'b1};
            8'b010?????: fx_row_of = {4'd9, FX_MANT_5, 1'b1};
            8'b001?????: fx_row_of = {4'd8, FX_MANT_5, 1'b1};
            default:     fx_row_of = {FX_LINEAR_ROW_12, FX_MANT_5, 1'b0};
          endcase
        end
        // Reserved mode: no row; stage 2 gives value 0 and step 0 from the flag.
        default: fx_row_of = {4'd0, FX_MANT_3, 1'b0};
      endcase
    end
  endfunction

  assign fx_row = fx_row_of(code_mode, code_byte);
  assign fx_row_error = (code_mode == FX_MODE_RSVD);

  // The beat is decoded on the way in, so the skid buffer is the stage-1
  // register and the block's latency is two clocks.
  assign fx_beat_in = {
    fx_row, code_byte[FX_MANT_W-1:0], rule_mid, fx_row_error, code_last, code_tag
  };

  wp_stream_slice #(
      .WIDTH(SLICE_W)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (code_valid),
      .in_ready (code_ready),
      .in_data  (fx_beat_in),
      .out_valid(fx_valid_s1),
      .out_ready(fx_ready_s2),
      .out_data (fx_beat_s1)
  );

  assign {fx_msl_s1, fx_pair_s1, fx_lead_s1, fx_mant_s1, fx_mid_s1, fx_error_s1, fx_last_s1,
          fx_tag_s1} = fx_beat_s1;

endmodule
