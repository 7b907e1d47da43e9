// bs_defs.vh: constants shared by the PCM bit synchronizer units and their tests.
// Included inside a module body; no include guard, so every module that
// includes it gets its own copy of the localparams. ANSI port lists come
// before the include, so port widths stay literal.

// Line codes (cfg_line_code), shared with the formatter and the frame
// synchronizer; code 7 is reserved and decoded as NRZ-L.
localparam integer BS_CODE_W = 3;
localparam [BS_CODE_W-1:0] BS_CODE_NRZL = 3'd0;
localparam [BS_CODE_W-1:0] BS_CODE_NRZM = 3'd1;
localparam [BS_CODE_W-1:0] BS_CODE_NRZS = 3'd2;
localparam [BS_CODE_W-1:0] BS_CODE_BIPHL = 3'd3;
localparam [BS_CODE_W-1:0] BS_CODE_BIPHM = 3'd4;
localparam [BS_CODE_W-1:0] BS_CODE_BIPHS = 3'd5;
localparam [BS_CODE_W-1:0] BS_CODE_RNRZL = 3'd6;
localparam [BS_CODE_W-1:0] BS_CODE_RESERVED = 3'd7;

// NCO: one bit cell per turn of the 32-bit phase; rate = f_clk x inc / 2^32.
localparam integer BS_PHASE_W = 32;
localparam [BS_PHASE_W-1:0] BS_INC_MIN = 32'h0000_2000;  // 2^13, 95.4 bps at 50 MHz
localparam [BS_PHASE_W-1:0] BS_INC_MAX_NRZ = 32'h2000_0000;  // 2^29, f_clk/8
localparam [BS_PHASE_W-1:0] BS_INC_MAX_BIPH = 32'h1000_0000;  // 2^28, f_clk/16
localparam [BS_PHASE_W-1:0] BS_HALF_TURN = 32'h8000_0000;
// The frequency term is clamped to +-inc/64, the capture range.
localparam integer BS_CLAMP_SHIFT = 6;

// Loop gains as shifts; the integral shift is extended by the leading zeros of inc.
localparam integer BS_GAIN_W = 4;
localparam integer BS_SHIFT_W = 5;
localparam [BS_SHIFT_W-1:0] BS_SHIFT_MAX = 5'd31;
localparam [BS_GAIN_W-1:0] BS_KP_MIN = 4'd1;
// In lock the integral shift k is at least (kp + 14) >> 1, ceil(kp/2 + 6.5): Ki <= 2^(1-k) then
// keeps Ki/sqrt(Kp), to which the frequency term's jitter-driven wander is proportional, within
// the defaults' 2^-7/sqrt(2^-3).
localparam [BS_SHIFT_W-1:0] BS_KI_LOCK_BASE = 5'd14;

// Integrate-and-dump sum: holds a cell at the slowest clamped rate.
localparam integer BS_SUM_W = 21;

// Lock detector: window of 16 x 2^v transitions, counts up to 128.
localparam integer BS_WINSEL_W = 2;
localparam integer BS_WIN_W = 8;
localparam [BS_WIN_W-1:0] BS_WIN_BASE = 8'd16;  // W at cfg_lock_window = 0
// Bi-phase half-bit proof: the lead of one half class over the other, W/4.
localparam [BS_WIN_W-1:0] BS_HALF_MARGIN = 8'd4;  // at cfg_lock_window = 0
// Lock on the line's rate: the window's summed error samples (the top 8 bits of each
// transition's error, scaled so that the detector's half range is 128: 2^-8 bit for the NRZ
// codes, 2^-9 bit for Bi-phase) within W x 16 either side for the NRZ codes and W x 8 for
// Bi-phase, 8 times that from kp 6. W = 128 transitions of at most 128 need 16 signed bits.
localparam integer BS_ERR_W = 8;
localparam integer BS_ERR_SUM_W = 16;
localparam [BS_ERR_SUM_W-1:0] BS_MEAN_LIMIT_NRZ = 16'd256;  // W x 16 at cfg_lock_window = 0
localparam [BS_ERR_SUM_W-1:0] BS_MEAN_LIMIT_BIPH = 16'd128;  // W x 8 at cfg_lock_window = 0
localparam [3:0] BS_KP_WIDE_LIMIT = 4'd6;  // from this kp the limit is 2^3 times wider
localparam integer BS_WIDE_LIMIT_SHIFT = 3;
// From this kp, lock also needs the window before the judged one to qualify.
localparam [3:0] BS_KP_TWO_WINDOWS = 4'd4;
// No lock from a window that ends within the first 32 transitions after an acquisition restart.
localparam integer BS_SINCE_W = 6;
localparam [BS_SINCE_W-1:0] BS_PULLIN_TRANSITIONS = 6'd32;
localparam integer BS_DROP_W = 9;  // counted cell events without a transition, up to 256
localparam [BS_DROP_W-1:0] BS_DROP_ZERO = 9'd256;

// Lock states, as stat_lock shows them.
localparam BS_ACQUIRE = 1'b0;
localparam BS_LOCKED = 1'b1;

// Status counter.
localparam integer BS_COUNT_W = 16;
localparam [BS_COUNT_W-1:0] BS_COUNT_MAX = 16'hFFFF;
