// tb_wp_sync_bit.sv: unit test of wp_sync_bit (test wp_sync_levels), written from the
// specification's "wp_sync_bit": levels driven clear of the edges show at exactly E+1, changes at
// random phase after the second or third edge, bits independent, reset clears both flops.
// Stimulus comes from a seeded xorshift generator, so Icarus and Verilator see the same times.
module tb_wp_sync_bit;
  localparam integer MULTI_W = 4;
  // Bit 0 is the default-width instance, bits 1 to MULTI_W the wide one.
  localparam integer BITS = 1 + MULTI_W;
  localparam integer DEFAULT_SEED = 3;
  localparam integer LEVEL_CYCLES = 3000;
  localparam integer PHASE_PERIODS = 3000;
  // A bit changes again only after its last change has had three edges to show.
  localparam integer MIN_GAP = 3;

  logic            clk;
  logic            rst_n;
  logic [BITS-1:0] in_async;
  wire  [BITS-1:0] out_sync;

  wp_sync_bit u_single_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_async(in_async[0:0]),
      .out_sync(out_sync[0:0])
  );

  wp_sync_bit #(
      .WIDTH(MULTI_W)
  ) u_multi_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_async(in_async[BITS-1:1]),
      .out_sync(out_sync[BITS-1:1])
  );

  // Levels driven in the two periods before the last edge: the older one shows on out_sync now.
  logic [BITS-1:0] driven_last;
  logic [BITS-1:0] driven_before;

  // Random-phase changes, per bit: time of the last change, the level before and after it, the
  // time of the next one, and whether the new level has been seen yet.
  int              change_time       [BITS];
  logic            level_old         [BITS];
  logic            level_new         [BITS];
  int              next_change       [BITS];
  logic            change_seen       [BITS];
  logic            change_pending    [BITS];

  // Tally: each must occur, or the test fails.
  int              cover_changes;
  int              cover_at_edge;
  int              cover_before_edge;
  int              cover_seen_second;
  int              cover_seen_third;
  int              cover_level_flips;
  int              cover_reset_pulse;

  // Clock, watchdog, generator, checks and RESULT line, shared with the other wrapper tests.
  `include "wp_unit_tb.svh"

  function automatic logic is_rising_edge_time(input int at_time);
    return ((at_time % CLK_PERIOD) == CLK_HALF);
  endfunction

  // out_sync may move only at a rising clk edge or in reset.
  always @(out_sync) begin
    if (rst_n === 1'b1 && !(is_rising_edge_time(int'($time)) && clk === 1'b1)) begin
      report_error($sformatf(
                   "out_sync moved to %b at time %0t, not at a rising clk edge", out_sync, $time));
    end
  end

  // Rising edges at or after from_time, up to and including to_time.
  function automatic int edges_between(input int from_time, input int to_time);
    int first_edge;
    if (from_time <= CLK_HALF) first_edge = CLK_HALF;
    else
      first_edge = CLK_HALF + ((from_time - CLK_HALF + CLK_PERIOD - 1) / CLK_PERIOD) * CLK_PERIOD;
    if (to_time < first_edge) return 0;
    return (to_time - first_edge) / CLK_PERIOD + 1;
  endfunction

  // Delays are counted out in single units: Verilator warns that a computed delay may be zero.
  task automatic wait_after_edge(input int delay);
    @(posedge clk);
    edge_index = edge_index + 1;
    repeat (delay) #(1);
  endtask

  // Reset with every input high, then release at a falling edge: a first flop left at 1 would show
  // after the first edge, a second flop left at 1 at once. Both cleared, the level shows at E+1
  // where E is the first edge after release.
  task automatic check_release(input string where);
    in_async = '1;
    repeat (2) begin
      wait_after_edge(1);
      expect_bus({where, " in reset: out_sync"}, 32'(out_sync), 32'd0);
    end
    @(negedge clk);
    rst_n = 1'b1;
    #(1);
    expect_bus({where, " after release, before E: out_sync"}, 32'(out_sync), 32'd0);
    wait_after_edge(1);
    expect_bus({where, " after E: out_sync"}, 32'(out_sync), 32'd0);
    wait_after_edge(1);
    expect_bus({where, " after E+1: out_sync"}, 32'(out_sync), 32'(in_async));
  endtask

  // Reset asserted between edges, with out_sync all ones: word-pack's resets are asynchronous,
  // so out_sync clears at once, before the next edge.
  task automatic check_reset_in_operation;
    in_async = '1;
    repeat (3) wait_after_edge(1);
    expect_bus("before reset: out_sync", 32'(out_sync), 32'((1 << BITS) - 1));
    #(4);
    rst_n = 1'b0;
    #(1);
    expect_bus("at reset assertion: out_sync", 32'(out_sync), 32'd0);
    check_release("reset in operation:");
    // A pulse that falls and rises between two edges: no edge sees it, yet both flops clear.
    wait_after_edge(4);
    rst_n = 1'b0;
    #(1);
    expect_bus("at a reset pulse between edges: out_sync", 32'(out_sync), 32'd0);
    #(1);
    rst_n = 1'b1;
    #(1);
    expect_bus("after a reset pulse, before E: out_sync", 32'(out_sync), 32'd0);
    wait_after_edge(1);
    expect_bus("after a reset pulse, after E: out_sync", 32'(out_sync), 32'd0);
    wait_after_edge(1);
    expect_bus("after a reset pulse, after E+1: out_sync", 32'(out_sync), 32'(in_async));
    cover_reset_pulse = cover_reset_pulse + 1;
  endtask

  // Levels that change once per period, clear of the edges: half just after the edge, the rest
  // at a random time at least four units before the next edge. Each shows at exactly E+1.
  task automatic run_levels;
    logic [BITS-1:0] level;
    // Settle: three edges with the current level.
    repeat (3) wait_after_edge(1);
    driven_last   = in_async;
    driven_before = in_async;
    for (int cycle = 0; cycle < LEVEL_CYCLES; cycle++) begin
      // Now just after an edge: out_sync shows the level captured at the edge before.
      expect_bus("level at E+1: out_sync", 32'(out_sync), 32'(driven_before));
      level = BITS'(rand32());
      if (rand_below(2) == 1) repeat (rand_below(CLK_PERIOD - 4)) #(1);
      for (int bit_index = 0; bit_index < BITS; bit_index++) begin
        if (level[bit_index] != in_async[bit_index]) cover_level_flips = cover_level_flips + 1;
      end
      in_async      = level;
      driven_before = driven_last;
      driven_last   = level;
      wait_after_edge(1);
    end
  endtask

  // Next change of a bit: at least MIN_GAP periods on, at a random phase; one in four lands
  // exactly on a rising edge and one in eight one time unit before it.
  function automatic int schedule_change(input int after_time);
    int at_time;
    int edge_time;
    int pick;
    at_time   = after_time + MIN_GAP * CLK_PERIOD + rand_below(4 * CLK_PERIOD);
    edge_time = CLK_HALF + ((at_time - CLK_HALF + CLK_PERIOD - 1) / CLK_PERIOD) * CLK_PERIOD;
    pick      = rand_below(8);
    case (pick)
      0, 1:    at_time = edge_time;
      2:       at_time = edge_time - 1;
      default: ;
    endcase
    return at_time;
  endfunction

  // Compares each bit with its last change: the old level before the second edge, the new one
  // from the third edge on, either at the second (the change may miss the first edge).
  task automatic check_changes(input int now);
    int edges;
    for (int bit_index = 0; bit_index < BITS; bit_index++) begin
      if (!change_pending[bit_index]) continue;
      edges = edges_between(change_time[bit_index], now);
      if (edges < 2) begin
        expect_bit($sformatf("bit %0d, %0d edges after a change", bit_index, edges),
                   out_sync[bit_index], level_old[bit_index]);
      end else if (edges == 2) begin
        checks = checks + 1;
        if (out_sync[bit_index] === level_new[bit_index]) begin
          change_seen[bit_index] = 1'b1;
          cover_seen_second      = cover_seen_second + 1;
        end else if (out_sync[bit_index] !== level_old[bit_index]) begin
          report_error($sformatf(
                       "bit %0d, 2 edges after a change: got %b", bit_index, out_sync[bit_index]));
        end
      end else begin
        expect_bit($sformatf("bit %0d, %0d edges after a change", bit_index, edges),
                   out_sync[bit_index], level_new[bit_index]);
        if (!change_seen[bit_index]) cover_seen_third = cover_seen_third + 1;
        change_pending[bit_index] = 1'b0;
      end
    end
  endtask

  // Every bit changes at its own random times; the run steps one time unit at a time and
  // compares out_sync once a period, half a clock after the rising edge.
  task automatic run_phases;
    int now;
    int end_time;
    // Start just after a falling edge, with the levels settled.
    @(negedge clk);
    now = int'($time);
    for (int bit_index = 0; bit_index < BITS; bit_index++) begin
      change_pending[bit_index] = 1'b0;
      next_change[bit_index]    = schedule_change(now);
    end
    end_time = now + PHASE_PERIODS * CLK_PERIOD;
    while (now < end_time) begin
      #(1);
      now = int'($time);
      if ((now % CLK_PERIOD) == CLK_HALF + CLK_HALF / 2) check_changes(now);
      for (int bit_index = 0; bit_index < BITS; bit_index++) begin
        if (now == next_change[bit_index]) begin
          level_old[bit_index]      = in_async[bit_index];
          level_new[bit_index]      = !in_async[bit_index];
          in_async[bit_index]       = !in_async[bit_index];
          change_time[bit_index]    = now;
          change_seen[bit_index]    = 1'b0;
          change_pending[bit_index] = 1'b1;
          next_change[bit_index]    = schedule_change(now);
          cover_changes             = cover_changes + 1;
          if (is_rising_edge_time(now)) cover_at_edge = cover_at_edge + 1;
          if (is_rising_edge_time(now + 1)) cover_before_edge = cover_before_edge + 1;
        end
      end
      if ((now % CLK_PERIOD) == CLK_HALF) edge_index = edge_index + 1;
    end
    // Let the last changes show.
    repeat (4) begin
      #(CLK_PERIOD);
      check_changes(int'($time));
    end
  endtask

  initial begin
    clk               = 1'b0;
    rst_n             = 1'b0;
    in_async          = '1;
    errors            = 0;
    checks            = 0;
    edge_index        = 0;
    watchdog_limit    = 2 * LEVEL_CYCLES + PHASE_PERIODS + 200;
    long_permille     = 0;
    cover_changes     = 0;
    cover_at_edge     = 0;
    cover_before_edge = 0;
    cover_seen_second = 0;
    cover_seen_third  = 0;
    cover_level_flips = 0;
    cover_reset_pulse = 0;
    driven_last       = '0;
    driven_before     = '0;
    for (int bit_index = 0; bit_index < BITS; bit_index++) begin
      change_time[bit_index]    = 0;
      level_old[bit_index]      = 1'b0;
      level_new[bit_index]      = 1'b0;
      next_change[bit_index]    = 0;
      change_seen[bit_index]    = 1'b0;
      change_pending[bit_index] = 1'b0;
    end
    start_test("wp_sync_levels", DEFAULT_SEED, 32'h5EED_5B17);
    if (test_name == "wp_sync_levels") begin
      check_release("from power-up:");
      run_levels();
      run_phases();
      check_reset_in_operation();
      run_levels();
      $display("INFO: random-phase changes seen after the second edge %0d, after the third %0d",
               cover_seen_second, cover_seen_third);
      check_cover("level_flips", cover_level_flips);
      check_cover("phase_changes", cover_changes);
      check_cover("change_on_the_edge", cover_at_edge);
      check_cover("change_one_unit_before_the_edge", cover_before_edge);
      check_cover("reset_pulse_between_edges", cover_reset_pulse);
    end else begin
      fail_unknown_test();
    end
    finish_test();
  end

endmodule
