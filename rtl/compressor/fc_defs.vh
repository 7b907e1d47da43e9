// fc_defs.vh: constants shared by the FAST compressor units and their tests.
// Included inside a module body; no include guard, so every module that
// includes it gets its own copy of the localparams. ANSI port lists come
// before the include, so port widths stay literal.

// Job mode codes (descriptor field and engine word tag).
localparam integer FC_MODE_W = 2;
localparam [FC_MODE_W-1:0] FC_MODE_14TO8 = 2'd0;
localparam [FC_MODE_W-1:0] FC_MODE_16TO8 = 2'd1;
localparam [FC_MODE_W-1:0] FC_MODE_12TO8 = 2'd2;
// Reserved: the 15-bit mode of the Data Compression notes has no map.
localparam [FC_MODE_W-1:0] FC_MODE_RSVD = 2'd3;

// Data widths.
localparam integer FC_WORD_W = 16;
localparam integer FC_BYTE_W = 8;

// 5-bit cyclic state counter: {Q4 Q3} mantissa-length pair, {Q2 Q1 Q0} down count.
localparam integer FC_STATE_W = 5;
localparam integer FC_COUNT_W = 3;
localparam integer FC_PAIR_W = FC_STATE_W - FC_COUNT_W;
localparam [FC_STATE_W-1:0] FC_PRESET_14 = 5'b11110;
localparam [FC_STATE_W-1:0] FC_PRESET_WIDE = 5'b10111;
// State A is 1111x: only the upper four bits are compared.
localparam [FC_STATE_W-2:0] FC_STATE_A_TOP = 4'b1111;
localparam [FC_STATE_W-1:0] FC_BRANCH_B = 5'b10011;
localparam [FC_STATE_W-1:0] FC_BRANCH_C = 5'b01010;
localparam [FC_STATE_W-1:0] FC_BRANCH_D = 5'b10100;
localparam [FC_STATE_W-1:0] FC_TERM_WIDE = 5'b00000;
localparam [FC_STATE_W-1:0] FC_TERM_12 = 5'b10000;

// Mantissa-length codes held in {Q4 Q3}. FC_MANT_3 (00) is the byte
// multiplexer's default item, so no case item names it.
localparam [FC_PAIR_W-1:0] FC_MANT_6 = 2'b11;
localparam [FC_PAIR_W-1:0] FC_MANT_5 = 2'b10;
localparam [FC_PAIR_W-1:0] FC_MANT_4 = 2'b01;
localparam [FC_PAIR_W-1:0] FC_MANT_3 = 2'b00;

// Longest step sequence after load, per mode (bounds the engine checker).
localparam integer FC_MAX_STEPS_14 = 11;
localparam integer FC_MAX_STEPS_16 = 13;
localparam integer FC_MAX_STEPS_12 = 7;
// Longest for an illegal 14->8 word (bounds the formal engine harness).
localparam integer FC_MAX_STEPS_ILLEGAL = 2;
