// ff_defs.vh: constants shared by the frame formatter units and their tests.
// Included inside a module body; no include guard, so every module that
// includes it gets its own copy of the localparams. ANSI port lists come
// before the include, so port widths stay literal.

// Word and field widths.
localparam integer FF_WORD_W = 8;
localparam integer FF_BIT_IDX_W = 3;
localparam integer FF_PERIOD_W = 16;
localparam integer FF_INDEX_W = 10;
localparam integer FF_FRAME_LEN_W = 11;
localparam integer FF_SUB_LEN_W = 9;
localparam integer FF_SYNC_LEN_W = 3;
localparam integer FF_SYNC_W = 32;
localparam integer FF_FILL_CNT_W = 10;
localparam integer FF_STATUS_W = 16;

// Line codes (cfg_line_code); code 7 is reserved and sent as NRZ-L.
localparam integer FF_CODE_W = 3;
localparam [FF_CODE_W-1:0] FF_CODE_NRZL = 3'd0;
localparam [FF_CODE_W-1:0] FF_CODE_NRZM = 3'd1;
localparam [FF_CODE_W-1:0] FF_CODE_NRZS = 3'd2;
localparam [FF_CODE_W-1:0] FF_CODE_BIPHL = 3'd3;
localparam [FF_CODE_W-1:0] FF_CODE_BIPHM = 3'd4;
localparam [FF_CODE_W-1:0] FF_CODE_BIPHS = 3'd5;
localparam [FF_CODE_W-1:0] FF_CODE_RNRZL = 3'd6;
localparam [FF_CODE_W-1:0] FF_CODE_RESERVED = 3'd7;

// Legal ranges of the frame settings; values outside are clamped at commit.
localparam [FF_SYNC_LEN_W-1:0] FF_SYNC_LEN_MIN = 3'd2;
localparam [FF_SYNC_LEN_W-1:0] FF_SYNC_LEN_MAX = 3'd4;
localparam [FF_FRAME_LEN_W-1:0] FF_FRAME_LEN_MAX = 11'd1024;
localparam [FF_SUB_LEN_W-1:0] FF_SUB_LEN_MIN = 9'd1;
localparam [FF_SUB_LEN_W-1:0] FF_SUB_LEN_MAX = 9'd256;

// Slot kinds of the sequencer's pending word.
localparam integer FF_KIND_W = 2;
localparam [FF_KIND_W-1:0] FF_KIND_SYNC = 2'd0;
localparam [FF_KIND_W-1:0] FF_KIND_ID = 2'd1;
localparam [FF_KIND_W-1:0] FF_KIND_DATA = 2'd2;

// The line level while no frame is sent, and the reset value of line_out.
localparam FF_IDLE_LEVEL = 1'b0;

