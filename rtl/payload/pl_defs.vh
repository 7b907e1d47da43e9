// pl_defs.vh: constants shared by the FAST payload units and their tests.
// Included inside a module body; no include guard, so every module that
// includes it gets its own copy of the localparams. ANSI port lists come
// before the include, so port widths stay literal.

// Packet: marker, kind and flags, sequence number (2), drops, overruns, the
// code bytes, illegal count, trailer flags.
localparam integer PL_HEAD_LEN = 6;
localparam [2:0] PL_HEAD_LEN_3 = 3'd6;
localparam integer PL_TAIL_LEN = 2;
localparam integer PL_PKT_EXTRA = PL_HEAD_LEN + PL_TAIL_LEN;
localparam [7:0] PL_PKT_MARK = 8'hE5;
localparam [7:0] PL_PAD_BYTE = 8'h00;

// Compressor modes of the two job kinds.
localparam [1:0] PL_MODE_BURST = 2'd0;
localparam [1:0] PL_MODE_AVG = 2'd1;
localparam PL_KIND_BURST = 1'b0;
localparam PL_KIND_AVG = 1'b1;

// Jobs waiting besides the running one; a power of two.
localparam integer PL_JQ_DEPTH = 4;
localparam integer PL_JQ_AW = 2;
localparam [PL_JQ_AW:0] PL_JQ_FULL = 3'd4;

// Header counts (drops, overruns since the previous packet started) saturate.
localparam [7:0] PL_HDR_CNT_MAX = 8'hff;
localparam [15:0] PL_STAT_MAX = 16'hffff;

// Packetizer states: RUN writes the header and the code bytes, PAD pads a rejected job's
// bytes, TAIL0 and TAIL1 write the trailer (TAIL1 commits).
localparam [2:0] PL_PK_IDLE = 3'd0;
localparam [2:0] PL_PK_RUN = 3'd1;
localparam [2:0] PL_PK_PAD = 3'd3;
localparam [2:0] PL_PK_TAIL0 = 3'd4;
localparam [2:0] PL_PK_TAIL1 = 3'd5;
