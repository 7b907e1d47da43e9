// bs_margin_tests.svh: tests of tb_pcm_bit_sync, included in its module body: Bi-phase decisions
// next to edges displaced by the rated jitter (bs_biphase_margin), every strobe in lock checked at
// its time by the timed bit monitor and every bit by the scoreboard.

// Bi-phase-L, -M and -S at inc 2^28 (16 clocks a bit), defaults, the line at +1 % and at -1 %,
// without jitter: after lock and 256 bits, every 6 to 12 bits (start to start) one placed pattern
// whose three transitions around one decision are each moved 1/8 bit the way that puts samples of
// the wrong level into that decision's sums ("Bit decision", "Decoding"):
//  - Bi-phase-L, three equal bits: the boundary before the middle bit late, its mid-cell transition
//    and the boundary after it early, so that both half-cell sums of v(n) take wrong samples;
//  - Bi-phase-M (two ones) and -S (two zeros), two cells that both carry a mid-cell transition: the
//    first cell's mid-cell transition late, the boundary between them and the second cell's
//    mid-cell transition early, three wrong stretches against a(n+1) = s1(n+1) > s2(n).
// The mirror set moves each of these transitions the other way. Against a whole half-cell sum it
// puts one wrong stretch into each of three decisions rather than three into one, but it adds the
// placements the first set lacks (a late mid-cell transition for -L, a late boundary for -M and
// -S), and it meets the loop's phase error in lock from the other side.
// Each placed transition moves by 1/8 bit less 1 ps, a hair inside the rated jitter: the generator
// computes real times, but both simulators round each delay to the bench's time unit (1 ps), so an
// edge set exactly 1/8 bit off could land up to 0.5 ps beyond the limit. With 1 ps less it lands
// within 1/8 bit of its ideal time and of the place its undisplaced edge rounds to; 1 ps is
// 1/20,000 of a clock, so it changes the clock that samples an edge about once in 20,000 edges.
// No loss of lock, no wrong or missing bit in lock; figures are gathered over every code, offset
// and set first, and the verdict comes at the end.
localparam integer MARGIN_PLACEMENTS = (LONG_RUN != 0) ? 1500 : 250;
localparam integer MARGIN_SETS = 2;
localparam integer MARGIN_GAP_MIN = 6;
localparam integer MARGIN_GAP_SPAN = 7;  // gaps of 6 to 12 bits
localparam integer MARGIN_LOCKED_BITS = 256;  // bits of lock before the first placement
localparam integer MARGIN_TAIL_BITS = 16;  // bits after the last placement of a set
localparam real MARGIN_SHIFT_BITS = 0.125;
localparam real MARGIN_INSIDE_PS = 1.0;
localparam integer BIPHASE_MARGIN_CYCLES = (LONG_RUN != 0) ? 12000000 : 3000000;

// Fills the generator's table with one pattern and asks for it; returns once the generator has
// taken it at a cell start. mirror flips every displacement; level is the Bi-phase-L bits.
task automatic margin_place(input integer code, input integer mirror, input integer level);
  real    shift;
  integer i;
  shift = (MARGIN_SHIFT_BITS - MARGIN_INSIDE_PS / tb_bit_ps) * ((mirror != 0) ? -1.0 : 1.0);
  for (i = 0; i < 3; i = i + 1) begin
    u_gen.gen_place_boundary[i] = 0.0;
    u_gen.gen_place_mid[i]      = 0.0;
  end
  if (code == CODE_BIPHL) begin
    for (i = 0; i < 3; i = i + 1) u_gen.gen_place_data[i] = level;
    u_gen.gen_place_boundary[1] = shift;
    u_gen.gen_place_mid[1]      = -shift;
    u_gen.gen_place_boundary[2] = -shift;
    u_gen.gen_place_cells       = 3;
  end else begin
    for (i = 0; i < 2; i = i + 1) u_gen.gen_place_data[i] = (code == CODE_BIPHM) ? 1 : 0;
    u_gen.gen_place_mid[0]      = shift;
    u_gen.gen_place_boundary[1] = -shift;
    u_gen.gen_place_mid[1]      = -shift;
    u_gen.gen_place_cells       = 2;
  end
  while (u_gen.gen_place_cells != 0 && !tb_finished) @(posedge clk);
endtask

// The timed monitor's and the generator's counts at the start of a set.
task automatic margin_marks(output integer checked, output integer wrong, output integer off,
                            output integer skips, output integer falls, output integer placed);
  checked = tm_checked;
  wrong   = tm_wrong;
  off     = tm_off;
  skips   = tm_skips;
  falls   = tb_lock_falls;
  placed  = u_gen.gen_placed;
endtask

task automatic run_bs_biphase_margin();
  integer code;
  integer step;
  integer set;
  integer placement;
  integer gap;
  integer failures;
  integer placed_before;
  integer checked_before;
  integer wrong_before;
  integer off_before;
  integer skips_before;
  integer losses_before;
  integer falls_before;
  integer sb_checked_before;
  integer sb_errors_before;
  integer sb_slips_before;
  integer sb_drops_before;
  integer placements;
  integer strobes;
  integer wrong;
  integer off;
  integer skips;
  integer losses;
  integer falls;
  integer sb_errors;
  integer sb_slips;
  integer sb_drops;
  integer lag;
  integer bad;
  real    offset;
  string  set_name;
  failures = 0;
  if (LONG_RUN == 0)
    $display(
        "INFO: Icarus places %0d patterns per code, offset and set, Verilator 1,500; the rest left out for time",
        MARGIN_PLACEMENTS
    );
  for (code = CODE_BIPHL; code <= CODE_BIPHS; code = code + 1) begin
    for (step = 0; step < 2; step = step + 1) begin
      offset = (step == 0) ? 0.01 : -0.01;
      tm_on  = 1'b0;
      case_begin(code, 32'h1000_0000, code, offset, 0.0, 0);
      // From before the lock rise: the timed monitor checks every strobe while stat_lock is 1.
      // The first set's figures take in the strobes from the lock rise to its first placement.
      tm_lag_bits   = (code == CODE_BIPHL) ? 1 : 2;
      tm_worst      = 0.0;
      tm_on         = 1'b1;
      tb_lock_falls = 0;
      losses_before = stat_lock_losses;
      margin_marks(checked_before, wrong_before, off_before, skips_before, falls_before,
                   placed_before);
      wait_lock(LOCK_LIMIT, "before the placements");
      run_bits(MARGIN_LOCKED_BITS);
      if (u_sb.sb_state != 4 || u_sb.sb_aligned == 0) begin
        $display("ERROR: %s at %0.0f %%: the output was not aligned after %0d bits of lock",
                 code_name(code), offset * 100.0, MARGIN_LOCKED_BITS);
        failures = failures + 1;
      end
      for (set = 0; set < MARGIN_SETS && !tb_finished; set = set + 1) begin
        if (set != 0) begin
          margin_marks(checked_before, wrong_before, off_before, skips_before, falls_before,
                       placed_before);
          losses_before = stat_lock_losses;
          tm_worst      = 0.0;
        end
        sb_checked_before = u_sb.sb_checked;
        sb_errors_before  = u_sb.sb_errors;
        sb_slips_before   = u_sb.sb_slips;
        sb_drops_before   = u_sb.sb_lock_drops;
        for (
            placement = 0; placement < MARGIN_PLACEMENTS && !tb_finished; placement = placement + 1
        ) begin
          gap = MARGIN_GAP_MIN + tb_below(MARGIN_GAP_SPAN);
          // Bi-phase-L: ones and zeros in turn.
          margin_place(code, set, placement % 2);
          // The next request is taken at the cell start gap bits after this pattern's first cell.
          while (exp_count < u_gen.gen_place_first + gap && !tb_finished) @(posedge clk);
        end
        // The last pattern's bits out and checked.
        run_bits(MARGIN_TAIL_BITS);
        @(posedge clk);
        placements = (u_gen.gen_placed - placed_before) / ((code == CODE_BIPHL) ? 3 : 2);
        strobes    = tm_checked - checked_before;
        wrong      = tm_wrong - wrong_before;
        off        = tm_off - off_before;
        skips      = tm_skips - skips_before;
        losses     = stat_lock_losses - losses_before;
        falls      = tb_lock_falls - falls_before;
        sb_errors  = u_sb.sb_errors - sb_errors_before;
        sb_slips   = u_sb.sb_slips - sb_slips_before;
        sb_drops   = u_sb.sb_lock_drops - sb_drops_before;
        lag        = exp_count - (u_sb.sb_rx_count + u_sb.sb_offset);
        if (set == 0) set_name = "first";
        else set_name = "mirror";
        bad        = (placements != MARGIN_PLACEMENTS || wrong != 0 || skips != 0 || losses != 0 ||
                      falls != 0 || !stat_lock || sb_errors != 0 || sb_slips != 0 ||
                      sb_drops != 0 || u_sb.sb_state != 4 || lag < 0 || lag > LAG_LIMIT) ? 1 : 0;
        $display(
            "PERF bs_biphase_margin code=%0d %s set=%s clocks_per_bit=%0.2f offset=%0.1f%% placements=%0d strobes_checked=%0d wrong_bits=%0d no_bit_due=%0d skips=%0d lock_losses=%0d lock_falls=%0d scoreboard_checked=%0d scoreboard_errors=%0d slips=%0d worst_strobe_distance=%0.1f_clocks freq_term=%0.4f%% failed=%0d",
            code, code_name(code), set_name, tb_bit_ps / CLK_PS, offset * 100.0, placements,
            strobes, wrong, off, skips, losses, falls, u_sb.sb_checked - sb_checked_before,
            sb_errors, sb_slips, tm_worst, freq_ratio(0) * 100.0, bad);
        tb_total_checked = tb_total_checked + u_sb.sb_checked - sb_checked_before;
        failures         = failures + bad;
      end
      tm_on = 1'b0;
    end
  end
  if (failures != 0) tb_fail("biphase_decision_next_to_displaced_edges");
endtask
