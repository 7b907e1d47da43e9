// cb_defs.vh: constants shared by the FAST counter bank units and their tests.
// Included inside a module body; no include guard, so every module that
// includes it gets its own copy of the localparams. ANSI port lists come
// before the include, so port widths stay literal.

// Counter and word widths; the capacities are the Data Compression notes'.
localparam integer CB_CNT_W = 14;
localparam integer CB_WORD_W = 16;
localparam [CB_CNT_W-1:0] CB_CNT_MAX = 14'h3fff;
localparam [CB_WORD_W-1:0] CB_ACC_MAX = 16'hffff;

// Interval timer length in clocks; 0 selects the strobe.
localparam integer CB_LEN_W = 24;

// Averaging length N: a 5-bit port, 1 to 16 intervals; 0 is taken as 1 and
// anything above 16 as 16. The period position counts 0 to N-1 in 4 bits.
localparam integer CB_AVG_W = 5;
localparam integer CB_POS_W = 4;
localparam [CB_AVG_W-1:0] CB_AVG_MAX = 5'd16;

// Interval sequence number and overrun counter.
localparam integer CB_SEQ_W = 16;
localparam integer CB_OVR_W = 16;
localparam [CB_OVR_W-1:0] CB_OVR_MAX = 16'hffff;
