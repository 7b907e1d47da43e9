// fx_defs.vh: constants shared by the FAST expander units and their tests.
// Included inside a module body; no include guard, so every module that
// includes it gets its own copy of the localparams. ANSI port lists come
// before the include, so port widths stay literal.

// Mode codes of a code beat, the compressor's job modes.
localparam integer FX_MODE_W = 2;
localparam [FX_MODE_W-1:0] FX_MODE_14TO8 = 2'd0;
localparam [FX_MODE_W-1:0] FX_MODE_16TO8 = 2'd1;
localparam [FX_MODE_W-1:0] FX_MODE_12TO8 = 2'd2;
// Reserved: no map; the beat comes out as value 0, step 0 with the error flag.
localparam [FX_MODE_W-1:0] FX_MODE_RSVD = 2'd3;

// Data widths.
localparam integer FX_CODE_W = 8;
localparam integer FX_VALUE_W = 16;
localparam integer FX_STEP_W = 4;
// Row of the decode: bit position of the (implied) leading one, 0 to 15.
localparam integer FX_MSL_W = 4;
// The widest mantissa (6 bits, 14->8 MSL 13) sets the mantissa field width.
localparam integer FX_MANT_W = 6;
// Significand: leading one, six mantissa bits, half-step bit.
localparam integer FX_SIG_W = FX_MANT_W + 2;

// Mantissa-length pair codes, as the compressor's state counter holds them.
localparam integer FX_PAIR_W = 2;
localparam [FX_PAIR_W-1:0] FX_MANT_6 = 2'b11;
localparam [FX_PAIR_W-1:0] FX_MANT_5 = 2'b10;
localparam [FX_PAIR_W-1:0] FX_MANT_4 = 2'b01;
localparam [FX_PAIR_W-1:0] FX_MANT_3 = 2'b00;
// Width of the narrowest mantissa: width = FX_MANT_MIN + pair (step-wide, as
// the step is row minus width).
localparam [FX_STEP_W-1:0] FX_MANT_MIN = 4'd3;
// Top row: the shifter moves the significand down from bit 15 by 15 - row.
localparam [FX_MSL_W-1:0] FX_ROW_TOP = 4'd15;

// Rows of the linear bands (no implied leading one): placed as the row above.
localparam [FX_MSL_W-1:0] FX_LINEAR_ROW_WIDE = 4'd3;
localparam [FX_MSL_W-1:0] FX_LINEAR_ROW_12 = 4'd8;

// Decoded beat carried by the stage-1 skid buffer, without the tag:
// row, pair, lead, mantissa, mid-step, error, last.
localparam integer FX_BEAT_W = FX_MSL_W + FX_PAIR_W + 1 + FX_MANT_W + 3;
