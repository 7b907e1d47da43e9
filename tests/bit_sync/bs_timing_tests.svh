// bs_timing_tests.svh: tests of tb_pcm_bit_sync, included in its module body: the half-bit flip
// next to each cell event (bs_flip_edges), restarts that change the rate next to a wrap
// (bs_rate_restart). bs_flip_edges reads one net inside the design, the top level's lk_flip (the
// lock detector's flip request), to class each request by its timing; nothing else inside.

localparam integer TT_CLASSES = 10;
localparam integer TT_EVENT_RING = 16;
localparam integer TT_REQUEST_SLOTS = 4;
// The frame synchronizer's input limits in clocks (PCM frame synchronizer block: specification,
// section "Timing limits of the input"): 2 T high, 2 T low, 1 T setup, 2 T hold.
localparam integer TT_MIN_HIGH = 2;
localparam integer TT_MIN_LOW = 2;
localparam integer TT_MIN_SETUP = 1;
localparam integer TT_MIN_HOLD = 2;
// bs_flip_edges: bits the line runs in each acquisition (two windows of 32 transitions on random
// Bi-phase data, 1.5 transitions a bit), and the acquisitions Verilator runs at the least.
localparam integer FLIP_WINDOW_BITS = 60;
localparam integer FLIP_MIN_ACQUISITIONS = 2000;
// bs_rate_restart's settings (specification, section "Test plan").
localparam [31:0] RATE_IDLE_INC = 32'h0200_0000;  // 2^25, 128 clocks a bit
localparam [31:0] RATE_FAST_INC = 32'd480_000_000;  // 8.95 clocks a bit
localparam [31:0] RATE_TOP_INC = 32'h2000_0000;  // 2^29, 8 clocks a bit
localparam [31:0] RATE_LOW_INC = 32'd14_124_597;  // 304.08 clocks a bit
// kp 7 with the recommended integral shift, 2 kp + 1 ("Configuration"): with the default ki 8
// the loop is far underdamped (zeta about 0.04) and from some line phases takes more than 256
// bit times to lock.
localparam [3:0] RATE_LOW_KP = 4'd7;
localparam [3:0] RATE_LOW_KI = 4'd15;
localparam [31:0] RATE_BIPHM_INC = 32'd99_992_007;  // 42.95 clocks a bit
localparam real RATE_BIPHM_OFFSET = -0.008;
localparam integer RATE_BIPHM_ROUNDS = 24;

// ---------------------------------------------------------------- output timing monitor
// Every clock while tt_on, locked or not: each out_clk phase and the out_data setup and hold
// around each rise, from the outputs before each edge (as the frame synchronizer samples them),
// each in whole clocks between the edges that set them. A phase is measured only between two
// changes seen after the reset release.
reg     tt_on;
integer tt_edge;  // clk edges since time 0
reg     tt_clk_prev;
reg     tt_data_prev;
integer tt_rise_edge;
integer tt_fall_edge;
integer tt_data_edge;
integer tt_min_high;
integer tt_min_low;
integer tt_min_setup;
integer tt_min_hold;
integer tt_rises;
// Cell events located from the outputs ("Outputs and timing"): a wrap W from out_strobe (high
// from W+2, so seen before the edge W+3), a mid event M from the out_clk rise (high from M+2).
// An event less than 3/8 bit after the natural event before it is the one a flip made (a flip
// leaves the other events on their grid of half bits): it is logged as a cut and is no request's
// neighbour, since the classes are of the events a request falls next to.
integer tt_event_edge                                             [   0:TT_EVENT_RING-1];
reg     tt_event_mid                                              [   0:TT_EVENT_RING-1];
reg     tt_event_cut                                              [   0:TT_EVENT_RING-1];
integer tt_events;
integer tt_cuts;
integer tt_grid_edge;
integer tt_cut_clocks;
integer tt_wraps;
integer tt_last_wrap;
integer tt_wrap_gap;  // clocks between the last two located wraps
integer tt_prev_gap;  // and between the two before
// bs_rate_restart: the edge of the last restart, and the shortest and longest cell that starts at
// a wrap two or more edges after it (the cells whose steps all come from one sampled increment).
integer tt_restart_edge;
integer tt_cell_min;
integer tt_cell_max;
// Flip requests: the edge X at which the NCO first sees lk_flip high, classed at X+6 (every
// event up to X+2 is located by then) by its offset X - V from the nearest wrap and from the
// nearest mid event V, each within two edges. Classes 0 to 4: wrap -2 .. +2; 5 to 9: mid.
integer tt_req_edge                                               [0:TT_REQUEST_SLOTS-1];
integer tt_requests;
integer tt_requests_near;
integer tt_last_request;
integer tt_class_count                                            [      0:TT_CLASSES-1];
integer tt_print_left;

initial begin : timing_init
  integer i;
  tt_on            = 1'b0;
  tt_edge          = 0;
  tt_events        = 0;
  tt_cuts          = 0;
  tt_grid_edge     = -1;
  tt_cut_clocks    = 1;
  tt_wraps         = 0;
  tt_last_wrap     = -1;
  tt_wrap_gap      = -1;
  tt_prev_gap      = -1;
  tt_restart_edge  = 0;
  tt_cell_min      = 1000000;
  tt_cell_max      = 0;
  tt_requests      = 0;
  tt_requests_near = 0;
  tt_last_request  = -1;
  tt_print_left    = 0;
  tt_rises         = 0;
  tt_min_high      = 1000000;
  tt_min_low       = 1000000;
  tt_min_setup     = 1000000;
  tt_min_hold      = 1000000;
  for (i = 0; i < TT_REQUEST_SLOTS; i = i + 1) tt_req_edge[i] = -1;
  for (i = 0; i < TT_CLASSES; i = i + 1) tt_class_count[i] = 0;
  for (i = 0; i < TT_EVENT_RING; i = i + 1) begin
    tt_event_edge[i] = -1000;
    tt_event_mid[i]  = 1'b0;
    tt_event_cut[i]  = 1'b1;
  end
end

function string tt_class_name(input integer index);
  string kind;
  kind = "wrap";
  if (index >= 5) kind = "mid";
  if (index % 5 >= 2) tt_class_name = $sformatf("%s+%0d", kind, index % 5 - 2);
  else tt_class_name = $sformatf("%s%0d", kind, index % 5 - 2);
endfunction

task automatic tt_violation(input string what, input integer clocks, input integer limit);
  $display(
      "ERROR: cycle %0d (edge %0d): %s %0d clock(s), limit %0d; the last flip request at edge %0d",
      tb_cycle, tt_edge, what, clocks, limit, tt_last_request);
  tb_fail("outclk_timing");
endtask

task automatic tt_log_event(input integer edge_at, input reg is_mid);
  integer slot;
  reg     cut;
  cut = (tt_grid_edge >= 0) && (edge_at - tt_grid_edge < tt_cut_clocks);
  if (cut) tt_cuts = tt_cuts + 1;
  else tt_grid_edge = edge_at;
  slot                = tt_events % TT_EVENT_RING;
  tt_event_edge[slot] = edge_at;
  tt_event_mid[slot]  = is_mid;
  tt_event_cut[slot]  = cut;
  tt_events           = tt_events + 1;
  if (!is_mid) begin
    tt_wraps = tt_wraps + 1;
    if (tt_last_wrap >= 0) begin
      tt_prev_gap = tt_wrap_gap;
      tt_wrap_gap = edge_at - tt_last_wrap;
      if (tt_last_wrap >= tt_restart_edge + 2) begin
        if (tt_wrap_gap < tt_cell_min) tt_cell_min = tt_wrap_gap;
        if (tt_wrap_gap > tt_cell_max) tt_cell_max = tt_wrap_gap;
      end
    end
    tt_last_wrap = edge_at;
  end
endtask

// The nearest natural event of a kind within two edges of the request: its class, -1 if none.
function integer tt_class_of(input integer request, input reg is_mid);
  integer i;
  integer best;
  integer offset;
  best        = 3;
  tt_class_of = -1;
  for (i = 0; i < TT_EVENT_RING; i = i + 1) begin
    offset = request - tt_event_edge[i];
    if (!tt_event_cut[i] && tt_event_mid[i] == is_mid && offset >= -2 && offset <= 2 &&
          offset * offset < best * best) begin
      best        = offset;
      tt_class_of = (is_mid ? 5 : 0) + offset + 2;
    end
  end
endfunction

task automatic tt_classify(input integer slot);
  integer wrap_class;
  integer mid_class;
  string  wrap_text;
  string  mid_text;
  wrap_class = tt_class_of(tt_req_edge[slot], 1'b0);
  mid_class  = tt_class_of(tt_req_edge[slot], 1'b1);
  if (wrap_class >= 0) tt_class_count[wrap_class] = tt_class_count[wrap_class] + 1;
  if (mid_class >= 0) tt_class_count[mid_class] = tt_class_count[mid_class] + 1;
  if (wrap_class >= 0 || mid_class >= 0) begin
    tt_requests_near = tt_requests_near + 1;
    if (tt_print_left > 0) begin
      tt_print_left = tt_print_left - 1;
      wrap_text     = "-";
      mid_text      = "-";
      if (wrap_class >= 0) wrap_text = tt_class_name(wrap_class);
      if (mid_class >= 0) mid_text = tt_class_name(mid_class);
      $display(
          "INFO: cycle %0d: flip request at edge %0d: wrap class %s, mid class %s (%s, %0.2f clocks a bit, offset %0.3f %%)",
          tb_cycle, tt_req_edge[slot], wrap_text, mid_text, code_name(tb_code),
          tb_bit_ps / CLK_PS * (1.0 + tb_offset), tb_offset * 100.0);
    end
  end
  tt_req_edge[slot] = -1;
endtask

always @(posedge clk) begin : timing_monitor
  integer slot;
  reg     taken;
  tt_edge = tt_edge + 1;
  if (!rst_n || !tt_on) begin
    tt_clk_prev  = out_clk;
    tt_data_prev = out_data;
    tt_rise_edge = -1;
    tt_fall_edge = -1;
    tt_data_edge = -1;
    tt_grid_edge = -1;
    tt_last_wrap = -1;
    tt_wrap_gap  = -1;
    tt_prev_gap  = -1;
  end else begin
    if (out_data != tt_data_prev) begin
      if (tt_rise_edge >= 0) begin
        if (tt_edge - tt_rise_edge < tt_min_hold) tt_min_hold = tt_edge - tt_rise_edge;
        if (tt_edge - tt_rise_edge < TT_MIN_HOLD)
          tt_violation("out_data held after the out_clk rise for", tt_edge - tt_rise_edge,
                       TT_MIN_HOLD);
      end
      tt_data_edge = tt_edge;
    end
    if (out_clk && !tt_clk_prev) begin
      if (tt_fall_edge >= 0) begin
        if (tt_edge - tt_fall_edge < tt_min_low) tt_min_low = tt_edge - tt_fall_edge;
        if (tt_edge - tt_fall_edge < TT_MIN_LOW)
          tt_violation("out_clk low for", tt_edge - tt_fall_edge, TT_MIN_LOW);
      end
      if (tt_data_edge >= 0) begin
        if (tt_edge - tt_data_edge < tt_min_setup) tt_min_setup = tt_edge - tt_data_edge;
        if (tt_edge - tt_data_edge < TT_MIN_SETUP)
          tt_violation("out_data set up before the out_clk rise for", tt_edge - tt_data_edge,
                       TT_MIN_SETUP);
      end
      tt_rise_edge = tt_edge;
      tt_rises     = tt_rises + 1;
      tt_log_event(tt_edge - 3, 1'b1);
    end
    if (!out_clk && tt_clk_prev) begin
      if (tt_rise_edge >= 0) begin
        if (tt_edge - tt_rise_edge < tt_min_high) tt_min_high = tt_edge - tt_rise_edge;
        if (tt_edge - tt_rise_edge < TT_MIN_HIGH)
          tt_violation("out_clk high for", tt_edge - tt_rise_edge, TT_MIN_HIGH);
      end
      tt_fall_edge = tt_edge;
    end
    if (out_strobe) tt_log_event(tt_edge - 3, 1'b0);
    tt_clk_prev  = out_clk;
    tt_data_prev = out_data;
  end
  // A request while the monitor is off is counted but not classed.
  if (u_dut.lk_flip === 1'b1) begin
    tt_requests     = tt_requests + 1;
    tt_last_request = tt_edge;
    taken           = 1'b0;
    for (slot = 0; slot < TT_REQUEST_SLOTS; slot = slot + 1) begin
      if (!taken && tt_on && tt_req_edge[slot] < 0) begin
        tt_req_edge[slot] = tt_edge;
        taken             = 1'b1;
      end
    end
  end
  for (slot = 0; slot < TT_REQUEST_SLOTS; slot = slot + 1)
  if (tt_req_edge[slot] >= 0 && tt_edge >= tt_req_edge[slot] + 6) tt_classify(slot);
end

// ---------------------------------------------------------------- helpers
// From reset with the line idle: the block's code, increment and kp, defaults otherwise.
task automatic tt_reset_idle(input integer code, input reg [31:0] inc, input reg [3:0] kp);
  u_sb.sb_stop();
  line_stop();
  rst_n = 1'b0;
  set_defaults();
  cfg_line_code = code[2:0];
  cfg_nco_inc   = inc;
  cfg_kp_shift  = kp;
  tb_inc        = inc;
  tb_cases      = tb_cases + 1;
  u_gen.gen_reset(tb_seed * 7919 + tb_cases, 15'h7fff);
  line_set(code, 0.0, 0.0, 0);
  u_sb.sb_clear();
  repeat (3) @(negedge clk);
  rst_n           = 1'b1;
  // The first edge after the release samples the configuration.
  tt_restart_edge = tt_edge + 1;
  tt_cell_min     = 1000000;
  tt_cell_max     = 0;
endtask

// Called at a negedge: restart high for the next edge alone; the cell extremes counted afresh
// from it.
task automatic tt_pulse_restart();
  tt_restart_edge = tt_edge + 1;
  tt_cell_min     = 1000000;
  tt_cell_max     = 0;
  restart         = 1'b1;
  @(negedge clk);
  restart = 1'b0;
endtask

function integer tt_classes_met(input integer dummy);
  integer i;
  tt_classes_met = 0;
  for (i = 0; i < TT_CLASSES; i = i + 1)
  if (tt_class_count[i] > 0) tt_classes_met = tt_classes_met + 1;
endfunction

task automatic tt_print_classes(input string what);
  integer i;
  string  counts;
  counts = "";
  for (i = 0; i < TT_CLASSES; i = i + 1)
    counts = {counts, $sformatf(" %s=%0d", tt_class_name(i), tt_class_count[i])};
  $display("PERF %s %s classes_met=%0d/%0d%s", tb_test, what, tt_classes_met(0), TT_CLASSES,
           counts);
endtask

// ---------------------------------------------------------------- bs_flip_edges
// Bi-phase-L, -M and -S at the defaults, 48 to 300 clocks a bit, the line within +-1 %, no
// jitter: acquisitions from random line phases, one in four from reset, the others by restart
// with the line stopped for a bit and started again after a random wait of up to a bit. About
// half the acquisitions start on the wrong half and the lock detector asks for a flip at its
// first or second window; that request falls at a random edge next to the cell events of a loop
// still pulling in. The monitor above checks the regenerated clock and data in every clock,
// locked or not, and classes every request (ten classes: -2 to +2 edges around a wrap and around
// a mid event). Acquisitions run until every class is met (every request is a natural one; none
// is forced), Verilator at least FLIP_MIN_ACQUISITIONS of them; the run fails if the classes are
// not all met one acquisition before the watchdog. An acquisition whose request fell next to an
// event (Verilator: any request) runs on to lock within 256 bit times and has every bit checked
// after it; the others end FLIP_WINDOW_BITS after the line started.
task automatic run_bs_flip_edges();
  integer acquisition;
  integer code;
  integer requests_before;
  integer near_before;
  integer with_request;
  integer with_near;
  integer resets;
  integer locked;
  integer budget;
  real    clocks;
  real    offset;
  real    start_ps;
  acquisition   = 0;
  with_request  = 0;
  with_near     = 0;
  resets        = 0;
  locked        = 0;
  tt_print_left = 200;
  // One acquisition at the slowest rate, run to lock with its bits checked, fits in this margin.
  budget        = tb_cycle_limit - 150000;
  if (LONG_RUN == 0)
    $display(
        "INFO: Icarus stops once every class is met; only acquisitions with a request next to an event run on to lock (Verilator: at least %0d acquisitions, every one with a request to lock)",
        FLIP_MIN_ACQUISITIONS
    );
  tt_reset_idle(CODE_BIPHL, inc_of_clocks(100.0), KP_DEFAULT);
  tt_on    = 1'b1;
  start_ps = $realtime;
  while (!tb_finished && tb_cycle < budget && (tt_classes_met(
      0
  ) < TT_CLASSES || (LONG_RUN != 0 && acquisition < FLIP_MIN_ACQUISITIONS))) begin
    code   = CODE_BIPHL + tb_below(3);
    clocks = 48.0 + 252.0 * tb_uniform(0);
    offset = (2.0 * tb_uniform(0) - 1.0) * 0.01;
    if (tb_below(4) == 0) begin
      tt_reset_idle(code, inc_of_clocks(clocks), KP_DEFAULT);
      resets = resets + 1;
    end else begin
      u_sb.sb_stop();
      line_stop();
      @(negedge clk);
      cfg_line_code = code[2:0];
      tb_inc        = inc_of_clocks(clocks);
      cfg_nco_inc   = tb_inc;
      tt_pulse_restart();
    end
    tt_cut_clocks = $rtoi(0.375 * clocks);
    line_set(code, offset, 0.0, 0);
    repeat (tb_below($rtoi(clocks))) @(negedge clk);
    u_sb.sb_clear();
    u_sb.sb_arm(SETTLE_BITS);
    requests_before = tt_requests;
    near_before     = tt_requests_near;
    line_start();
    run_bits(FLIP_WINDOW_BITS);
    // A request is classed six edges after it.
    repeat (8) @(posedge clk);
    if (tt_requests != requests_before) with_request = with_request + 1;
    if (tt_requests_near != near_before) with_near = with_near + 1;
    if (tt_requests_near != near_before || (LONG_RUN != 0 && tt_requests != requests_before)) begin
      wait_lock(LOCK_LIMIT, "flip edges");
      run_bits(SETTLE_BITS + 32 + 32);
      check_clean("flip edges");
      locked = locked + 1;
    end
    acquisition = acquisition + 1;
    if (acquisition % 50 == 0) tt_print_classes($sformatf("after_%0d_acquisitions", acquisition));
  end
  $display(
      "PERF bs_flip_edges acquisitions=%0d from_reset=%0d with_request=%0d requests=%0d next_to_an_event=%0d (acquisitions %0d) run_to_lock=%0d cuts=%0d clocks=%0d",
      acquisition, resets, with_request, tt_requests, tt_requests_near, with_near, locked, tt_cuts,
      $rtoi(($realtime - start_ps) / CLK_PS));
  $display(
      "PERF bs_flip_edges out_clk min_high=%0d min_low=%0d min_setup=%0d min_hold=%0d rises=%0d (limits %0d, %0d, %0d, %0d clocks)",
      tt_min_high, tt_min_low, tt_min_setup, tt_min_hold, tt_rises, TT_MIN_HIGH, TT_MIN_LOW,
      TT_MIN_SETUP, TT_MIN_HOLD);
  tt_print_classes("final");
  if (tt_classes_met(0) < TT_CLASSES) begin
    $display("ERROR: %0d of %0d flip request classes met before the cycle budget", tt_classes_met(0
             ), TT_CLASSES);
    tb_fail("flip_classes_unmet");
  end
endtask

// ---------------------------------------------------------------- bs_rate_restart
// Restarts at a set edge from a wrap: with the line idle the cells are all alike, so the next
// wrap is the last located one plus the last cell's length (two equal cells in a row first).
// restart is high for the one clock before the edge wrap + offset, with the new increment,
// code and kp on the ports; the wrap is then checked to be where it was predicted.
task automatic tt_restart_at_wrap(input integer offset_edges, input integer code,
                                  input reg [31:0] inc, input reg [3:0] kp, input reg [3:0] ki);
  integer wraps_before;
  integer wrap_at;
  integer restart_edge;
  integer found;
  integer i;
  wraps_before = tt_wraps;
  while (!tb_finished && (tt_wraps < wraps_before + 3 || tt_wrap_gap != tt_prev_gap))
    @(negedge clk);
  wrap_at      = tt_last_wrap + tt_wrap_gap;
  restart_edge = wrap_at + offset_edges;
  while (!tb_finished && tt_edge < restart_edge - 1) @(negedge clk);
  if (tt_edge != restart_edge - 1) tb_fail("restart_edge_missed");
  cfg_line_code = code[2:0];
  cfg_nco_inc   = inc;
  cfg_kp_shift  = kp;
  cfg_ki_shift  = ki;
  tt_pulse_restart();
  // The predicted wrap is located by its strobe at wrap + 3.
  while (!tb_finished && tt_edge < wrap_at + 4) @(negedge clk);
  found = 0;
  for (i = 0; i < TT_EVENT_RING; i = i + 1)
    if (!tt_event_mid[i] && tt_event_edge[i] == wrap_at) found = 1;
  $display("INFO: cycle %0d: restart at edge W+%0d (wrap W at edge %0d, cells of %0d clocks): %s",
           tb_cycle, offset_edges, wrap_at, tt_wrap_gap,
           (found != 0) ? "wrap located there" : "no wrap there");
  if (found == 0) tb_fail("wrap_not_predicted");
endtask

task automatic tt_print_cells(input string what);
  $display("PERF %s %s cells_from_two_edges_after_the_sampling_edge min=%0d max=%0d clocks",
           tb_test, what, tt_cell_min, tt_cell_max);
endtask

// The line started at a random phase within two bit times, at the programmed rate: lock within
// 256 bit times of its first bit, then the given bits checked.
task automatic tt_line_lock(input integer code, input real offset, input integer bits,
                            input string what);
  line_set(code, offset, 0.0, 0);
  repeat (tb_below($rtoi(2.0 * tb_bit_ps / CLK_PS))) @(negedge clk);
  u_sb.sb_clear();
  u_sb.sb_arm(SETTLE_BITS);
  line_start();
  wait_lock(LOCK_LIMIT, what);
  run_bits(bits);
  check_clean(what);
  perf_line(what);
  tt_print_cells(what);
endtask

// With the bound checkers on (Verilator), legal input at the edges of the strobe-interval bound:
// the cell in progress at a restart that changes the rate, and the cells while a Bi-phase loop
// pulls in. The bound is checked only for cells whose steps all come from one sampled increment
// (specification, section "Test plan", the strobe interval). Icarus runs the same stimulus
// without the checkers, with the bench's own checks: the predicted wraps, lock within 256 bit
// times, every bit after lock, the out_clk and out_data timing of the monitor above.
// 1. Line idle, inc 2^25; inc 480,000,000 taken by a restart at the edge W, W+1, W+2 or W+3 of a
//    wrap W; then NRZ-L at the new rate.
// 2. Line idle, inc 2^29; inc 14,124,597 (304 clocks a bit), kp 7 and ki 15 by a restart at W
//    to W+3, a cell that the restart shortens; then NRZ-L at that rate.
// 3. Bi-phase-M at inc 99,992,007 (42.95 clocks a bit), kp 5, the line 0.8 % slow: restarts a
//    few cells into the line and in lock, each followed by lock and every bit.
task automatic run_bs_rate_restart();
  integer offset_edges;
  integer round;
  tt_cut_clocks = 1;
  tt_on         = 1'b1;
  for (offset_edges = 0; offset_edges < 4; offset_edges = offset_edges + 1) begin
    tt_reset_idle(CODE_NRZL, RATE_IDLE_INC, KP_DEFAULT);
    tt_restart_at_wrap(offset_edges, CODE_NRZL, RATE_FAST_INC, KP_DEFAULT, KI_DEFAULT);
    tb_inc = RATE_FAST_INC;
    tt_line_lock(CODE_NRZL, 0.0, 300, $sformatf("inc 2^25 to 480000000 at W+%0d", offset_edges));
  end
  for (offset_edges = 0; offset_edges < 4; offset_edges = offset_edges + 1) begin
    tt_reset_idle(CODE_NRZL, RATE_TOP_INC, KP_DEFAULT);
    tt_restart_at_wrap(offset_edges, CODE_NRZL, RATE_LOW_INC, RATE_LOW_KP, RATE_LOW_KI);
    tb_inc = RATE_LOW_INC;
    tt_line_lock(CODE_NRZL, 0.0, 100, $sformatf(
                 "inc 2^29 to 14124597 kp 7 ki 15 at W+%0d", offset_edges));
  end
  tt_reset_idle(CODE_BIPHM, RATE_BIPHM_INC, 4'd5);
  tt_line_lock(CODE_BIPHM, RATE_BIPHM_OFFSET, 100, "Bi-phase-M 99992007 kp 5 from reset");
  for (round = 0; round < RATE_BIPHM_ROUNDS; round = round + 1) begin
    // Even rounds restart in lock, odd ones a few cells after the line restarts at a new phase.
    u_sb.sb_stop();
    if (round % 2 == 1) begin
      line_stop();
      repeat (tb_below($rtoi(tb_bit_ps / CLK_PS))) @(negedge clk);
      line_start();
      repeat ($rtoi((2.0 + 4.0 * tb_uniform(0)) * tb_bit_ps / CLK_PS)) @(negedge clk);
    end else begin
      repeat (1 + tb_below($rtoi(tb_bit_ps / CLK_PS))) @(negedge clk);
    end
    tt_pulse_restart();
    u_sb.sb_clear();
    u_sb.sb_arm(SETTLE_BITS);
    tb_first_ps = $realtime;
    wait_lock(LOCK_LIMIT, "Bi-phase-M after a restart");
    run_bits(100);
    check_clean("Bi-phase-M after a restart");
    perf_line($sformatf("Bi-phase-M 99992007 kp 5 restart %0d", round));
    tt_print_cells($sformatf("Bi-phase-M 99992007 kp 5 restart %0d", round));
  end
  $display(
      "PERF bs_rate_restart out_clk min_high=%0d min_low=%0d min_setup=%0d min_hold=%0d rises=%0d (limits %0d, %0d, %0d, %0d clocks)",
      tt_min_high, tt_min_low, tt_min_setup, tt_min_hold, tt_rises, TT_MIN_HIGH, TT_MIN_LOW,
      TT_MIN_SETUP, TT_MIN_HOLD);
endtask
