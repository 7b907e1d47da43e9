// tb_fast_counter_bank.sv: self-checking top-level testbench of fast_counter_bank.
// +test=cb_<name> (the test plan's), +seed=<n>, +debug (model trace). A reference model counts each
// channel's events per interval from the pulse trains the drivers generate, with the latency and
// boundary rules of the specification, and gives every expected word, address and status pulse;
// the scoreboard takes every post and status column from the ports at the edge where it happens.
module tb_fast_counter_bank;

  parameter integer NUM_CH = 16;
  parameter integer ADDR_W = 10;

  localparam integer CNT_MAX = 16383;
  localparam integer ACC_MAX = 65535;
  localparam integer OVR_MAX = 65535;
  localparam integer ADDR_SPACE = 1 << ADDR_W;
  // Clock period in time units; edges at 50 + 100 k. Stimulus moves 1 or 2 units after an edge.
  localparam integer PERIOD = 100;
  localparam integer FIRST_EDGE_TIME = 50;
  // Longest wait for a post while a dump is pending and the grant is not held low by the test;
  // the sink model's hold-offs are at most 1,500 cycles.
  localparam integer STALL_LIMIT = 5000;
  // Specification targets, grant every cycle: NUM_CH + 4 and 2 x NUM_CH + 6 clocks.
  localparam integer PERF_BURST_LIMIT = NUM_CH + 4;
  localparam integer PERF_AVG_LIMIT = 2 * NUM_CH + 6;
  // Edge-driver modes of a channel.
  localparam integer DR_IDLE = 0;
  localparam integer DR_PERIODIC = 1;
  localparam integer DR_RANDOM = 2;
  localparam integer DR_ONESHOT = 3;
  // Random-phase driver modes of a channel.
  localparam integer PH_OFF = 0;
  localparam integer PH_FIXED = 1;  // 2 periods high, 2 low, at a fixed phase
  localparam integer PH_WIDE = 2;  // at least 2 periods high and low, random phase
  localparam integer PH_NARROW = 3;  // under one period high, may span an edge
  localparam integer PH_GLITCH = 4;  // under one period high, spans no edge
  // Strobe driver modes.
  localparam integer ST_OFF = 0;
  localparam integer ST_AT = 1;  // one strobe, sampled at edge st_at
  localparam integer ST_HELD = 2;  // held high
  localparam integer ST_GAPS = 3;  // strobes st_gap_min .. st_gap_max columns apart

  // ---------------------------------------------------------------- ports
  reg               clk;
  reg               rst_n;
  wire [NUM_CH-1:0] ev_in;
  reg               enable;
  reg               intv_strobe;
  reg  [      23:0] intv_len;
  reg  [       4:0] avg_len;
  reg  [ADDR_W-1:0] burst_base;
  reg  [ADDR_W-1:0] avg_base;
  wire              wr_req;
  wire [ADDR_W-1:0] wr_addr;
  wire [      15:0] wr_data;
  wire              wr_gnt;
  wire              dump_valid;
  wire              dump_bank;
  wire              dump_avg;
  wire              dump_avg_bank;
  wire [      15:0] dump_seq;
  wire              dump_sat;
  wire              dump_partial;
  wire              overrun;
  wire [      15:0] overrun_count;
  wire              busy;
  wire              sk_gnt;
  wire [      31:0] sk_error_count;

  fast_counter_bank #(
      .NUM_CH(NUM_CH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ev_in        (ev_in),
      .enable       (enable),
      .intv_strobe  (intv_strobe),
      .intv_len     (intv_len),
      .avg_len      (avg_len),
      .burst_base   (burst_base),
      .avg_base     (avg_base),
      .wr_req       (wr_req),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .wr_gnt       (wr_gnt),
      .dump_valid   (dump_valid),
      .dump_bank    (dump_bank),
      .dump_avg     (dump_avg),
      .dump_avg_bank(dump_avg_bank),
      .dump_seq     (dump_seq),
      .dump_sat     (dump_sat),
      .dump_partial (dump_partial),
      .overrun      (overrun),
      .overrun_count(overrun_count),
      .busy         (busy)
  );

  cb_sink_model #(
      .ADDR_W(ADDR_W)
  ) u_sink (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_req        (wr_req),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_gnt        (wr_gnt),
      .sk_gnt        (sk_gnt),
      .sk_error_count(sk_error_count)
  );

  // The test may hold the grant low (a stall that forces overrun) or high for single columns.
  integer tb_gnt_force;  // 0 the sink model's grant, 1 low, 2 high
  assign wr_gnt = (tb_gnt_force == 1) ? 1'b0 : (tb_gnt_force == 2) ? 1'b1 : sk_gnt;

  // ---------------------------------------------------------------- testbench state
  string               tb_test;
  integer              tb_seed;
  integer              tb_cycle_limit;
  reg                  tb_finished;
  reg                  tb_debug;
  reg     [      31:0] tb_rng;
  reg     [      31:0] dr_rng;
  integer              tb_edge;
  integer              tb_stall;
  integer              tb_rel_edges;
  integer              tb_reset_events;
  integer              tb_reset_seen;
  integer              tb_reset_pulses;

  // Event drivers: one on clock edges, one at random phase per channel.
  reg     [NUM_CH-1:0] ev_edge;
  wire    [NUM_CH-1:0] ev_phase;
  assign ev_in = ev_edge | ev_phase;
  integer dr_mode[0:NUM_CH-1];
  integer dr_hi[0:NUM_CH-1];
  integer dr_lo[0:NUM_CH-1];
  integer dr_left[0:NUM_CH-1];
  integer dr_count[0:NUM_CH-1];  // rises left, -1 without limit
  integer dr_at[0:NUM_CH-1];
  reg dr_level[0:NUM_CH-1];
  integer dr_hmin;
  integer dr_hmax;
  integer dr_lmin;
  integer dr_lmax;
  integer ph_mode[0:NUM_CH-1];
  integer ph_off[0:NUM_CH-1];
  integer st_mode;
  integer st_at;
  integer st_gap_min;
  integer st_gap_max;
  integer st_left;

  // Count events per edge, as the specification's latency rule places them: exact at the slot's
  // edge; either (a rise at random phase) at the slot's edge or the next; maybe (a pulse under
  // one period) at the slot's edge, the next, or not at all. Indexed by edge mod 8.
  reg [NUM_CH-1:0] ring_exact[0:7];
  reg [NUM_CH-1:0] ring_either[0:7];
  reg [NUM_CH-1:0] ring_maybe[0:7];
  reg [NUM_CH-1:0] tb_rise_seen;
  // Totals for the conservation checks: certain rises, uncertain pulses, burst words posted.
  integer tb_rises[0:NUM_CH-1];
  integer tb_maybes[0:NUM_CH-1];
  integer tb_word_sum[0:NUM_CH-1];

  // ---------------------------------------------------------------- reference model state
  reg mdl_run;  // this edge is a counting edge (after Ee, up to Ef)
  reg mdl_run_prev;
  reg mdl_timer;
  integer mdl_due;
  reg mdl_strobe_armed;
  integer mdl_seq;
  integer mdl_pos;  // position of the open interval in its period, from 1
  integer mdl_n;
  reg mdl_loaded;
  reg mdl_lost;
  reg mdl_bank;
  reg mdl_avg_bank;
  integer mdl_ovr_count;
  integer mdl_lo[0:NUM_CH-1];
  integer mdl_hi[0:NUM_CH-1];
  integer mdl_acc[0:NUM_CH-1];
  integer mdl_bnds;
  integer mdl_takes;
  integer mdl_overruns;
  integer mdl_ee_edge;
  integer mdl_periods;
  integer mdl_last_take_pos;
  integer mdl_last_take_edge;
  reg mdl_bnd_last_post;  // the latest boundary fell on the edge of a dump's last post
  reg mdl_bnd_overran;  // the latest boundary overran
  // The dump in progress.
  reg dp_active;
  integer dp_words;
  integer dp_posted;
  integer dp_seq;
  reg dp_bank;
  reg dp_avg;
  reg dp_avg_bank;
  reg dp_load;
  reg dp_partial;
  reg dp_sat;
  integer dp_bbase;
  integer dp_abase;
  integer dp_start;
  integer dp_last_post_edge;  // edge that posted the last word of the latest dump
  integer dp_lo[0:NUM_CH-1];
  integer dp_hi[0:NUM_CH-1];
  integer dp_val[0:NUM_CH-1];
  // Expected columns of the next edge.
  reg exp_busy;
  reg exp_ovr;
  reg st_pending;
  integer st_due;
  reg st_bank;
  reg st_avg;
  reg st_avg_bank;
  integer st_seq;
  reg st_sat;
  reg st_partial;
  integer st_start;
  integer st_words;
  // Observed burst words of recent dumps, by sequence number mod 4.
  integer obs_seq[0:3];
  integer obs_word[0:3][0:NUM_CH-1];
  integer tb_dumps;
  integer tb_posts;
  integer tb_perf_burst;
  integer tb_perf_avg;
  reg tb_perf_strobe;

  // Cover counters of the tests.
  integer cov_cnt_at_bnd;
  integer cov_cnt_before_bnd;
  integer cov_all_count;
  integer cov_clip_count;
  integer cov_exact_max;
  integer cov_acc_clip;
  integer cov_acc_65532;
  integer cov_n_done[0:16];
  integer cov_avg_len_0;
  integer cov_avg_len_high;
  integer cov_dump_avg;
  integer cov_dump_burst;
  integer cov_bank[0:3];
  integer cov_wrap;
  integer cov_overlap;
  integer cov_strobe_bnd;
  integer cov_timer_bnd;
  integer cov_to_strobe;
  integer cov_to_timer;
  integer cov_strobe_ee;
  integer cov_strobe_off;
  integer cov_fall_interval;
  integer cov_fall_dump;
  integer cov_fall_bnd;
  integer cov_fall_period;
  integer cov_one_low;
  integer cov_ovr_first;
  integer cov_ovr_middle;
  integer cov_ovr_last;
  integer cov_take_lastpost;
  integer cov_take_lastpost_avg;
  integer cov_lp_before;
  integer cov_lp_after;
  integer cov_partial;
  integer cov_ovr_sat;
  integer cov_len_change;
  integer cov_gnt_delay[0:2];
  integer cov_rst_interval;
  integer cov_rst_dump;
  integer cov_rst_waiting;
  integer cov_rst_short;
  integer tb_gnt_wait;
  integer mdl_ef_edge;
  integer tb_len_at_bnd;
  integer lengths[0:5];

  // ---------------------------------------------------------------- functions
  function [31:0] tb_next(input [31:0] state);
    reg [31:0] value;
    value   = state;
    value   = value ^ (value << 13);
    value   = value ^ (value >> 17);
    value   = value ^ (value << 5);
    tb_next = value;
  endfunction

  // Uniform value in 0 .. limit-1 from the test's stream (0 for a limit below 1).
  function integer tb_below(input integer limit);
    tb_rng = tb_next(tb_rng);
    if (limit < 1) tb_below = 0;
    else tb_below = {1'b0, tb_rng[30:0]} % limit;
  endfunction

  function integer tb_range(input integer low, input integer high);
    tb_range = low + tb_below(high - low + 1);
  endfunction

  // The edge driver's own stream, drawn in channel order at each edge.
  function integer dr_range(input integer low, input integer high);
    dr_rng = tb_next(dr_rng);
    if (high <= low) dr_range = low;
    else dr_range = low + ({1'b0, dr_rng[30:0]} % (high - low + 1));
  endfunction

  function integer tb_wrap(input integer value);
    integer wrapped;
    wrapped = value % ADDR_SPACE;
    if (wrapped < 0) wrapped = wrapped + ADDR_SPACE;
    tb_wrap = wrapped;
  endfunction

  function [ADDR_W-1:0] tb_addr_field(input integer value);
    integer wrapped;
    wrapped       = tb_wrap(value);
    tb_addr_field = wrapped[ADDR_W-1:0];
  endfunction

  function integer tb_addr_int(input [ADDR_W-1:0] value);
    tb_addr_int = {{(32 - ADDR_W) {1'b0}}, value};
  endfunction

  function integer tb_u16(input [15:0] value);
    tb_u16 = {16'd0, value};
  endfunction

  function [23:0] tb_len_field(input integer value);
    tb_len_field = value[23:0];
  endfunction

  function [4:0] tb_avg_field(input integer value);
    tb_avg_field = value[4:0];
  endfunction

  function integer tb_u5(input [4:0] value);
    tb_u5 = {27'd0, value};
  endfunction

  function integer tb_u24(input [23:0] value);
    tb_u24 = {8'd0, value};
  endfunction

  // N as the specification takes an avg_len value: 0 as 1, 17 to 31 as 16.
  function integer tb_n_of(input integer value);
    if (value < 1) tb_n_of = 1;
    else if (value > 16) tb_n_of = 16;
    else tb_n_of = value;
  endfunction

  function integer tb_min(input integer a, input integer b);
    tb_min = (a < b) ? a : b;
  endfunction

  task automatic tb_fail(input string reason);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: FAIL %s %s", tb_test, reason);
      $fatal(1);
    end
  endtask

  task automatic tb_require(input integer count, input string name);
    if (count < 1) begin
      $display("ERROR: cover point not hit: %s", name);
      tb_fail("cover_missed");
    end else begin
      $display("COVER %s %0d", name, count);
    end
  endtask

  task automatic tb_clear_rings();
    integer slot;
    for (slot = 0; slot < 8; slot = slot + 1) begin
      ring_exact[slot]  = {NUM_CH{1'b0}};
      ring_either[slot] = {NUM_CH{1'b0}};
      ring_maybe[slot]  = {NUM_CH{1'b0}};
    end
  endtask

  // Reset: the model starts over; a dump in progress and its status are dropped.
  task automatic tb_flush();
    integer ch;
    tb_clear_rings();
    tb_rise_seen      = {NUM_CH{1'b0}};
    mdl_run           = 1'b0;
    mdl_run_prev      = 1'b0;
    mdl_timer         = 1'b0;
    mdl_due           = -1;
    mdl_strobe_armed  = 1'b0;
    mdl_seq           = 0;
    mdl_pos           = 1;
    mdl_n             = 1;
    mdl_loaded        = 1'b0;
    mdl_lost          = 1'b0;
    mdl_bank          = 1'b0;
    mdl_avg_bank      = 1'b0;
    mdl_ovr_count     = 0;
    dp_active         = 1'b0;
    dp_posted         = 0;
    dp_words          = 0;
    dp_last_post_edge = -1;
    exp_busy          = 1'b0;
    exp_ovr           = 1'b0;
    st_pending        = 1'b0;
    tb_stall          = 0;
    tb_gnt_wait       = 0;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      mdl_lo[ch] = 0;
      mdl_hi[ch] = 0;
    end
  endtask

  // ---------------------------------------------------------------- clock and reset events
  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  always @(negedge rst_n) begin
    tb_reset_events = tb_reset_events + 1;
    if (mdl_run && !exp_busy) cov_rst_interval = cov_rst_interval + 1;
    if (exp_busy) cov_rst_dump = cov_rst_dump + 1;
    if (wr_req === 1'b1 && wr_gnt !== 1'b1) cov_rst_waiting = cov_rst_waiting + 1;
  end

  // ---------------------------------------------------------------- edge driver
  // Drives ev_edge and intv_strobe one time unit after each edge: a level set after edge E is
  // the column E+1 value. A rise driven just after E is counted at E+3 ("Event inputs").
  // Rises are recorded only from the second edge after the reset release: before it the
  // synchronizer is held, and a level still high at the third edge counts as a rise there.
  reg dr_record_ok;
  always @(posedge clk) begin : edge_driver
    integer              ch;
    reg                  level;
    reg     [NUM_CH-1:0] levels;
    reg     [NUM_CH-1:0] rises;
    #1;
    rises        = {NUM_CH{1'b0}};
    dr_record_ok = rst_n && (tb_rel_edges >= 2) && (tb_reset_events == tb_reset_seen);
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      level = dr_level[ch];
      if (dr_mode[ch] == DR_IDLE) begin
        level = 1'b0;
      end else if (dr_mode[ch] == DR_ONESHOT) begin
        if (!dr_level[ch] && tb_edge == dr_at[ch]) begin
          level       = 1'b1;
          dr_left[ch] = dr_hi[ch];
        end else if (dr_level[ch]) begin
          if (dr_left[ch] > 1) dr_left[ch] = dr_left[ch] - 1;
          else begin
            level       = 1'b0;
            dr_mode[ch] = DR_IDLE;
          end
        end
      end else begin
        if (dr_left[ch] > 1) begin
          dr_left[ch] = dr_left[ch] - 1;
        end else if (dr_level[ch]) begin
          level = 1'b0;
          // if/else, not ?: : a simulator may evaluate both arms, and the draw must happen
          // only when used, so that both simulators see one stream.
          if (dr_mode[ch] == DR_PERIODIC) dr_left[ch] = dr_lo[ch];
          else dr_left[ch] = dr_range(dr_lmin, dr_lmax);
        end else if (dr_count[ch] != 0) begin
          level = 1'b1;
          if (dr_mode[ch] == DR_PERIODIC) dr_left[ch] = dr_hi[ch];
          else dr_left[ch] = dr_range(dr_hmin, dr_hmax);
          if (dr_count[ch] > 0) dr_count[ch] = dr_count[ch] - 1;
        end
      end
      if (level && !dr_level[ch] && dr_record_ok) begin
        rises[ch]    = 1'b1;
        tb_rises[ch] = tb_rises[ch] + 1;
      end
      dr_level[ch] = level;
      levels[ch]   = level;
    end
    // One update per edge of each vector keeps the simulators' event count low.
    ev_edge                   = levels;
    ring_exact[(tb_edge+3)%8] = ring_exact[(tb_edge+3)%8] | rises;
    tb_rise_seen              = tb_rise_seen | rises;
    // Strobe for the next column.
    if (st_mode == ST_AT) intv_strobe = (tb_edge + 1 == st_at);
    else if (st_mode == ST_HELD) intv_strobe = 1'b1;
    else if (st_mode == ST_GAPS) begin
      if (st_left > 1) begin
        st_left     = st_left - 1;
        intv_strobe = 1'b0;
      end else begin
        st_left     = dr_range(st_gap_min, st_gap_max);
        intv_strobe = 1'b1;
      end
    end else intv_strobe = 1'b0;
  end

  // ---------------------------------------------------------------- random-phase drivers
  // One process per channel with its own stream, so both simulators draw the same times. A
  // rise between edges Ek and Ek+1 is counted at Ek+3 or Ek+4; a pulse under one period is
  // counted once if it spans an edge, maybe, and never if it spans none ("Event inputs").
  event ph_go;
  genvar gch;
  generate
    for (gch = 0; gch < NUM_CH; gch = gch + 1) begin : g_phase
      reg     [31:0] ph_rng;
      reg            ph_level;
      integer        ph_width;
      integer        ph_next_edge;
      // Time units since the last rising edge: the process waits only on its own delays after
      // it synchronizes to an edge.
      integer        ph_phase;
      initial begin
        ph_level = 1'b0;
        ph_phase = 0;
        ph_rng   = 32'h1357_9bdf ^ gch;
      end
      assign ev_phase[gch] = ph_level;

      function integer ph_range(input integer low, input integer high);
        ph_rng = tb_next(ph_rng);
        if (high <= low) ph_range = low;
        else ph_range = low + ({1'b0, ph_rng[30:0]} % (high - low + 1));
      endfunction

      // Time units from now to the next rising edge of clk.
      function integer ph_to_edge();
        ph_to_edge = PERIOD - ph_phase;
      endfunction

      // Constant delays only, so that no delay can be read as zero.
      task ph_delay(input integer delay);
        repeat (delay / 10) #10;
        repeat (delay % 10) #1;
        ph_phase = (ph_phase + delay) % PERIOD;
      endtask

      task ph_sync();
        @(posedge clk);
        ph_phase = 0;
      endtask

      // A rise now, between two edges: recorded as the rule places it.
      task ph_rise(input reg certain);
        ph_level = 1'b1;
        if (rst_n && (tb_rel_edges >= 2) && (tb_reset_events == tb_reset_seen)) begin
          if (certain) begin
            ring_either[(tb_edge+3)%8][gch] = 1'b1;
            tb_rises[gch]                   = tb_rises[gch] + 1;
          end else begin
            ring_maybe[(tb_edge+3)%8][gch] = 1'b1;
            tb_maybes[gch]                 = tb_maybes[gch] + 1;
          end
          tb_rise_seen[gch] = 1'b1;
        end
      endtask

      always begin : phase_driver
        if (ph_mode[gch] == PH_OFF) begin
          // Asleep until a test starts the random-phase drivers, rather than woken every edge.
          ph_level = 1'b0;
          @(ph_go);
          ph_sync();
        end else if (ph_mode[gch] == PH_FIXED) begin
          // Exactly 2 periods high and 2 low, ph_off units after an edge.
          ph_sync();
          ph_delay(ph_off[gch]);
          while (ph_mode[gch] == PH_FIXED) begin
            ph_rise(1'b1);
            ph_delay(2 * PERIOD);
            ph_level = 1'b0;
            ph_delay(2 * PERIOD);
          end
        end else if (ph_mode[gch] == PH_WIDE) begin
          // At least 2 periods high and 2 low, never on an edge.
          ph_delay(ph_range(2 * PERIOD, 5 * PERIOD));
          if (ph_phase == 0) ph_delay(1);
          if (ph_mode[gch] == PH_WIDE) begin
            ph_rise(1'b1);
            ph_delay(ph_range(2 * PERIOD, 5 * PERIOD));
            if (ph_phase == 0) ph_delay(1);
            ph_level = 1'b0;
          end
        end else begin
          // Under one period high; a glitch ends before the next edge.
          ph_delay(ph_range(1, 3 * PERIOD));
          if (ph_phase == 0) ph_delay(1);
          ph_next_edge = ph_to_edge();
          if (ph_mode[gch] == PH_NARROW) begin
            ph_width = ph_range(1, PERIOD - 1);
            // Spans the next edge (or ends on it): counted once or not at all.
            if (ph_width >= ph_next_edge) ph_rise(1'b0);
            else ph_level = 1'b1;
            ph_delay(ph_width);
            ph_level = 1'b0;
          end else if (ph_mode[gch] == PH_GLITCH && ph_next_edge >= 2) begin
            ph_width = ph_range(1, ph_next_edge - 1);
            ph_level = 1'b1;
            ph_delay(ph_width);
            ph_level = 1'b0;
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- reference model step
  // One edge E of the running block, from the inputs sampled at E ("Intervals", "Enable").
  task mdl_close_interval(input integer edge_now);
    integer ch;
    reg     first;
    reg     last;
    reg     at_last_post;
    first             = (mdl_pos == 1);
    last              = (mdl_pos == mdl_n);
    // mdl_post has already run for this edge: a dump whose last word this edge posts is done,
    // and the snapshot bank is free for the boundary of the same edge ("Overrun").
    at_last_post      = (dp_last_post_edge == edge_now);
    mdl_bnd_last_post = at_last_post;
    mdl_bnd_overran   = exp_busy && !at_last_post;
    if (tb_debug)
      $display(
          "DEBUG: edge %0d boundary seq %0d pos %0d/%0d busy %b timer %b lo0 %0d hi0 %0d",
          edge_now,
          mdl_seq,
          mdl_pos,
          mdl_n,
          exp_busy,
          mdl_timer,
          mdl_lo[0],
          mdl_hi[0]
      );
    mdl_bnds = mdl_bnds + 1;
    if (exp_busy && !at_last_post) begin
      // Overrun: counts lost, nothing written, banks kept, number consumed ("Overrun").
      exp_ovr       = 1'b1;
      mdl_overruns  = mdl_overruns + 1;
      mdl_ovr_count = tb_min(mdl_ovr_count + 1, OVR_MAX);
      if (mdl_ovr_count == OVR_MAX && mdl_overruns > OVR_MAX) cov_ovr_sat = cov_ovr_sat + 1;
      mdl_lost = 1'b1;
      if (first) cov_ovr_first = cov_ovr_first + 1;
      else if (last) cov_ovr_last = cov_ovr_last + 1;
      else cov_ovr_middle = cov_ovr_middle + 1;
    end else begin
      if (at_last_post) begin
        cov_take_lastpost = cov_take_lastpost + 1;
        if (st_avg) cov_take_lastpost_avg = cov_take_lastpost_avg + 1;
      end
      dp_active   = 1'b1;
      dp_words    = last ? 2 * NUM_CH : NUM_CH;
      dp_posted   = 0;
      dp_seq      = mdl_seq;
      dp_bank     = mdl_bank;
      dp_avg      = last;
      dp_avg_bank = last ? mdl_avg_bank : 1'b0;
      dp_load     = !mdl_loaded;
      dp_partial  = last && mdl_lost;
      dp_sat      = 1'b0;
      dp_bbase    = tb_addr_int(burst_base);
      dp_abase    = tb_addr_int(avg_base);
      dp_start    = edge_now;
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        dp_lo[ch]  = tb_min(mdl_lo[ch], CNT_MAX);
        dp_hi[ch]  = tb_min(mdl_hi[ch], CNT_MAX);
        dp_val[ch] = -1;
        if (mdl_lo[ch] > CNT_MAX) cov_clip_count = cov_clip_count + 1;
        if (mdl_hi[ch] == CNT_MAX && mdl_lo[ch] == CNT_MAX) cov_exact_max = cov_exact_max + 1;
      end
      mdl_bank = !mdl_bank;
      if (last) mdl_avg_bank = !mdl_avg_bank;
      mdl_loaded         = 1'b1;
      mdl_takes          = mdl_takes + 1;
      mdl_last_take_pos  = mdl_pos;
      mdl_last_take_edge = edge_now;
      tb_perf_strobe     = !mdl_timer;
      if (last) cov_dump_avg = cov_dump_avg + 1;
      else cov_dump_burst = cov_dump_burst + 1;
      if (tb_wrap(dp_bbase + dp_bank * NUM_CH) + NUM_CH > ADDR_SPACE) cov_wrap = cov_wrap + 1;
      if (last && tb_wrap(dp_abase + dp_avg_bank * NUM_CH) + NUM_CH > ADDR_SPACE)
        cov_wrap = cov_wrap + 1;
      if (last && (tb_wrap(
              dp_abase + dp_avg_bank * NUM_CH - dp_bbase - dp_bank * NUM_CH
          ) < NUM_CH || tb_wrap(
              dp_bbase + dp_bank * NUM_CH - dp_abase - dp_avg_bank * NUM_CH
          ) < NUM_CH))
        cov_overlap = cov_overlap + 1;
    end
    if (mdl_timer) cov_timer_bnd = cov_timer_bnd + 1;
    else cov_strobe_bnd = cov_strobe_bnd + 1;
    mdl_seq = (mdl_seq + 1) % 65536;
    if (last) begin
      cov_n_done[mdl_n] = cov_n_done[mdl_n] + 1;
      mdl_periods       = mdl_periods + 1;
      mdl_pos           = 1;
      mdl_n             = tb_n_of(tb_u5(avg_len));
      mdl_loaded        = 1'b0;
      mdl_lost          = 1'b0;
      if (tb_u5(avg_len) == 0) cov_avg_len_0 = cov_avg_len_0 + 1;
      if (tb_u5(avg_len) > 16) cov_avg_len_high = cov_avg_len_high + 1;
    end else begin
      mdl_pos = mdl_pos + 1;
    end
  endtask

  task mdl_post();
    integer ch;
    integer exp_addr;
    integer exp_data;
    integer got;
    if (!dp_active) begin
      $display("ERROR: edge %0d: write posted with no dump in progress", tb_edge);
      tb_fail("post_without_dump");
    end
    got = tb_u16(wr_data);
    if (dp_posted < NUM_CH) begin
      ch       = dp_posted;
      exp_addr = tb_wrap(dp_bbase + (dp_bank ? NUM_CH : 0) + ch);
      if (got < dp_lo[ch] || got > dp_hi[ch]) begin
        $display("ERROR: edge %0d: dump seq %0d burst word ch %0d = %0d, model %0d .. %0d",
                 tb_edge, dp_seq, ch, got, dp_lo[ch], dp_hi[ch]);
        tb_fail("burst_word");
      end
      dp_val[ch]             = got;
      tb_word_sum[ch]        = tb_word_sum[ch] + got;
      obs_word[dp_seq%4][ch] = got;
      obs_seq[dp_seq%4]      = dp_seq;
      if (got == CNT_MAX) dp_sat = 1'b1;
      // A burst word that is not the N-th interval's goes into the accumulator.
      if (!dp_avg) mdl_acc[ch] = dp_load ? got : tb_min(mdl_acc[ch] + got, ACC_MAX);
    end else begin
      ch       = dp_posted - NUM_CH;
      exp_addr = tb_wrap(dp_abase + (dp_avg_bank ? NUM_CH : 0) + ch);
      exp_data = dp_load ? dp_val[ch] : tb_min(mdl_acc[ch] + dp_val[ch], ACC_MAX);
      if (!dp_load && mdl_acc[ch] + dp_val[ch] > ACC_MAX) cov_acc_clip = cov_acc_clip + 1;
      if (exp_data == 65532) cov_acc_65532 = cov_acc_65532 + 1;
      if (got != exp_data) begin
        $display("ERROR: edge %0d: dump seq %0d averaged word ch %0d = %0d, model %0d", tb_edge,
                 dp_seq, ch, got, exp_data);
        tb_fail("averaged_word");
      end
      if (exp_data == ACC_MAX) dp_sat = 1'b1;
    end
    if (tb_addr_int(wr_addr) != exp_addr) begin
      $display("ERROR: edge %0d: dump seq %0d word %0d at address %0d, model %0d", tb_edge, dp_seq,
               dp_posted, tb_addr_int(wr_addr), exp_addr);
      tb_fail("word_address");
    end
    if (tb_gnt_wait == 0) cov_gnt_delay[0] = cov_gnt_delay[0] + 1;
    else if (tb_gnt_wait == 1) cov_gnt_delay[1] = cov_gnt_delay[1] + 1;
    else if (tb_gnt_wait >= 100) cov_gnt_delay[2] = cov_gnt_delay[2] + 1;
    tb_gnt_wait = 0;
    dp_posted   = dp_posted + 1;
    tb_posts    = tb_posts + 1;
    if (dp_posted == dp_words) begin
      // Status in the column after the last post ("Status outputs").
      dp_active         = 1'b0;
      dp_last_post_edge = tb_edge;
      st_pending        = 1'b1;
      st_due            = tb_edge + 1;
      st_bank           = dp_bank;
      st_avg            = dp_avg;
      st_avg_bank       = dp_avg_bank;
      st_seq            = dp_seq;
      st_sat            = dp_sat;
      st_partial        = dp_partial;
      st_start          = dp_start;
      st_words          = dp_words;
    end
  endtask

  task mdl_check_columns();
    reg exp_valid;
    exp_valid = st_pending && (st_due == tb_edge);
    if (busy !== exp_busy) begin
      $display("ERROR: edge %0d: busy %b, model %b", tb_edge, busy, exp_busy);
      tb_fail("busy");
    end
    if (dump_valid !== exp_valid) begin
      $display("ERROR: edge %0d: dump_valid %b, model %b", tb_edge, dump_valid, exp_valid);
      tb_fail("dump_valid");
    end
    if (exp_valid) begin
      if (dump_bank !== st_bank || dump_avg !== st_avg || dump_avg_bank !== st_avg_bank || tb_u16(
              dump_seq
          ) != st_seq || dump_sat !== st_sat || dump_partial !== st_partial) begin
        $display("ERROR: edge %0d: status bank %b avg %b avg_bank %b seq %0d sat %b partial %b",
                 tb_edge, dump_bank, dump_avg, dump_avg_bank, tb_u16(dump_seq), dump_sat,
                 dump_partial);
        $display("ERROR:   model  bank %b avg %b avg_bank %b seq %0d sat %b partial %b", st_bank,
                 st_avg, st_avg_bank, st_seq, st_sat, st_partial);
        tb_fail("dump_status");
      end
      st_pending = 1'b0;
      tb_dumps = tb_dumps + 1;
      cov_bank[{
        st_avg, st_avg?st_avg_bank : st_bank
      }] = cov_bank[{st_avg, st_avg?st_avg_bank : st_bank}] + 1;
      if (st_avg) cov_bank[{1'b0, st_bank}] = cov_bank[{1'b0, st_bank}] + 1;
      if (st_partial) cov_partial = cov_partial + 1;
      if (st_words == NUM_CH) tb_perf_burst = tb_edge - st_start;
      else tb_perf_avg = tb_edge - st_start;
    end else if ({dump_bank, dump_avg, dump_avg_bank, dump_seq, dump_sat, dump_partial} !== 21'd0)
    begin
      $display("ERROR: edge %0d: a dump status field is not 0 without dump_valid", tb_edge);
      tb_fail("status_without_valid");
    end
    if (overrun !== exp_ovr || tb_u16(overrun_count) != mdl_ovr_count) begin
      $display("ERROR: edge %0d: overrun %b count %0d, model %b %0d", tb_edge, overrun, tb_u16(
               overrun_count), exp_ovr, mdl_ovr_count);
      tb_fail("overrun");
    end
    if (wr_req !== 1'b0 && !exp_busy) begin
      $display("ERROR: edge %0d: wr_req %b with no dump in progress", tb_edge, wr_req);
      tb_fail("request_without_dump");
    end
    if (^{wr_req, wr_addr, wr_data, busy, overrun_count} === 1'bx) begin
      $display("ERROR: edge %0d: unknown output", tb_edge);
      tb_fail("unknown_output");
    end
  endtask

  task mdl_step();
    integer              ch;
    integer              e_prev;
    integer              e_now;
    integer              len_now;
    reg                  bnd;
    reg                  f_either;
    reg                  f_maybe;
    reg                  any_en;
    reg                  all_en;
    reg     [NUM_CH-1:0] v_either;
    reg     [NUM_CH-1:0] v_maybe;
    reg     [NUM_CH-1:0] v_exact;
    e_now    = tb_edge % 8;
    e_prev   = (tb_edge + 7) % 8;
    v_either = ring_either[e_prev];
    v_maybe  = ring_maybe[e_prev];
    v_exact  = ring_exact[e_now];
    mdl_check_columns();
    if (wr_req && wr_gnt) mdl_post();
    else if (wr_req) tb_gnt_wait = tb_gnt_wait + 1;
    exp_ovr = 1'b0;
    len_now = tb_u24(intv_len);
    if (mdl_run) begin
      bnd    = mdl_timer ? (tb_edge == mdl_due) : mdl_strobe_armed;
      any_en = |v_exact;
      all_en = &v_exact;
      // Events placed at E-1 or E; at a boundary one may fall either side.
      for (ch = 0; ch < NUM_CH && (v_either != 0 || v_maybe != 0); ch = ch + 1) begin
        f_either = v_either[ch];
        f_maybe  = v_maybe[ch];
        if (mdl_run_prev) begin
          if (!bnd) mdl_lo[ch] = mdl_lo[ch] + (f_either ? 1 : 0);
          mdl_hi[ch] = mdl_hi[ch] + (f_either ? 1 : 0) + (f_maybe ? 1 : 0);
        end else begin
          mdl_hi[ch] = mdl_hi[ch] + (f_either ? 1 : 0) + (f_maybe ? 1 : 0);
        end
      end
      if (bnd) begin
        mdl_close_interval(tb_edge);
        if (mdl_timer != (len_now != 0)) begin
          if (len_now == 0) cov_to_strobe = cov_to_strobe + 1;
          else cov_to_timer = cov_to_timer + 1;
        end
        if (len_now != tb_len_at_bnd) cov_len_change = cov_len_change + 1;
        tb_len_at_bnd = len_now;
        for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
          // The new interval holds this edge's count and the straddlers' other side.
          f_either   = v_either[ch];
          f_maybe    = v_maybe[ch];
          mdl_lo[ch] = 0;
          mdl_hi[ch] = (mdl_run_prev && (f_either || f_maybe)) ? 1 : 0;
        end
        mdl_timer = (len_now != 0);
        mdl_due   = tb_edge + len_now;
      end
      for (ch = 0; ch < NUM_CH && v_exact != 0; ch = ch + 1) begin
        if (v_exact[ch]) begin
          mdl_lo[ch] = mdl_lo[ch] + 1;
          mdl_hi[ch] = mdl_hi[ch] + 1;
        end
      end
      if (any_en && bnd) cov_cnt_at_bnd = cov_cnt_at_bnd + 1;
      if (any_en && !bnd && mdl_timer && tb_edge + 1 == mdl_due)
        cov_cnt_before_bnd = cov_cnt_before_bnd + 1;
      if (all_en) cov_all_count = cov_all_count + 1;
      mdl_strobe_armed = !mdl_timer && intv_strobe && enable;
      mdl_run_prev     = 1'b1;
      if (!enable) begin
        // Ef: the open interval is discarded; the period ends; banks and number kept.
        if (bnd) cov_fall_bnd = cov_fall_bnd + 1;
        else cov_fall_interval = cov_fall_interval + 1;
        if (exp_busy || dp_active) cov_fall_dump = cov_fall_dump + 1;
        if (mdl_pos > 1) cov_fall_period = cov_fall_period + 1;
        mdl_ef_edge      = tb_edge;
        mdl_run          = 1'b0;
        mdl_strobe_armed = 1'b0;
      end
    end else begin
      mdl_run_prev = 1'b0;
      if (enable) begin
        // Ee: counters zero here, the first interval starts at Ee+1; a new period.
        mdl_run          = 1'b1;
        mdl_timer        = (len_now != 0);
        mdl_due          = tb_edge + 1 + len_now;
        mdl_strobe_armed = 1'b0;
        mdl_pos          = 1;
        mdl_n            = tb_n_of(tb_u5(avg_len));
        mdl_loaded       = 1'b0;
        mdl_lost         = 1'b0;
        mdl_ee_edge      = tb_edge;
        if (mdl_ef_edge == tb_edge - 1) cov_one_low = cov_one_low + 1;
        mdl_periods   = mdl_periods + 1;
        tb_len_at_bnd = len_now;
        if (intv_strobe) cov_strobe_ee = cov_strobe_ee + 1;
        if (tb_u5(avg_len) == 0) cov_avg_len_0 = cov_avg_len_0 + 1;
        if (tb_u5(avg_len) > 16) cov_avg_len_high = cov_avg_len_high + 1;
        for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
          mdl_lo[ch] = 0;
          mdl_hi[ch] = 0;
        end
      end else if (intv_strobe) cov_strobe_off = cov_strobe_off + 1;
    end
    if (tb_debug)
      $display(
          "DEBUG: edge %0d enable %b strobe %b run %b ev0 %b exact0 %b lo0 %0d",
          tb_edge,
          enable,
          intv_strobe,
          mdl_run,
          ev_in[0],
          v_exact[0],
          mdl_lo[0]
      );
    ring_exact[e_now]   = {NUM_CH{1'b0}};
    ring_either[e_prev] = {NUM_CH{1'b0}};
    ring_maybe[e_prev]  = {NUM_CH{1'b0}};
    exp_busy            = dp_active;
  endtask

  // ---------------------------------------------------------------- monitor and watchdog
  // Reads every port at each edge, before the flops update: the column values of the
  // specification's diagrams.
  always @(posedge clk) begin : monitor
    integer ch;
    tb_edge = tb_edge + 1;
    if (tb_reset_events != tb_reset_seen) begin
      tb_reset_seen = tb_reset_events;
      tb_rel_edges  = 0;
      tb_flush();
    end
    if (sk_error_count != 0) tb_fail("write_port_rule");
    if (!rst_n || tb_rel_edges < 3) begin
      if (rst_n) tb_rel_edges = tb_rel_edges + 1;
      // Every output at its reset value in reset and up to the third edge after the release.
      if (tb_edge > 1 && {wr_req, wr_addr, wr_data, dump_valid, dump_bank, dump_avg, dump_avg_bank,
                          dump_seq, dump_sat, dump_partial, overrun, overrun_count, busy} !== '0)
      begin
        $display("ERROR: edge %0d: an output is not at its reset value (release edge %0d)",
                 tb_edge, tb_rel_edges);
        tb_fail("reset_value");
      end
      if (tb_rel_edges == 3) begin
        // A level already high when the synchronizer starts sampling counts at R5.
        for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
          if (ev_in[ch] && !tb_rise_seen[ch]) begin
            ring_exact[(tb_edge+2)%8][ch] = 1'b1;
            tb_rises[ch]                  = tb_rises[ch] + 1;
          end
        end
        mdl_step();
      end else begin
        ring_exact[tb_edge%8]      = {NUM_CH{1'b0}};
        ring_either[(tb_edge+7)%8] = {NUM_CH{1'b0}};
        ring_maybe[(tb_edge+7)%8]  = {NUM_CH{1'b0}};
      end
    end else begin
      mdl_step();
    end
    // Cycle watchdog: a dump waiting without a post while the grant is not held low.
    if (exp_busy && tb_gnt_force != 1 && !(wr_req && wr_gnt)) tb_stall = tb_stall + 1;
    else tb_stall = 0;
    if (tb_stall > STALL_LIMIT) begin
      $display("ERROR: edge %0d: no post for %0d cycles with a dump in progress", tb_edge,
               STALL_LIMIT);
      tb_fail("watchdog");
    end
    if (tb_edge > tb_cycle_limit) begin
      $display("ERROR: edge %0d: test cycle limit %0d reached", tb_edge, tb_cycle_limit);
      tb_fail("watchdog");
    end
  end

  // ---------------------------------------------------------------- test tasks
  // Stimulus moves two time units after an edge: the column of the next edge.
  task automatic tb_tick();
    @(posedge clk);
    #2;
  endtask

  task automatic tb_wait_edges(input integer count);
    repeat (count) tb_tick();
  endtask

  task automatic tb_wait_bnds(input integer count);
    integer target;
    target = mdl_bnds + count;
    while (mdl_bnds < target) tb_tick();
  endtask

  task automatic tb_wait_dumps(input integer count);
    integer target;
    target = tb_dumps + count;
    while (tb_dumps < target) tb_tick();
  endtask

  task automatic tb_wait_takes(input integer count);
    integer target;
    target = mdl_takes + count;
    while (mdl_takes < target) tb_tick();
  endtask

  task automatic tb_wait_idle();
    while (exp_busy || st_pending) tb_tick();
    tb_tick();
  endtask

  // Random bases, drawn one per statement: the order in which a simulator evaluates the
  // arguments of one call is not fixed, and both simulators must see one stream.
  task automatic tb_set_config(input integer len, input integer avg);
    intv_len   = tb_len_field(len);
    avg_len    = tb_avg_field(avg);
    burst_base = tb_addr_field(tb_below(ADDR_SPACE));
    avg_base   = tb_addr_field(tb_below(ADDR_SPACE));
  endtask

  task automatic tb_events_off();
    integer ch;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      dr_mode[ch] = DR_IDLE;
      ph_mode[ch] = PH_OFF;
    end
  endtask

  // Every channel on the edge driver at h high, l low, with a phase of 0 .. h+l-1 columns. The
  // present level is kept: only the driver moves ev_edge, so a rise is never recorded twice.
  task automatic tb_events_periodic(input integer high, input integer low, input reg rand_phase);
    integer ch;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      ph_mode[ch]  = PH_OFF;
      dr_hi[ch]    = high;
      dr_lo[ch]    = low;
      dr_count[ch] = -1;
      if (rand_phase) dr_left[ch] = 1 + tb_below(high + low);
      else dr_left[ch] = 1;
      dr_mode[ch] = DR_PERIODIC;
    end
  endtask

  task automatic tb_events_random(input integer hmin, input integer hmax, input integer lmin,
                                  input integer lmax);
    integer ch;
    dr_hmin = hmin;
    dr_hmax = hmax;
    dr_lmin = lmin;
    dr_lmax = lmax;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      ph_mode[ch]  = PH_OFF;
      dr_count[ch] = -1;
      dr_left[ch]  = 1 + tb_below(lmax);
      dr_mode[ch]  = DR_RANDOM;
    end
  endtask

  task automatic tb_events_phase(input integer mode);
    integer ch;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      dr_mode[ch] = DR_IDLE;
      ph_off[ch]  = tb_range(1, PERIOD - 1);
      ph_mode[ch] = mode;
    end
    ->ph_go;
  endtask

  task automatic tb_zero_totals();
    integer ch;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      tb_rises[ch]    = 0;
      tb_maybes[ch]   = 0;
      tb_word_sum[ch] = 0;
    end
  endtask

  // Events stop; the events still in flight land in intervals that are dumped.
  task automatic tb_quiesce();
    tb_events_off();
    tb_wait_edges(12);
    tb_wait_bnds(2);
    tb_wait_idle();
  endtask

  // Conservation: every event of the segment in a dumped word. exact: the sum equals the
  // certain rises; otherwise at least the certain rises and at most all pulses.
  task automatic tb_check_totals(input string what, input reg exact);
    integer ch;
    integer events;
    integer counted;
    events  = 0;
    counted = 0;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      events  = events + tb_rises[ch] + tb_maybes[ch];
      counted = counted + tb_word_sum[ch];
      if (tb_word_sum[ch] < tb_rises[ch] || tb_word_sum[ch] > tb_rises[ch] + tb_maybes[ch] ||
          (exact && tb_word_sum[ch] != tb_rises[ch])) begin
        $display("ERROR: %s: channel %0d counted %0d, %0d certain and %0d uncertain events", what,
                 ch, tb_word_sum[ch], tb_rises[ch], tb_maybes[ch]);
        tb_fail("conservation");
      end
    end
    $display("INFO: %s: %0d events, %0d counted", what, events, counted);
  endtask

  // To strobe intervals: the timer boundary samples length 0, and the first strobe comes a gap
  // later, so that no interval is shorter than gap_min.
  task automatic tb_timer_to_strobe(input integer gap_min, input integer gap_max);
    intv_len = 24'd0;
    st_mode  = ST_OFF;
    tb_wait_bnds(1);
    st_gap_min = gap_min;
    st_gap_max = gap_max;
    st_left    = gap_min;
    st_mode    = ST_GAPS;
  endtask

  // Back to the timer: the next strobe boundary samples the length.
  task automatic tb_strobe_to_timer(input integer len);
    intv_len = tb_len_field(len);
    tb_wait_bnds(1);
    st_mode = ST_OFF;
  endtask

  task automatic tb_enable_on();
    enable = 1'b1;
    tb_tick();
  endtask

  task automatic tb_enable_off();
    enable = 1'b0;
    tb_tick();
    tb_wait_idle();
  endtask

  // Asynchronous reset between edges; about a third of the pulses end before the next edge.
  task automatic tb_reset_pulse();
    integer offset;
    integer length;
    @(posedge clk);
    offset = 3 + tb_below(90);
    repeat (offset) #1;
    rst_n           = 1'b0;
    tb_reset_pulses = tb_reset_pulses + 1;
    #1;
    // The request and every output fall at once ("Reset").
    if ({wr_req, dump_valid, overrun, busy, overrun_count} !== '0) begin
      $display("ERROR: outputs not cleared at once by rst_n");
      tb_fail("reset_not_immediate");
    end
    if (tb_below(3) == 0) begin
      length        = 1 + tb_below(PERIOD - offset - 3);
      cov_rst_short = cov_rst_short + 1;
    end else begin
      length = PERIOD * tb_below(4);
      length = length + 1 + tb_below(PERIOD - 2);
      if ((offset + 1 + length) % PERIOD == 0) length = length + 1;
    end
    repeat (length) #1;
    rst_n = 1'b1;
  endtask

  // End of every test: nothing outstanding in the block or the scoreboard.
  task automatic tb_end_check();
    enable = 1'b0;
    tb_events_off();
    st_mode      = ST_OFF;
    tb_gnt_force = 0;
    tb_wait_edges(8);
    tb_wait_idle();
    tb_wait_edges(20);
    if (dp_active || st_pending || exp_busy || busy !== 1'b0 || wr_req !== 1'b0) begin
      $display("ERROR: end: dump still pending (model %b %b, busy %b wr_req %b)", dp_active,
               st_pending, busy, wr_req);
      tb_fail("outstanding_at_end");
    end
    if (u_sink.sk_write_count != tb_posts) begin
      $display("ERROR: end: sink posted %0d writes, scoreboard checked %0d", u_sink.sk_write_count,
               tb_posts);
      tb_fail("write_count");
    end
    $display("INFO: %0d edges, %0d boundaries, %0d dumps, %0d overruns, %0d words checked",
             tb_edge, mdl_bnds, tb_dumps, mdl_overruns, tb_posts);
  endtask

  // ---------------------------------------------------------------- tests
  // Pulses driven at every offset from Eb-5 to Eb+1 of a boundary: a rise just after Eb+d is
  // counted at Eb+d+3, so in the ended interval for d <= -4 and in the new one for d >= -3.
  task automatic tb_latency_round(input integer bnd_edge, input integer seq, input integer round,
                                  input reg by_strobe);
    integer ch;
    integer offset;
    integer slot;
    integer want_old;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      offset      = ((ch + round) % 7) - 5;
      dr_at[ch]   = bnd_edge + offset;
      dr_hi[ch]   = 2;
      dr_mode[ch] = DR_ONESHOT;
    end
    // In strobe mode a second strobe ends the interval after the boundary.
    while (tb_edge < bnd_edge + 8) tb_tick();
    if (by_strobe) begin
      tb_wait_idle();
      st_at = tb_edge + 3;
    end
    while (!(obs_seq[(seq+1)%4] == seq + 1 && !exp_busy && !st_pending)) tb_tick();
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      offset   = ((ch + round) % 7) - 5;
      want_old = (offset <= -4) ? 1 : 0;
      if (obs_seq[seq%4] != seq || obs_word[seq%4][ch] != want_old ||
          obs_word[(seq+1)%4][ch] != 1 - want_old) begin
        slot = seq % 4;
        $display("ERROR: rise after Eb%0d on channel %0d: words %0d then %0d, expected %0d %0d",
                 offset, ch, obs_word[slot][ch], obs_word[(seq+1)%4][ch], want_old, 1 - want_old);
        tb_fail("latency");
      end
    end
  endtask

  task automatic run_cb_latency();
    integer round;
    integer bnd_edge;
    integer seq;
    integer len;
    len = 12 * NUM_CH + 60;
    u_sink.set_knobs(1'b0, 40, 3, 0);
    tb_set_config(len, 1 + tb_below(4));
    tb_enable_on();
    tb_wait_bnds(1);
    // Timer boundaries: the next one is known from the last and the length.
    for (round = 0; round < 7; round = round + 1) begin
      tb_wait_bnds(1);
      bnd_edge = mdl_due;
      seq      = mdl_seq;
      tb_latency_round(bnd_edge, seq, round, 1'b0);
    end
    // Strobe boundaries: Eb = Es + 1.
    intv_len = 24'd0;
    tb_wait_bnds(1);
    tb_wait_idle();
    for (round = 0; round < 7; round = round + 1) begin
      seq      = mdl_seq;
      bnd_edge = tb_edge + 12;
      st_at    = bnd_edge - 1;
      st_mode  = ST_AT;
      tb_latency_round(bnd_edge, seq, round, 1'b1);
    end
    st_mode = ST_OFF;
    tb_end_check();
    tb_require(cov_cnt_at_bnd, "count_enable_at_boundary");
    tb_require(cov_cnt_before_bnd, "count_enable_before_boundary");
    tb_require(cov_strobe_bnd, "strobe_boundary");
    tb_require(cov_timer_bnd, "timer_boundary");
  endtask

  // Every channel at f_clk/4 at once: on clock edges with random channel phases (exact per
  // interval), then at random sub-period phases (exact over the run).
  task automatic run_cb_max_rate();
    integer length;
    integer lost;
    integer events;
    integer ch;
    integer len;
    len = 10 * NUM_CH + 60;
    u_sink.set_knobs(1'b0, 40, 3, 0);
    length = len + tb_below(100);
    tb_set_config(length, tb_range(1, 16));
    tb_enable_on();
    tb_zero_totals();
    // All channels in phase first (every channel counting in one clock), then random phases.
    tb_events_periodic(2, 2, 1'b0);
    tb_wait_bnds(4);
    tb_events_periodic(2, 2, 1'b1);
    tb_wait_bnds(8);
    intv_len = tb_len_field(tb_range(len, len + 100));
    tb_wait_bnds(10);
    // Strobe intervals.
    tb_timer_to_strobe(len, len + 80);
    tb_wait_bnds(12);
    tb_strobe_to_timer(len);
    tb_quiesce();
    tb_check_totals("edge-aligned f_clk/4", 1'b1);
    events = 0;
    lost   = 0;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      events = events + tb_rises[ch];
      lost   = lost + tb_rises[ch] - tb_word_sum[ch];
    end
    // Random phase per channel, exactly 2 periods high and 2 low.
    tb_zero_totals();
    tb_events_phase(PH_FIXED);
    tb_wait_bnds(12);
    tb_quiesce();
    tb_check_totals("random-phase f_clk/4", 1'b1);
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      events = events + tb_rises[ch];
      lost   = lost + tb_rises[ch] - tb_word_sum[ch];
    end
    if (mdl_overruns != 0) begin
      $display("ERROR: %0d overruns in the max-rate run", mdl_overruns);
      tb_fail("overrun_at_max_rate");
    end
    $display("PERF cb max rate f_clk/4 NUM_CH=%0d: %0d events lost of %0d (limit 0)", NUM_CH, lost,
             events);
    tb_end_check();
    tb_require(cov_all_count, "every_channel_counting");
    tb_require(cov_strobe_bnd, "strobe_boundary");
    tb_require(cov_timer_bnd, "timer_boundary");
  endtask

  task automatic run_cb_narrow();
    integer ch;
    integer len;
    len = 10 * NUM_CH + 80;
    u_sink.set_knobs(1'b0, 40, 3, 0);
    tb_set_config(len, tb_range(1, 4));
    tb_enable_on();
    // One period high and one low on clock edges: each counted once.
    tb_zero_totals();
    tb_events_periodic(1, 1, 1'b1);
    tb_wait_bnds(8);
    tb_quiesce();
    tb_check_totals("1 high 1 low on edges", 1'b1);
    // Glitches that span no edge: never counted.
    tb_zero_totals();
    tb_events_phase(PH_GLITCH);
    tb_wait_bnds(8);
    tb_quiesce();
    tb_check_totals("glitches spanning no edge", 1'b1);
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      if (tb_word_sum[ch] != 0) tb_fail("glitch_counted");
    end
    // Narrow pulses at random phase: once at most, never twice.
    tb_zero_totals();
    tb_events_phase(PH_NARROW);
    tb_wait_bnds(8);
    tb_quiesce();
    tb_check_totals("narrow pulses at random phase", 1'b0);
    tb_end_check();
  endtask

  task automatic run_cb_random_phase();
    integer len;
    len = 10 * NUM_CH + 60;
    u_sink.set_knobs(1'b0, 40, 3, 0);
    tb_set_config(len, tb_range(1, 16));
    tb_enable_on();
    tb_zero_totals();
    tb_events_phase(PH_WIDE);
    tb_wait_bnds(10);
    intv_len = tb_len_field(tb_range(len, 2 * len));
    tb_wait_bnds(10);
    tb_timer_to_strobe(len, 2 * len);
    tb_wait_bnds(10);
    tb_strobe_to_timer(len);
    tb_quiesce();
    tb_check_totals("wide pulses at random phase", 1'b1);
    tb_end_check();
  endtask

  // A channel above 16,383 in an interval, one at exactly 16,383, one just below; then an
  // interval of small counts.
  task automatic run_cb_counter_sat();
    integer ch;
    integer len;
    len = 34000;
    u_sink.set_knobs(1'b0, 40, 3, 0);
    tb_set_config(len, 2);
    tb_enable_on();
    tb_wait_bnds(1);
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      dr_hi[ch]   = 1;
      dr_lo[ch]   = 1;
      dr_left[ch] = 1;
      // Channel 0 over the ceiling, channel 1 at it, channel 2 one below, the rest random.
      if (ch % 4 == 0) dr_count[ch] = -1;
      else if (ch % 4 == 1) dr_count[ch] = CNT_MAX;
      else if (ch % 4 == 2) dr_count[ch] = CNT_MAX - 1;
      else dr_count[ch] = tb_below(CNT_MAX);
      dr_mode[ch] = DR_PERIODIC;
    end
    tb_wait_bnds(1);
    tb_events_off();
    tb_events_random(1, 3, 1, 3);
    tb_wait_bnds(1);
    tb_events_off();
    tb_wait_bnds(2);
    tb_end_check();
    tb_require(cov_clip_count, "counter_clipped");
    if (NUM_CH > 1) tb_require(cov_exact_max, "counter_exactly_16383");
  endtask

  // N = 5 with counts below 16,383 whose sum exceeds 65,535; N = 4 with every counter full.
  task automatic run_cb_acc_sat();
    integer len;
    len = 29000;
    u_sink.set_knobs(1'b0, 40, 3, 0);
    tb_set_config(len, 5);
    tb_events_periodic(1, 1, 1'b1);
    tb_enable_on();
    // The first period has N = 5; the second, sampled at its end, N = 4 with longer intervals.
    avg_len = 5'd4;
    tb_wait_bnds(4);
    intv_len = tb_len_field(34000);
    tb_wait_bnds(5);
    tb_events_off();
    tb_wait_bnds(1);
    tb_end_check();
    tb_require(cov_acc_clip, "accumulator_clipped");
    tb_require(cov_acc_65532, "sum_65532");
    tb_require(cov_clip_count, "counter_clipped");
  endtask

  // Every N from 1 to 16, and 0, 17 and 31; avg_len changes mid-period.
  task automatic run_cb_avg_len();
    integer n_value;
    integer port_value;
    integer periods;
    integer len;
    len = 5 * NUM_CH + 40;
    u_sink.set_knobs(1'b0, 60, 2, 0);
    tb_set_config(len, 1);
    tb_events_random(1, 6, 1, 12);
    tb_enable_on();
    for (n_value = 1; n_value <= 19; n_value = n_value + 1) begin
      port_value = (n_value <= 16) ? n_value : (n_value == 17) ? 0 : (n_value == 18) ? 17 : 31;
      // Sampled at the next period start; a change inside the period has no effect.
      avg_len    = tb_avg_field(port_value);
      periods    = mdl_periods;
      while (mdl_periods == periods) tb_tick();
      avg_len = tb_avg_field(tb_below(32));
      tb_wait_edges(tb_below(len * tb_n_of(port_value)));
      periods = mdl_periods;
      while (mdl_periods == periods) tb_tick();
    end
    tb_end_check();
    for (n_value = 1; n_value <= 16; n_value = n_value + 1) begin
      if (cov_n_done[n_value] < 1) begin
        $display("ERROR: no averaging period of N = %0d completed", n_value);
        tb_fail("cover_missed");
      end
    end
    tb_require(cov_avg_len_0, "avg_len_0");
    tb_require(cov_avg_len_high, "avg_len_above_16");
  endtask

  task automatic run_cb_banks();
    integer dump;
    integer len;
    integer base;
    len = 6 * NUM_CH + 40;
    u_sink.set_knobs(1'b0, 40, 3, 0);
    tb_set_config(len, 3);
    burst_base = tb_addr_field(ADDR_SPACE - 1 - tb_below(NUM_CH));
    tb_events_random(1, 8, 1, 8);
    tb_enable_on();
    for (dump = 0; dump < 80; dump = dump + 1) begin
      tb_wait_bnds(1);
      // Base changes at random points; odd and even N; wrapping and overlapping regions.
      tb_wait_edges(tb_below(len / 2));
      base = tb_below(4);
      if (base == 0) burst_base = tb_addr_field(ADDR_SPACE - 1 - tb_below(2 * NUM_CH));
      else if (base == 1) burst_base = tb_addr_field(tb_below(ADDR_SPACE));
      base = tb_below(4);
      if (base == 0) avg_base = tb_addr_field(ADDR_SPACE - 1 - tb_below(2 * NUM_CH));
      else if (base == 1) avg_base = tb_addr_field(tb_addr_int(burst_base) + tb_below(NUM_CH));
      else if (base == 2) avg_base = tb_addr_field(tb_below(ADDR_SPACE));
      // Even and odd N in turn: with one shared bank bit an even N would reuse one bank.
      if (dump % 20 == 10) avg_len = tb_avg_field(2 + (dump / 20) % 3);
    end
    tb_end_check();
    tb_require(cov_dump_burst, "dump_without_averages");
    tb_require(cov_dump_avg, "dump_with_averages");
    tb_require(cov_bank[0], "burst_bank_0");
    tb_require(cov_bank[1], "burst_bank_1");
    tb_require(cov_bank[2], "averaged_bank_0");
    tb_require(cov_bank[3], "averaged_bank_1");
    // A region of one word cannot wrap inside itself.
    if (NUM_CH > 1) tb_require(cov_wrap, "address_wrap_in_dump");
    tb_require(cov_overlap, "overlapping_regions");
  endtask

  task automatic run_cb_strobe();
    integer round;
    integer len;
    len = 6 * NUM_CH + 40;
    u_sink.set_knobs(1'b0, 40, 3, 0);
    tb_set_config(0, 3);
    tb_events_random(1, 5, 1, 9);
    // Strobe sampled at Ee: ignored.
    intv_strobe = 1'b0;
    st_at       = tb_edge + 2;
    st_mode     = ST_AT;
    tb_wait_edges(1);
    enable = 1'b1;
    tb_wait_edges(3);
    // Strobe intervals with gaps, then back-to-back strobes (one-edge intervals that overrun).
    st_gap_min = len;
    st_gap_max = 3 * len;
    st_left    = 1;
    st_mode    = ST_GAPS;
    tb_wait_bnds(15);
    st_gap_min = 1;
    st_gap_max = 3;
    tb_wait_bnds(20);
    st_gap_min = len;
    st_gap_max = 2 * len;
    tb_wait_bnds(5);
    // Strobe held high for several clocks: a boundary per edge, the later ones overrun.
    tb_wait_idle();
    st_mode = ST_HELD;
    tb_wait_edges(5 + tb_below(20));
    st_mode = ST_OFF;
    tb_wait_idle();
    // Strobes with enable low make no boundary.
    enable  = 1'b0;
    st_mode = ST_GAPS;
    for (round = 0; round < 3; round = round + 1) tb_wait_edges(len);
    st_mode = ST_OFF;
    tb_wait_edges(3);
    tb_enable_on();
    st_mode = ST_GAPS;
    tb_wait_bnds(5);
    st_mode = ST_OFF;
    tb_wait_edges(2);
    enable = 1'b0;
    tb_end_check();
    tb_require(cov_strobe_bnd, "strobe_boundary");
    tb_require(cov_strobe_ee, "strobe_at_enable_rise");
    tb_require(cov_strobe_off, "strobe_with_enable_low");
    tb_require(mdl_overruns, "overrun_by_strobes");
  endtask

  task automatic run_cb_timer();
    integer step;
    integer len;
    len        = 6 * NUM_CH + 40;
    lengths[0] = 1;
    lengths[1] = 2;
    lengths[2] = NUM_CH + 4;
    lengths[3] = 3000 + tb_below(2000);
    lengths[4] = len;
    lengths[5] = 2 * NUM_CH + 6;
    u_sink.set_knobs(1'b0, 60, 2, 0);
    tb_set_config(lengths[0], 2);
    tb_events_random(1, 5, 1, 9);
    tb_enable_on();
    for (step = 0; step < 6; step = step + 1) begin
      // Length change exactly at a boundary column and then mid-interval.
      intv_len = tb_len_field(lengths[step]);
      tb_wait_bnds((step == 3) ? 2 : 30);
      while (!(mdl_timer && tb_edge + 1 == mdl_due)) tb_tick();
      intv_len = tb_len_field(lengths[(step+1)%6]);
      tb_tick();
      intv_len = tb_len_field(lengths[step]);
      tb_wait_bnds((step == 3) ? 2 : 10);
    end
    // Switch between timer and strobe at boundaries.
    st_gap_min = len;
    st_gap_max = 2 * len;
    st_left    = 1;
    st_mode    = ST_GAPS;
    for (step = 0; step < 6; step = step + 1) begin
      intv_len = (step % 2 == 0) ? 24'd0 : tb_len_field(len);
      tb_wait_bnds(4);
    end
    st_mode  = ST_OFF;
    intv_len = tb_len_field(len);
    tb_wait_bnds(2);
    tb_end_check();
    tb_require(cov_timer_bnd, "timer_boundary");
    tb_require(cov_to_strobe, "switch_timer_to_strobe");
    tb_require(cov_to_timer, "switch_strobe_to_timer");
    tb_require(cov_len_change, "length_change_at_boundary");
  endtask

  task automatic run_cb_enable();
    integer gap;
    integer round;
    integer len;
    len = 6 * NUM_CH + 40;
    u_sink.set_knobs(1'b0, 40, 3, 0);
    tb_set_config(len, 3);
    tb_events_random(1, 5, 1, 7);
    for (round = 0; round < 24; round = round + 1) begin
      tb_enable_on();
      case (round % 6)
        0: begin
          // Fall mid-interval, not in a dump.
          tb_wait_bnds(1 + tb_below(4));
          tb_wait_idle();
          tb_wait_edges(tb_below(4));
        end
        1: begin
          // Fall mid-dump.
          tb_wait_takes(1 + tb_below(3));
          tb_wait_edges(tb_below(NUM_CH));
        end
        2: begin
          // Fall at a boundary edge (timer).
          tb_wait_bnds(tb_below(4));
          while (!(mdl_run && mdl_timer && tb_edge + 1 == mdl_due)) tb_tick();
        end
        3: begin
          // One-cycle low.
          tb_wait_bnds(1 + tb_below(3));
          tb_wait_edges(tb_below(len));
          enable = 1'b0;
          tb_tick();
        end
        4: begin
          // Fall mid-period.
          while (!(mdl_pos > 1)) tb_tick();
          tb_wait_edges(tb_below(len));
        end
        default: begin
          tb_wait_edges(tb_below(3 * len));
        end
      endcase
      if (round % 6 != 3) begin
        enable = 1'b0;
        tb_tick();
        gap = tb_below(3);
        tb_wait_edges(gap * tb_below(len));
      end
    end
    enable = 1'b0;
    tb_end_check();
    tb_require(cov_fall_interval, "enable_fall_mid_interval");
    tb_require(cov_fall_dump, "enable_fall_mid_dump");
    tb_require(cov_fall_bnd, "enable_fall_at_boundary");
    tb_require(cov_fall_period, "enable_fall_mid_period");
    tb_require(cov_one_low, "enable_low_one_cycle");
  endtask

  // Holds the grant low from now until the next boundary has passed.
  task automatic tb_stall_past_boundary();
    tb_gnt_force = 1;
    tb_wait_bnds(1);
    tb_tick();
    tb_gnt_force = 0;
  endtask

  task automatic run_cb_overrun();
    integer round;
    integer len;
    integer target;
    len = 4 * NUM_CH + 40;
    u_sink.set_knobs(1'b0, 40, 2, 0);
    tb_set_config(len, 3);
    tb_events_random(1, 4, 1, 6);
    tb_enable_on();
    for (round = 0; round < 12; round = round + 1) begin
      // The dump of position p stalls across the boundary that ends position p+1 (mod N):
      // first, middle and N-th intervals lost in turn.
      target = round % 3 + 1;
      while (!(dp_active && mdl_last_take_pos == target && mdl_last_take_edge == tb_edge))
      tb_tick();
      tb_stall_past_boundary();
      tb_wait_bnds(2 + tb_below(3));
      tb_wait_idle();
    end
    // Boundary at the last-post edge: the dump's last word is granted at the boundary edge, the
    // snapshot bank is free there and the snapshot is taken ("Overrun").
    for (round = 0; round < 3; round = round + 1) begin
      tb_wait_takes(1);
      tb_gnt_force = 2;
      while (!(dp_posted == dp_words - 1)) tb_tick();
      tb_gnt_force = 1;
      while (!(tb_edge + 1 == mdl_due)) tb_tick();
      tb_gnt_force = 2;
      tb_tick();
      tb_gnt_force = 0;
      tb_wait_bnds(3);
    end
    enable = 1'b0;
    tb_end_check();
    tb_require(cov_ovr_first, "overrun_first_interval");
    tb_require(cov_ovr_middle, "overrun_middle_interval");
    tb_require(cov_ovr_last, "overrun_nth_interval");
    tb_require(cov_take_lastpost, "take_at_last_post");
    tb_require(cov_partial, "partial_average");
  endtask

  task automatic run_cb_overrun_sat();
    u_sink.set_knobs(1'b0, 40, 2, 0);
    tb_set_config(1, 1);
    tb_events_random(1, 4, 1, 4);
    tb_enable_on();
    tb_wait_takes(1);
    tb_gnt_force = 1;
    tb_wait_bnds(OVR_MAX + 20);
    tb_gnt_force = 0;
    tb_wait_bnds(200);
    enable = 1'b0;
    tb_end_check();
    tb_require(cov_ovr_sat, "overrun_count_saturated");
  endtask

  // One round of cb_last_post. The dump that the boundary at take_edge started is finishing; its
  // last word is posted at edge post_edge = bnd_edge + offset, where bnd_edge is the next
  // boundary (offset -1: the boundary comes one clock after the last post; 0: in its clock; +1:
  // one clock before it). by_latency: the first word waits (grant low) for the latency that
  // puts the last post there, then every word is granted in turn ("Timing with a grant delay");
  // otherwise every word but the last is granted at once and the last waits. The bases change
  // in the column of the boundary, so the next dump must use its own start addresses.
  task automatic tb_last_post_round(input integer take_edge, input integer bnd_edge,
                                    input integer offset, input reg by_latency);
    integer post_edge;
    integer latency;
    integer words;
    integer bnds;
    integer takes;
    integer overruns;
    post_edge = bnd_edge + offset;
    words     = dp_words;
    latency   = post_edge - (take_edge + words + 2);
    bnds      = mdl_bnds;
    takes     = mdl_takes;
    overruns  = mdl_overruns;
    if (latency < 1) tb_fail("last_post_setup");
    tb_gnt_force = 1;
    if (by_latency) begin
      // Grant low for the first word's columns take_edge+3 .. take_edge+2+latency.
      while (tb_edge < take_edge + 2 + latency) tb_tick();
      tb_gnt_force = 2;
    end else begin
      tb_gnt_force = 2;
      while (dp_posted < words - 1) tb_tick();
      tb_gnt_force = 1;
      while (tb_edge < post_edge - 1) tb_tick();
      tb_gnt_force = 2;
    end
    while (tb_edge < bnd_edge - 1) tb_tick();
    burst_base = tb_addr_field(tb_below(ADDR_SPACE));
    avg_base   = tb_addr_field(tb_below(ADDR_SPACE));
    while (tb_edge < bnd_edge && tb_edge < post_edge) tb_tick();
    if (offset > 0) begin
      // The boundary has passed; the last word is still to be posted at post_edge.
      while (tb_edge < post_edge) tb_tick();
    end
    tb_gnt_force = 0;
    while (tb_edge < bnd_edge) tb_tick();
    if (dp_last_post_edge != post_edge || mdl_bnds != bnds + 1) begin
      $display("ERROR: last post at edge %0d and %0d boundaries, planned at %0d and one at %0d",
               dp_last_post_edge, mdl_bnds - bnds, post_edge, bnd_edge);
      tb_fail("last_post_schedule");
    end
    // The model says what the specification makes of the boundary; the scoreboard holds the
    // block to it. Here the round checks that it met the case it was built for.
    if (offset > 0 && !(mdl_bnd_overran && mdl_overruns == overruns + 1)) tb_fail("no_overrun");
    if (offset <= 0 && (mdl_bnd_overran || mdl_takes != takes + 1)) tb_fail("no_snapshot");
    if (offset == 0 && !mdl_bnd_last_post) tb_fail("not_at_last_post");
    if (offset < 0) cov_lp_after = cov_lp_after + 1;
    else if (offset > 0) cov_lp_before = cov_lp_before + 1;
  endtask

  // A boundary in the clock of a dump's last post, with the grant latency that puts it there,
  // and one clock either side; timer and strobe; burst and averaged dumps; then the next dump.
  task automatic run_cb_last_post();
    integer len;
    integer round;
    integer combo;
    integer take_edge;
    integer bnd_edge;
    integer offset;
    integer done_mask [0:1];
    reg     strobe;
    len = 2 * NUM_CH + 12;
    u_sink.set_knobs(1'b1, 100, 0, 0);
    tb_set_config(len, 2);
    tb_events_random(1, 3, 1, 4);
    tb_enable_on();
    for (round = 0; round < 2; round = round + 1) begin
      strobe       = (round == 1);
      done_mask[0] = 0;
      done_mask[1] = 0;
      if (strobe) begin
        intv_len = 24'd0;
        tb_wait_bnds(1);
        tb_wait_idle();
      end
      // Each of 6 cases (offset -1, 0, +1, by latency or by the last word) for a dump without
      // and with averages; with N = 2 the two kinds alternate.
      while (done_mask[0] != 63 || done_mask[1] != 63) begin
        // A boundary of the last round that took its snapshot starts this round's dump.
        if (strobe && !(dp_active && mdl_last_take_edge == tb_edge)) begin
          tb_wait_idle();
          st_at   = tb_edge + 4;
          st_mode = ST_AT;
        end
        while (!(dp_active && mdl_last_take_edge == tb_edge)) tb_tick();
        take_edge = tb_edge;
        // An overrun keeps the kind of the next dump; once a kind is done, a boundary after the
        // last post moves on to the other.
        combo     = 0;
        while (combo < 6 && ((done_mask[dp_avg] >> combo) & 1) == 1) combo = combo + 1;
        if (combo == 6) combo = 0;
        done_mask[dp_avg] = done_mask[dp_avg] | (1 << combo);
        offset            = (combo % 3) - 1;
        if (strobe) begin
          // The strobe goes where the planned last post and the offset put the boundary.
          bnd_edge = take_edge + dp_words + 2 + 1 + tb_below(4) - offset;
          st_at    = bnd_edge - 1;
        end else begin
          bnd_edge = mdl_due;
        end
        $display(
            "INFO: %s dump of %0d words taken at edge %0d: next boundary %0d, last post %0d, %s",
            strobe ? "strobe" : "timer", dp_words, take_edge, bnd_edge, bnd_edge + offset,
            (combo < 3) ? "first-word grant latency" : "last word held");
        tb_last_post_round(take_edge, bnd_edge, offset, combo < 3);
      end
      tb_wait_idle();
    end
    st_mode = ST_OFF;
    enable  = 1'b0;
    tb_end_check();
    tb_require(cov_take_lastpost, "take_at_last_post");
    tb_require(cov_take_lastpost_avg, "take_at_last_post_of_averaged_dump");
    tb_require(cov_lp_before, "overrun_one_clock_before_last_post");
    tb_require(cov_lp_after, "boundary_one_clock_after_last_post");
    tb_require(cov_strobe_bnd, "strobe_boundary");
    tb_require(cov_timer_bnd, "timer_boundary");
  endtask

  task automatic run_cb_reset();
    integer round;
    integer len;
    integer len_now;
    len = 4 * NUM_CH + 40;
    u_sink.set_knobs(1'b0, 40, 3, 20);
    u_sink.set_holdoff(20, 200);
    for (round = 0; round < 60; round = round + 1) begin
      if (round % 5 == 4) len_now = 0;
      else len_now = tb_range(NUM_CH + 4, len);
      tb_set_config(len_now, tb_range(1, 5));
      st_gap_min = len;
      st_gap_max = 2 * len;
      st_left    = 1;
      st_mode    = ST_GAPS;
      tb_events_random(1, 4, 1, 6);
      enable = 1'b1;
      case (round % 3)
        0: tb_wait_edges(tb_below(3 * len));
        1: begin
          tb_wait_takes(1);
          tb_wait_edges(tb_below(2 * NUM_CH));
        end
        default: begin
          while (!(wr_req && !wr_gnt)) tb_tick();
          tb_wait_edges(tb_below(2));
        end
      endcase
      tb_reset_pulse();
    end
    // After the last reset, later dumps must be correct.
    tb_wait_bnds(6);
    st_mode = ST_OFF;
    enable  = 1'b0;
    tb_end_check();
    $display("INFO: %0d resets, %0d shorter than one clock", tb_reset_pulses, cov_rst_short);
    tb_require(cov_rst_interval, "reset_mid_interval");
    tb_require(cov_rst_dump, "reset_mid_dump");
    tb_require(cov_rst_waiting, "reset_request_waiting");
    tb_require(cov_rst_short, "reset_shorter_than_clock");
  endtask

  task automatic run_cb_random();
    integer high;
    integer low;
    integer park;
    integer wait_max;
    integer segment;
    integer kind;
    integer len;
    u_sink.set_knobs(1'b0, 40, 3, 3);
    u_sink.set_holdoff(100, 1500);
    tb_set_config(6 * NUM_CH + 40, 2);
    for (segment = 0; segment < 40; segment = segment + 1) begin
      kind = tb_below(8);
      if (kind == 0) len = tb_range(1, NUM_CH + 4);
      else if (kind == 1) len = 0;
      else len = tb_range(2 * NUM_CH + 6, 12 * NUM_CH + 200);
      tb_set_config(len, tb_below(32));
      st_gap_min = 1 + tb_below(4 * NUM_CH);
      st_gap_max = st_gap_min + tb_below(8 * NUM_CH);
      st_left    = 1;
      st_mode    = ST_GAPS;
      high       = tb_range(1, 2);
      low        = tb_range(1, 2);
      if (tb_below(4) == 0) tb_events_periodic(high, low, 1'b1);
      else begin
        high = tb_range(1, 12);
        low  = tb_range(1, 40);
        tb_events_random(1, high, 1, low);
      end
      if (tb_below(3) == 0) begin
        park     = tb_below(100);
        wait_max = tb_below(6);
        u_sink.set_knobs(1'b0, park, wait_max, tb_below(20));
      end
      enable = (tb_below(6) != 0);
      tb_wait_edges(tb_range(50, 3000));
    end
    st_mode = ST_OFF;
    enable  = 1'b0;
    tb_end_check();
    tb_require(cov_gnt_delay[0], "grant_delay_0");
    tb_require(cov_gnt_delay[1], "grant_delay_1");
    tb_require(cov_gnt_delay[2], "grant_delay_100_plus");
    tb_require(mdl_overruns, "overrun");
  endtask

  // Grant every cycle: dumps with and without averages, timer and strobe boundaries.
  task automatic run_cb_perf();
    integer round;
    integer worst_burst;
    integer worst_avg;
    integer len;
    reg     perf_failed;
    len         = 2 * NUM_CH + 20;
    worst_burst = -1;
    worst_avg   = -1;
    perf_failed = 1'b0;
    u_sink.set_knobs(1'b1, 100, 0, 0);
    tb_set_config(len, 2);
    tb_events_random(1, 3, 1, 3);
    tb_enable_on();
    for (round = 0; round < 16; round = round + 1) begin
      if (round == 8) tb_timer_to_strobe(len, len + 10);
      tb_perf_burst = -1;
      tb_perf_avg   = -1;
      tb_wait_dumps(1);
      if (tb_perf_burst >= 0) begin
        $display("INFO: %s boundary, dump of %0d words: %0d clocks (limit %0d, budget %0d)",
                 tb_perf_strobe ? "strobe" : "timer", NUM_CH, tb_perf_burst, PERF_BURST_LIMIT,
                 NUM_CH + 3);
        if (tb_perf_burst > worst_burst) worst_burst = tb_perf_burst;
      end
      if (tb_perf_avg >= 0) begin
        $display("INFO: %s boundary, dump of %0d words: %0d clocks (limit %0d, budget %0d)",
                 tb_perf_strobe ? "strobe" : "timer", 2 * NUM_CH, tb_perf_avg, PERF_AVG_LIMIT,
                 2 * NUM_CH + 3);
        if (tb_perf_avg > worst_avg) worst_avg = tb_perf_avg;
      end
    end
    st_mode = ST_OFF;
    enable  = 1'b0;
    tb_end_check();
    $display("PERF cb dump burst NUM_CH=%0d: %0d clocks (limit %0d)", NUM_CH, worst_burst,
             PERF_BURST_LIMIT);
    $display("PERF cb dump burst+avg NUM_CH=%0d: %0d clocks (limit %0d)", NUM_CH, worst_avg,
             PERF_AVG_LIMIT);
    if (worst_burst < 0 || worst_avg < 0) tb_fail("perf_not_measured");
    if (worst_burst > PERF_BURST_LIMIT || worst_avg > PERF_AVG_LIMIT) perf_failed = 1'b1;
    if (mdl_overruns != 0) tb_fail("overrun_in_perf");
    if (perf_failed) tb_fail("perf_target");
  endtask

  // ---------------------------------------------------------------- main
  initial begin : main
    integer ch;
    integer slot;
    rst_n              = 1'b0;
    enable             = 1'b0;
    intv_strobe        = 1'b0;
    intv_len           = 24'd0;
    avg_len            = 5'd1;
    burst_base         = {ADDR_W{1'b0}};
    avg_base           = {ADDR_W{1'b0}};
    ev_edge            = {NUM_CH{1'b0}};
    tb_gnt_force       = 0;
    tb_finished        = 1'b0;
    tb_debug           = $test$plusargs("debug");
    tb_edge            = 0;
    tb_stall           = 0;
    tb_rel_edges       = 0;
    tb_reset_events    = 0;
    tb_reset_seen      = 0;
    tb_reset_pulses    = 0;
    tb_dumps           = 0;
    tb_posts           = 0;
    tb_perf_burst      = -1;
    tb_perf_avg        = -1;
    tb_perf_strobe     = 1'b0;
    mdl_ef_edge        = -1;
    tb_len_at_bnd      = 0;
    mdl_bnds           = 0;
    mdl_takes          = 0;
    mdl_overruns       = 0;
    mdl_ee_edge        = -1;
    mdl_periods        = 0;
    mdl_last_take_pos  = 0;
    mdl_last_take_edge = -1;
    dr_hmin            = 1;
    dr_hmax            = 1;
    dr_lmin            = 1;
    dr_lmax            = 1;
    st_mode            = ST_OFF;
    st_at              = -1;
    st_gap_min         = 1;
    st_gap_max         = 1;
    st_left            = 1;
    dr_record_ok       = 1'b0;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      dr_mode[ch]     = DR_IDLE;
      dr_hi[ch]       = 1;
      dr_lo[ch]       = 1;
      dr_left[ch]     = 1;
      dr_count[ch]    = -1;
      dr_at[ch]       = -1;
      dr_level[ch]    = 1'b0;
      ph_mode[ch]     = PH_OFF;
      ph_off[ch]      = 1;
      tb_rises[ch]    = 0;
      tb_maybes[ch]   = 0;
      tb_word_sum[ch] = 0;
      mdl_acc[ch]     = 0;
      dp_lo[ch]       = 0;
      dp_hi[ch]       = 0;
      dp_val[ch]      = 0;
    end
    for (slot = 0; slot < 4; slot = slot + 1) begin
      obs_seq[slot] = -1;
      for (ch = 0; ch < NUM_CH; ch = ch + 1) obs_word[slot][ch] = -1;
    end
    cov_cnt_at_bnd     = 0;
    cov_cnt_before_bnd = 0;
    cov_all_count      = 0;
    cov_clip_count     = 0;
    cov_exact_max      = 0;
    cov_acc_clip       = 0;
    cov_acc_65532      = 0;
    for (slot = 0; slot <= 16; slot = slot + 1) cov_n_done[slot] = 0;
    for (slot = 0; slot < 4; slot = slot + 1) cov_bank[slot] = 0;
    for (slot = 0; slot < 3; slot = slot + 1) cov_gnt_delay[slot] = 0;
    cov_avg_len_0         = 0;
    cov_avg_len_high      = 0;
    cov_dump_avg          = 0;
    cov_dump_burst        = 0;
    cov_wrap              = 0;
    cov_overlap           = 0;
    cov_strobe_bnd        = 0;
    cov_timer_bnd         = 0;
    cov_to_strobe         = 0;
    cov_to_timer          = 0;
    cov_strobe_ee         = 0;
    cov_strobe_off        = 0;
    cov_fall_interval     = 0;
    cov_fall_dump         = 0;
    cov_fall_bnd          = 0;
    cov_fall_period       = 0;
    cov_one_low           = 0;
    cov_ovr_first         = 0;
    cov_ovr_middle        = 0;
    cov_ovr_last          = 0;
    cov_take_lastpost     = 0;
    cov_take_lastpost_avg = 0;
    cov_lp_before         = 0;
    cov_lp_after          = 0;
    mdl_bnd_last_post     = 1'b0;
    mdl_bnd_overran       = 1'b0;
    cov_partial           = 0;
    cov_ovr_sat           = 0;
    cov_len_change        = 0;
    cov_rst_interval      = 0;
    cov_rst_dump          = 0;
    cov_rst_waiting       = 0;
    cov_rst_short         = 0;
    tb_flush();
    tb_cycle_limit = 100000;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    // Fixed default seed per test; cb_xinit repeats cb_random's stimulus.
    if (tb_test == "cb_latency") begin
      tb_seed        = 21;
      tb_cycle_limit = 40000 + 400 * NUM_CH;
    end else if (tb_test == "cb_max_rate") begin
      tb_seed        = 22;
      tb_cycle_limit = 100000 + 1000 * NUM_CH;
    end else if (tb_test == "cb_narrow") begin
      tb_seed        = 23;
      tb_cycle_limit = 100000 + 600 * NUM_CH;
    end else if (tb_test == "cb_random_phase") begin
      tb_seed        = 24;
      tb_cycle_limit = 200000 + 1000 * NUM_CH;
    end else if (tb_test == "cb_counter_sat") begin
      tb_seed        = 25;
      tb_cycle_limit = 200000;
    end else if (tb_test == "cb_acc_sat") begin
      tb_seed        = 26;
      tb_cycle_limit = 350000;
    end else if (tb_test == "cb_avg_len") begin
      tb_seed        = 27;
      tb_cycle_limit = 300000 + 4000 * NUM_CH;
    end else if (tb_test == "cb_banks") begin
      tb_seed        = 28;
      tb_cycle_limit = 100000 + 1000 * NUM_CH;
    end else if (tb_test == "cb_strobe") begin
      tb_seed        = 29;
      tb_cycle_limit = 100000 + 800 * NUM_CH;
    end else if (tb_test == "cb_timer") begin
      tb_seed        = 30;
      tb_cycle_limit = 200000 + 800 * NUM_CH;
    end else if (tb_test == "cb_enable") begin
      tb_seed        = 31;
      tb_cycle_limit = 100000 + 800 * NUM_CH;
    end else if (tb_test == "cb_overrun") begin
      tb_seed        = 32;
      tb_cycle_limit = 100000 + 800 * NUM_CH;
    end else if (tb_test == "cb_overrun_sat") begin
      tb_seed        = 33;
      tb_cycle_limit = 150000;
    end else if (tb_test == "cb_reset") begin
      tb_seed        = 34;
      tb_cycle_limit = 100000 + 800 * NUM_CH;
    end else if (tb_test == "cb_random" || tb_test == "cb_xinit") begin
      tb_seed        = 35;
      tb_cycle_limit = 200000;
    end else if (tb_test == "cb_last_post") begin
      tb_seed        = 37;
      tb_cycle_limit = 40000 + 600 * NUM_CH;
    end else if (tb_test == "cb_perf") begin
      tb_seed        = 36;
      tb_cycle_limit = 20000 + 100 * NUM_CH;
    end else begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d NUM_CH %0d ADDR_W %0d", tb_test, tb_seed, NUM_CH, ADDR_W);
    tb_rng = tb_next(tb_seed ^ 32'h1234_5678);
    dr_rng = tb_next(tb_seed ^ 32'h0bad_cafe);
    u_sink.set_seed(tb_seed);

    // Power-on reset: low for five edges, released between edges.
    repeat (5) @(posedge clk);
    #3;
    rst_n = 1'b1;
    tb_wait_edges(3);

    if (tb_test == "cb_latency") run_cb_latency();
    else if (tb_test == "cb_max_rate") run_cb_max_rate();
    else if (tb_test == "cb_narrow") run_cb_narrow();
    else if (tb_test == "cb_random_phase") run_cb_random_phase();
    else if (tb_test == "cb_counter_sat") run_cb_counter_sat();
    else if (tb_test == "cb_acc_sat") run_cb_acc_sat();
    else if (tb_test == "cb_avg_len") run_cb_avg_len();
    else if (tb_test == "cb_banks") run_cb_banks();
    else if (tb_test == "cb_strobe") run_cb_strobe();
    else if (tb_test == "cb_timer") run_cb_timer();
    else if (tb_test == "cb_enable") run_cb_enable();
    else if (tb_test == "cb_overrun") run_cb_overrun();
    else if (tb_test == "cb_overrun_sat") run_cb_overrun_sat();
    else if (tb_test == "cb_reset") run_cb_reset();
    else if (tb_test == "cb_random" || tb_test == "cb_xinit") run_cb_random();
    else if (tb_test == "cb_perf") run_cb_perf();
    else if (tb_test == "cb_last_post") run_cb_last_post();
    else tb_fail("unknown_test");
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
