// pl_event_model.sv: pulse-train generator on the counter bank's event inputs and a model of its
// intervals, written from the counter bank specification: counts per channel per interval, burst
// words, N-interval saturating sums, banks, sequence numbers, overruns. Plain module: both
// simulators. The dumps it predicts are kept in a ring that the scoreboard reads.
module pl_event_model #(
    parameter integer NUM_CH = 16,
    // Edges from the release of rst_n to the first edge at which the counter bank samples its
    // inputs (its own reset synchronizer, plus any the payload puts in front of it).
    parameter integer FIRST_SAMPLE = 3,
    // Edges from the bench's configuration ports to the counter bank's inputs.
    parameter integer INPUT_DELAY = 0,
    // A boundary in the clock of a dump's last post takes its snapshot (1) or overruns (0).
    parameter integer TAKE_AT_LAST_POST = 1,
    // Dumps kept for the scoreboard, oldest first; far more than can wait in any code FIFO.
    parameter integer QUEUE_DEPTH = 64
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              enable,
    input  wire              intv_strobe,
    input  wire [      23:0] intv_len,
    input  wire [       4:0] avg_len,
    input  wire [      15:0] burst_base,
    input  wire [      15:0] avg_base,
    output reg  [NUM_CH-1:0] ev_in
);
  localparam integer CNT_MAX = 16383;
  localparam integer ACC_MAX = 65535;
  localparam integer OVR_MAX = 65535;
  localparam integer GEN_IDLE = 0;
  localparam integer GEN_PERIODIC = 1;
  localparam integer GEN_RANDOM = 2;
  localparam integer GEN_COUNT = 3;  // periodic, a fixed number of rises, then idle

  // ---------------------------------------------------------------- generator state
  reg [31:0] gen_rng;
  integer gen_mode[0:NUM_CH-1];
  integer gen_high[0:NUM_CH-1];
  integer gen_low[0:NUM_CH-1];
  integer gen_high_max[0:NUM_CH-1];
  integer gen_low_max[0:NUM_CH-1];
  integer gen_left[0:NUM_CH-1];
  integer gen_count[0:NUM_CH-1];
  reg gen_level[0:NUM_CH-1];
  integer gen_rises[0:NUM_CH-1];  // rises driven since the last clear

  // Count enables by the edge that samples them (rise driven after Ek: counted at Ek+3),
  // indexed by edge mod 8.
  reg [NUM_CH-1:0] md_ring[0:7];

  // ---------------------------------------------------------------- interval model state
  integer md_edge;  // rising edges of clk seen
  integer md_rel;  // edges since the release of rst_n
  reg md_run;  // the open interval is counting
  reg md_timer;
  integer md_due;  // timer: edge of the next boundary
  reg md_strobe_armed;  // strobe sampled at the last edge: boundary at this one
  integer md_seq;
  integer md_pos;
  integer md_n;
  reg md_loaded;
  reg md_lost;
  reg md_bank;
  reg md_avg_bank;
  integer md_ovr_count;
  integer md_count[0:NUM_CH-1];  // the open interval's counts, unsaturated
  integer md_acc[0:NUM_CH-1];
  integer md_busy_from;  // the last dump is busy in columns md_busy_from .. md_busy_to
  integer md_busy_to;
  // Delayed copies of the configuration inputs, as the counter bank sees them.
  reg [31:0] md_cfg_pipe[0:7];
  reg md_enable_s;
  reg md_strobe_s;
  integer md_len_s;
  integer md_avg_s;

  // ---------------------------------------------------------------- results, read by the bench
  integer md_dumps;  // dumps predicted since time 0 (ring write pointer)
  integer md_boundaries;
  integer md_overruns;  // since the last reset
  integer md_resets;
  integer md_q_seq[0:QUEUE_DEPTH-1];
  reg md_q_bank[0:QUEUE_DEPTH-1];
  reg md_q_avg[0:QUEUE_DEPTH-1];
  reg md_q_avg_bank[0:QUEUE_DEPTH-1];
  reg md_q_sat[0:QUEUE_DEPTH-1];
  reg md_q_partial[0:QUEUE_DEPTH-1];
  integer md_q_edge[0:QUEUE_DEPTH-1];  // boundary edge Eb
  integer md_q_status_edge[0:QUEUE_DEPTH-1];  // edge that samples dump_valid, grant every cycle
  integer md_q_ovr_before[0:QUEUE_DEPTH-1];  // overruns since reset when the dump was taken
  integer md_q_burst_base[0:QUEUE_DEPTH-1];  // bases as sampled at the boundary
  integer md_q_avg_base[0:QUEUE_DEPTH-1];
  integer md_q_burst[0:QUEUE_DEPTH-1][0:NUM_CH-1];
  integer md_q_sum[0:QUEUE_DEPTH-1][0:NUM_CH-1];
  // Cover counters.
  integer md_clipped;  // counts above 16,383 in an interval
  integer md_at_max;  // burst words at 16,383
  integer md_sum_clipped;  // averaged words at 65,535
  integer md_n_seen[0:16];  // averaged dumps per N

  integer index;
  integer ch_index;

  function [31:0] md_next(input [31:0] state);
    reg [31:0] value;
    value   = state;
    value   = value ^ (value << 13);
    value   = value ^ (value >> 17);
    value   = value ^ (value << 5);
    md_next = value;
  endfunction

  function integer gen_range(input integer low, input integer high);
    gen_rng = md_next(gen_rng);
    if (high <= low) gen_range = low;
    else gen_range = low + ({1'b0, gen_rng[30:0]} % (high - low + 1));
  endfunction

  function integer md_min(input integer a, input integer b);
    md_min = (a < b) ? a : b;
  endfunction

  // N as the counter bank takes avg_len: 0 as 1, 17 to 31 as 16.
  function integer md_n_of(input integer value);
    if (value < 1) md_n_of = 1;
    else if (value > 16) md_n_of = 16;
    else md_n_of = value;
  endfunction

  // ---------------------------------------------------------------- generator control (bench)
  task automatic gen_seed(input integer seed);
    gen_rng = md_next(seed ^ 32'h5eed_0f11);
    if (gen_rng == 0) gen_rng = 32'h1;
  endtask

  task automatic gen_idle(input integer ch);
    gen_mode[ch] = GEN_IDLE;
  endtask

  task automatic gen_all_idle();
    integer ch;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) gen_mode[ch] = GEN_IDLE;
  endtask

  // high and low in periods, each at least 1; phase: columns to the first rise, from 1.
  task automatic gen_periodic(input integer ch, input integer high, input integer low,
                              input integer phase);
    gen_high[ch] = (high < 1) ? 1 : high;
    gen_low[ch]  = (low < 1) ? 1 : low;
    if (!gen_level[ch]) gen_left[ch] = (phase < 1) ? 1 : phase;
    gen_mode[ch] = GEN_PERIODIC;
  endtask

  // A fixed number of pulses, then idle.
  task automatic gen_pulses(input integer ch, input integer high, input integer low,
                            input integer count);
    gen_high[ch]  = (high < 1) ? 1 : high;
    gen_low[ch]   = (low < 1) ? 1 : low;
    gen_count[ch] = count;
    if (!gen_level[ch]) gen_left[ch] = 1;
    gen_mode[ch] = (count > 0) ? GEN_COUNT : GEN_IDLE;
  endtask

  task automatic gen_random(input integer ch, input integer high_min, input integer high_max,
                            input integer low_min, input integer low_max);
    gen_high[ch]     = (high_min < 1) ? 1 : high_min;
    gen_high_max[ch] = (high_max < gen_high[ch]) ? gen_high[ch] : high_max;
    gen_low[ch]      = (low_min < 1) ? 1 : low_min;
    gen_low_max[ch]  = (low_max < gen_low[ch]) ? gen_low[ch] : low_max;
    if (!gen_level[ch]) gen_left[ch] = gen_range(1, gen_low_max[ch]);
    gen_mode[ch] = GEN_RANDOM;
  endtask

  task automatic gen_clear_rises();
    integer ch;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) gen_rises[ch] = 0;
  endtask

  // ---------------------------------------------------------------- model
  task automatic md_flush();
    integer slot;
    integer ch;
    for (slot = 0; slot < 8; slot = slot + 1) begin
      md_ring[slot]     = {NUM_CH{1'b0}};
      md_cfg_pipe[slot] = 32'd0;
    end
    md_rel          = 0;
    md_run          = 1'b0;
    md_timer        = 1'b0;
    md_due          = -1;
    md_strobe_armed = 1'b0;
    md_seq          = 0;
    md_pos          = 1;
    md_n            = 1;
    md_loaded       = 1'b0;
    md_lost         = 1'b0;
    md_bank         = 1'b0;
    md_avg_bank     = 1'b0;
    md_ovr_count    = 0;
    md_overruns     = 0;
    md_busy_from    = -1;
    md_busy_to      = -2;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      md_count[ch] = 0;
      gen_mode[ch] = GEN_IDLE;
    end
  endtask

  initial begin
    ev_in          = {NUM_CH{1'b0}};
    gen_rng        = 32'h2468_ace1;
    md_edge        = 0;
    md_dumps       = 0;
    md_boundaries  = 0;
    md_resets      = 0;
    md_clipped     = 0;
    md_at_max      = 0;
    md_sum_clipped = 0;
    for (index = 0; index <= 16; index = index + 1) md_n_seen[index] = 0;
    for (ch_index = 0; ch_index < NUM_CH; ch_index = ch_index + 1) begin
      gen_level[ch_index] = 1'b0;
      gen_left[ch_index]  = 1;
      gen_count[ch_index] = 0;
      gen_rises[ch_index] = 0;
      md_acc[ch_index]    = 0;
    end
    md_flush();
  end

  // A boundary at edge_now: the dump of the ended interval, or an overrun ("Overrun", "Dump").
  task automatic md_boundary(input integer edge_now);
    integer ch;
    integer slot;
    integer words;
    reg     last;
    reg     busy_now;
    reg     sat;
    integer word;
    last = (md_pos == md_n);
    md_boundaries = md_boundaries + 1;
    // Busy from the column after a dump's boundary to the column of its last post; a boundary
    // in the clock of the last post takes its snapshot (the snapshot bank is free there).
    busy_now      = (edge_now >= md_busy_from) &&
        ((TAKE_AT_LAST_POST != 0) ? (edge_now < md_busy_to) : (edge_now <= md_busy_to));
    if (busy_now) begin
      md_ovr_count = md_min(md_ovr_count + 1, OVR_MAX);
      md_overruns  = md_overruns + 1;
      md_lost      = 1'b1;
    end else begin
      words = last ? 2 * NUM_CH : NUM_CH;
      slot  = md_dumps % QUEUE_DEPTH;
      sat   = 1'b0;
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        word = md_min(md_count[ch], CNT_MAX);
        if (md_count[ch] > CNT_MAX) md_clipped = md_clipped + 1;
        if (word == CNT_MAX) begin
          sat       = 1'b1;
          md_at_max = md_at_max + 1;
        end
        md_q_burst[slot][ch] = word;
        md_acc[ch]           = md_loaded ? md_min(md_acc[ch] + word, ACC_MAX) : word;
        md_q_sum[slot][ch]   = md_acc[ch];
        if (last && md_acc[ch] == ACC_MAX) begin
          sat            = 1'b1;
          md_sum_clipped = md_sum_clipped + 1;
        end
      end
      md_q_seq[slot]         = md_seq;
      md_q_bank[slot]        = md_bank;
      md_q_avg[slot]         = last;
      md_q_avg_bank[slot]    = last ? md_avg_bank : 1'b0;
      md_q_sat[slot]         = sat;
      md_q_partial[slot]     = last && md_lost;
      md_q_edge[slot]        = edge_now;
      md_q_status_edge[slot] = edge_now + words + 3;
      md_q_ovr_before[slot]  = md_ovr_count;
      md_q_burst_base[slot]  = {16'd0, burst_base};
      md_q_avg_base[slot]    = {16'd0, avg_base};
      md_busy_from           = edge_now + 1;
      md_busy_to             = edge_now + words + 2;
      md_bank                = !md_bank;
      if (last) begin
        md_avg_bank     = !md_avg_bank;
        md_n_seen[md_n] = md_n_seen[md_n] + 1;
      end
      md_loaded = 1'b1;
      md_dumps  = md_dumps + 1;
    end
    md_seq = (md_seq + 1) % 65536;
    if (last) begin
      md_pos    = 1;
      md_n      = md_n_of(md_avg_s);
      md_loaded = 1'b0;
      md_lost   = 1'b0;
    end else begin
      md_pos = md_pos + 1;
    end
  endtask

  // One edge of the running counter bank, inputs as sampled there ("Intervals", "Enable").
  task automatic md_step(input [NUM_CH-1:0] count_en);
    integer ch;
    reg     bnd;
    if (md_run) begin
      bnd = md_timer ? (md_edge == md_due) : md_strobe_armed;
      if (bnd) begin
        md_boundary(md_edge);
        for (ch = 0; ch < NUM_CH; ch = ch + 1) md_count[ch] = 0;
        md_timer = (md_len_s != 0);
        md_due   = md_edge + md_len_s;
      end
      for (ch = 0; ch < NUM_CH; ch = ch + 1) if (count_en[ch]) md_count[ch] = md_count[ch] + 1;
      md_strobe_armed = !md_timer && md_strobe_s && md_enable_s;
      if (!md_enable_s) begin
        // Ef: the open interval is discarded and the period ends; banks and number kept.
        md_run          = 1'b0;
        md_strobe_armed = 1'b0;
        for (ch = 0; ch < NUM_CH; ch = ch + 1) md_count[ch] = 0;
      end
    end else if (md_enable_s) begin
      // Ee: counters zero here; the first counting edge is Ee+1; a new period.
      md_run          = 1'b1;
      md_timer        = (md_len_s != 0);
      md_due          = md_edge + 1 + md_len_s;
      md_strobe_armed = 1'b0;
      md_pos          = 1;
      md_n            = md_n_of(md_avg_s);
      md_loaded       = 1'b0;
      md_lost         = 1'b0;
      for (ch = 0; ch < NUM_CH; ch = ch + 1) md_count[ch] = 0;
    end
  endtask

  always @(negedge rst_n) begin
    md_resets = md_resets + 1;
    md_flush();
  end

  always @(posedge clk) begin : model
    reg     [NUM_CH-1:0] count_en;
    integer              slot;
    md_edge = md_edge + 1;
    // Configuration as the counter bank samples it at this edge.
    if (INPUT_DELAY == 0) begin
      md_enable_s = enable;
      md_strobe_s = intv_strobe;
      md_len_s    = {8'd0, intv_len};
      md_avg_s    = {27'd0, avg_len};
    end else begin
      slot                   = (md_edge + 8 - INPUT_DELAY) % 8;
      md_enable_s            = md_cfg_pipe[slot][30];
      md_strobe_s            = md_cfg_pipe[slot][29];
      md_avg_s               = {27'd0, md_cfg_pipe[slot][28:24]};
      md_len_s               = {8'd0, md_cfg_pipe[slot][23:0]};
      md_cfg_pipe[md_edge%8] = {1'b0, enable, intv_strobe, avg_len, intv_len};
    end
    count_en           = md_ring[md_edge%8];
    md_ring[md_edge%8] = {NUM_CH{1'b0}};
    if (rst_n) begin
      md_rel = md_rel + 1;
      if (md_rel >= FIRST_SAMPLE) md_step(count_en);
    end
  end

  // ---------------------------------------------------------------- generator
  // Levels move one time unit after each edge: a rise driven just after Ek is counted at Ek+3
  // ("Event inputs"). In reset every channel idles low; the bench starts them again.
  always @(posedge clk) begin : generator
    integer              ch;
    reg                  level;
    reg     [NUM_CH-1:0] levels;
    reg     [NUM_CH-1:0] rises;
    #1;
    rises = {NUM_CH{1'b0}};
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      level = gen_level[ch];
      if (!rst_n || gen_mode[ch] == GEN_IDLE) begin
        level        = 1'b0;
        gen_left[ch] = 1;
      end else if (gen_left[ch] > 1) begin
        gen_left[ch] = gen_left[ch] - 1;
      end else if (gen_level[ch]) begin
        level = 1'b0;
        // if/else, not ?: : a draw must happen only when used, so both simulators see one
        // stream.
        if (gen_mode[ch] == GEN_RANDOM) gen_left[ch] = gen_range(gen_low[ch], gen_low_max[ch]);
        else gen_left[ch] = gen_low[ch];
        if (gen_mode[ch] == GEN_COUNT && gen_count[ch] == 0) gen_mode[ch] = GEN_IDLE;
      end else begin
        level = 1'b1;
        if (gen_mode[ch] == GEN_RANDOM) gen_left[ch] = gen_range(gen_high[ch], gen_high_max[ch]);
        else gen_left[ch] = gen_high[ch];
        if (gen_mode[ch] == GEN_COUNT) gen_count[ch] = gen_count[ch] - 1;
      end
      if (level && !gen_level[ch]) begin
        rises[ch]     = 1'b1;
        gen_rises[ch] = gen_rises[ch] + 1;
      end
      gen_level[ch] = level;
      levels[ch]    = level;
    end
    ev_in                  = levels;
    md_ring[(md_edge+3)%8] = md_ring[(md_edge+3)%8] | rises;
  end

endmodule
