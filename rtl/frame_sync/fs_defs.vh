// fs_defs.vh: constants shared by the PCM frame synchronizer units and their tests.
// Included inside a module body; no include guard, so every module that
// includes it gets its own copy of the localparams. ANSI port lists come
// before the include, so port widths stay literal.

// Frame state machine states, as stat_state shows them.
localparam integer FS_STATE_W = 2;
localparam [FS_STATE_W-1:0] FS_SEARCH = 2'd0;
localparam [FS_STATE_W-1:0] FS_CHECK = 2'd1;
localparam [FS_STATE_W-1:0] FS_LOCK = 2'd2;
localparam [FS_STATE_W-1:0] FS_FLYWHEEL = 2'd3;

// Line codes (cfg_line_code): the formatter's numbering. The Bi-phase codes
// (3, 4, 5) cannot be decoded from a bit clock and are read as NRZ-L, as is
// the reserved code 7.
localparam integer FS_CODE_W = 3;
localparam [FS_CODE_W-1:0] FS_CODE_NRZL = 3'd0;
localparam [FS_CODE_W-1:0] FS_CODE_NRZM = 3'd1;
localparam [FS_CODE_W-1:0] FS_CODE_NRZS = 3'd2;
localparam [FS_CODE_W-1:0] FS_CODE_RNRZL = 3'd6;

// Polarity (cfg_polarity): bit 1 set is auto.
localparam [1:0] FS_POL_NORMAL = 2'd0;
localparam [1:0] FS_POL_INVERTED = 2'd1;

// Subframe sync modes (cfg_sf_mode); mode 3 is off.
localparam [1:0] FS_SF_OFF = 2'd0;
localparam [1:0] FS_SF_ID = 2'd1;
localparam [1:0] FS_SF_COMP = 2'd2;

// Words, sync and frame geometry.
localparam integer FS_WORD_W = 8;
localparam integer FS_WIN_W = 32;  // correlation window, the longest sync
localparam integer FS_SHIFT_W = 40;  // window plus the word tap of a 4-word sync
localparam integer FS_ERR_W = 6;  // 0 to 32 errors
// Window fill: events since reset or restart, counted up to 8 x 4 - 1, enough
// to tell whether the 8 x S-th bit has come.
localparam integer FS_FILL_W = 5;
localparam [FS_FILL_W-1:0] FS_FILL_MAX = 5'd31;
localparam integer FS_TOL_W = 3;
localparam integer FS_SLEN_W = 3;  // cfg_sync_len, in words
localparam integer FS_FLEN_W = 11;  // cfg_frame_len, in words
localparam integer FS_INDEX_W = 10;  // word index in the frame
localparam integer FS_BIT_W = 3;  // bit index in the word
localparam integer FS_MAX_SYNC_WORDS = 4;
localparam integer FS_MAX_FRAME_WORDS = 1024;
localparam [FS_BIT_W-1:0] FS_BIT_LAST = 3'd7;
localparam [FS_BIT_W-1:0] FS_BIT_EARLY = 3'd6;

// Check and flywheel counts.
localparam integer FS_HITS_W = 3;
localparam integer FS_MISSES_W = 4;

// Subframe: length 1 to 256 frames, IDs 0 to 255.
localparam integer FS_SFLEN_W = 9;
localparam integer FS_SFINDEX_W = 8;
localparam integer FS_RUN_W = 3;
localparam integer FS_MAX_SUBFRAME = 256;

// Status counters and frame number.
localparam integer FS_COUNT_W = 16;
localparam [FS_COUNT_W-1:0] FS_COUNT_MAX = 16'hFFFF;

// Clocks after reset release before a bit-clock edge is taken.
localparam [1:0] FS_ARM_DONE = 2'd3;
