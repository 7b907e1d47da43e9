// bs_lock_tests.svh: bs_settled_lock, a test of tb_pcm_bit_sync included in its module body:
// acquisitions from a restart at the rated rates, offsets and jitter, with every out_strobe while
// stat_lock is 1 matched by its time to the generated bit due then, from the edge at which
// stat_lock rises. It reads nothing inside the design.

// ---------------------------------------------------------------- bs_settled_lock
// Targets ("Top-level ports", "Test plan"): the bits are meaningful while stat_lock is 1, no bit
// error and no slip with random edge jitter up to +-1/8 bit and the line within +-1 %, lock within
// 256 bit times of the first bit. Defaults (kp 3, ki 8, W = 32, lock count 26, unlock count 16,
// dropout 128). Six groups: Bi-phase-M and -S at inc 2^28 (16 clocks a bit) and RNRZ-L at 2^29 (8
// clocks a bit), each with the line exactly 1 % fast and, a smaller share, exactly 1 % slow; random
// data, uniform random jitter of +-1/8 bit on every edge. One acquisition: the line still, a
// restart, and the NCO then steps by inc alone (no transition, no frequency term), so its cell
// boundaries follow from the next out_strobe ("Outputs and timing": the strobe two edges after the
// wrap); then the acquisition's one-clock restart R, and the line's first cell starts 1/8 to 1 bit
// time after R, at a chosen phase against the NCO, so that even its earliest jittered edge comes
// after R. Lock is due within 256 bit times of that first cell's start; the strobes are then checked
// while 48 more bits are sent, and the line stops for the next acquisition.
//
// Choices, all inside the rated input, under which a lock declared while the loop still pulls in
// shows at the outputs. Such a loop has a frequency term that lags the line's offset d and holds the line by its
// proportional term, with a standing phase error d / (D Kp) ("Loop filter"); each choice makes
// that lag larger at the lock, or turns it into wrong bits after it.
// - Bi-phase start phase: the first boundary reaches the phase detector (three clocks after its
//   capture, "Line input") 1/16 to 1/4 bit after the NCO's boundary on the fast line, 1/16 to 1/4
//   bit before it on the slow one. These first errors reach up to the folded detector's quarter bit
//   and have the sign that drives the frequency term away from the line's offset, so the term lags
//   most when the proportional term has pulled the phase in. RNRZ-L starts at a random phase.
// - The line exactly at +-1 %, the rated limit: the largest standing error for a frequency term
//   that has not yet moved.
// - Every second acquisition of each group: from the cell after the lock on, every edge comes
//   exactly 1/8 bit early on the fast line (late on the slow one) and without further jitter, the
//   rated jitter's extreme drawn for every edge (the cell in progress at the lock ends without
//   jitter). A settled loop reads them within the step and a
//   clock of rounding, 3/16 bit at 16 clocks a bit, and follows them inside the fold's quarter bit;
//   a loop that still lags by its standing error is pushed past the quarter bit, reads the
//   transitions against the other half and slips half a bit, or decides cells wrong.
//   The record of bit starts that the timed checks read is kept on the later of the two grids (the
//   nominal one for early edges, the displaced one for late ones): a loop that follows the
//   displaced edges brings its strobes earlier against their due times, never later, so the checks'
//   windows keep their margin on the late side, where strobes lie ("Outputs and timing": up to 2
//   clocks and the loop's phase error late).
//
// Checks, over every acquisition before the test's verdict: every strobe while stat_lock is 1,
// from the lock's first on, matched by its time alone to the generated bit due then, by the bench's
// timed monitor. Bi-phase: its window of 1/4 bit, half the distance to a decode half a bit off.
// RNRZ-L: the window widened to 1/2 bit: the NRZ codes have no half-bit decode, a slip is a whole
// bit and shows as a repeated or skipped bit, and at 8 clocks a bit a strobe in lock can lie more
// than 1/4 bit from its due time. Counted: wrong bits (a wrong value, or no bit due), bits
// repeated or skipped between two strobes in lock, acquisitions with either, locks later than 256
// bit times. Losses of lock after a lock are counted and printed; they fail nothing (a loss is no
// wrong bit). Icarus runs a twentieth of each group.
localparam integer SL_GROUPS = 6;
localparam integer SL_CHECK_BITS = 48;
localparam integer SL_PRINT_LIMIT = 12;
// The edge displacement from the lock on, in bits: the rated jitter's extreme.
localparam real SL_DISPLACEMENT = 0.125;
// Acquisitions per group in Verilator: Bi-phase-M, -S at +1 %, at -1 %, RNRZ-L at +1 %, -1 %.
localparam integer SL_ROUNDS_FAST = 10000;
localparam integer SL_ROUNDS_SLOW = 3000;
localparam integer SL_ROUNDS_RNRZ_FAST = 4000;
localparam integer SL_ROUNDS_RNRZ_SLOW = 1000;
localparam integer SL_ICARUS_SHARE = 20;
// Cycle watchdog: over twice the Verilator run (about 1,800 clocks per Bi-phase acquisition and
// 1,500 per RNRZ-L one).
localparam integer SETTLED_LOCK_CYCLES = 120000000;

// While set, bit starts recorded from sl_record_from on are moved by sl_record_ps: the timed checks
// read the line's nominal grid while its edges come displaced early.
integer sl_record_from;
real    sl_record_ps;
// The lock time sl_acquire waits for and counts as in time, in bit times: the target's 256 unless
// a test at settings outside the defaults (where the target is not stated) sets another.
integer sl_lock_limit;

initial begin : settled_lock_init
  sl_record_from = -1;
  sl_record_ps   = 0.0;
  sl_lock_limit  = LOCK_LIMIT;
end

// The generator records a cell as it begins it, a fraction of a bit before its start; every such
// record is moved here within a clock, two bit times before a strobe can read it.
always @(posedge clk) begin : settled_record_grid
  while (sl_record_from >= 0 && sl_record_from < exp_count) begin
    u_gen.gen_start_ps[sl_record_from%GEN_RING] = u_gen.gen_start_ps[sl_record_from%GEN_RING] +
        sl_record_ps;
    sl_record_from = sl_record_from + 1;
  end
end

function integer sl_group_code(input integer group);
  case (group % 3)
    0:       sl_group_code = CODE_BIPHM;
    1:       sl_group_code = CODE_BIPHS;
    default: sl_group_code = CODE_RNRZL;
  endcase
endfunction

// Groups 0 to 2 with the line 1 % fast, 3 to 5 1 % slow.
function real sl_group_offset(input integer group);
  sl_group_offset = (group < 3) ? 0.01 : -0.01;
endfunction

// Acquisitions of a group in the Verilator run; Icarus runs a share of them.
function integer sl_group_rounds(input integer group);
  if (group % 3 == 2) sl_group_rounds = (group < 3) ? SL_ROUNDS_RNRZ_FAST : SL_ROUNDS_RNRZ_SLOW;
  else sl_group_rounds = (group < 3) ? SL_ROUNDS_FAST : SL_ROUNDS_SLOW;
endfunction

// NCO phase in bits at time t_ps, for an NCO that steps by 2^32 / cell_clocks alone and wrapped
// at the edge at wrap_ps; its residual at the wrap, below one step, is taken as half a step.
function real sl_phase_at(input real t_ps, input real wrap_ps, input real cell_clocks);
  real turns;
  turns       = (t_ps - wrap_ps) / (cell_clocks * CLK_PS) + 0.5 / cell_clocks;
  sl_phase_at = turns - $floor(turns);
endfunction

// The phase, in bits, at which the phase detector reads the first boundary: Bi-phase within 1/16
// to 1/4 bit after (fast line) or before (slow line) the NCO's boundary, RNRZ-L anywhere.
function real sl_start_phase(input integer code, input real offset);
  if (code == CODE_RNRZL) sl_start_phase = tb_uniform(0);
  else if (offset > 0.0) sl_start_phase = 0.0625 + 0.1875 * tb_uniform(0);
  else sl_start_phase = 0.75 + 0.1875 * tb_uniform(0);
endfunction

// One acquisition of the group's code and offset; displaced: the edges displaced from the lock on.
task automatic sl_acquire(input integer code, input real offset, input reg displaced,
                          output real lock_bits, output reg late, output integer losses,
                          output real freq_at_lock, output real start_phase);
  real    cell_clocks;
  real    wrap_ps;
  real    base_ps;
  real    start_ps;
  real    restart_ps;
  real    deadline_ps;
  real    offset_bits;
  integer edges;
  integer losses_at_lock;
  tm_on = 1'b0;
  line_stop();
  sl_record_from = -1;
  cell_clocks    = TWO32 / $itor(tb_inc);
  line_set(code, offset, 0.125, 0);
  // The line still: a restart clears the frequency term, and the wrap of the next strobe, at least
  // four edges after it, lies on the grid of steps of inc alone.
  @(negedge clk);
  tt_pulse_restart();
  edges = 0;
  while (!(out_strobe && edges >= 6) && !tb_finished) begin
    @(negedge clk);
    edges = edges + 1;
  end
  // At this negedge the strobe shows the edge before it, two edges after the wrap.
  wrap_ps     = $realtime - 2.5 * CLK_PS;
  // The first cell starts where the detector reads its boundary (about 3.5 clocks after the
  // change, capture included) at the chosen phase, 1/8 to 1 bit time after the restart's edge.
  start_phase = sl_start_phase(code, offset);
  base_ps     = $realtime + 2.0 * cell_clocks * CLK_PS;
  offset_bits = start_phase - sl_phase_at(base_ps + 3.5 * CLK_PS, wrap_ps, cell_clocks);
  if (offset_bits < 0.0) offset_bits = offset_bits + 1.0;
  start_ps = base_ps + offset_bits * cell_clocks * CLK_PS;
  restart_ps = start_ps - tb_bit_ps / 8.0 - CLK_PS / 2.0 -
      tb_uniform(0) * (tb_bit_ps - tb_bit_ps / 8.0 - 2.0 * CLK_PS);
  // The restart's edge: the last edge at or before that time (edges at CLK/2 + k CLK).
  restart_ps = CLK_PS / 2.0 + $floor((restart_ps - CLK_PS / 2.0) / CLK_PS) * CLK_PS;
  while ($realtime < restart_ps - CLK_PS && !tb_finished) @(negedge clk);
  u_gen.gen_next_ps = start_ps;
  u_gen.gen_on      = 1'b1;
  tt_pulse_restart();
  tm_on       = 1'b1;
  tb_first_ps = start_ps;
  deadline_ps = tb_first_ps + $itor(sl_lock_limit + 1) * tb_bit_ps;
  while (!stat_lock && $realtime < deadline_ps && !tb_finished) @(posedge clk);
  lock_bits    = ($realtime - tb_first_ps) / tb_bit_ps;
  freq_at_lock = freq_ratio(0);
  late         = !stat_lock || lock_bits > $itor(sl_lock_limit);
  losses       = 0;
  if (!late) begin
    losses_at_lock = stat_lock_losses;
    if (displaced) begin
      // From the next cell on; the cell in progress sends its remaining edge without jitter.
      u_gen.gen_jitter = 0.0;
      if (offset > 0.0) begin
        u_gen.gen_next_ps = u_gen.gen_next_ps - SL_DISPLACEMENT * tb_bit_ps;
        sl_record_ps      = SL_DISPLACEMENT * tb_bit_ps;
        sl_record_from    = exp_count;
      end else begin
        u_gen.gen_next_ps = u_gen.gen_next_ps + SL_DISPLACEMENT * tb_bit_ps;
      end
    end
    run_bits(SL_CHECK_BITS);
    losses = stat_lock_losses - losses_at_lock;
  end
endtask

task automatic run_bs_settled_lock();
  integer group;
  integer code;
  integer round;
  integer rounds;
  integer full;
  real    window;
  real    percent;
  integer acquisitions   [0:SL_GROUPS-1];
  integer displaced_count[0:SL_GROUPS-1];
  integer wrong_bits     [0:SL_GROUPS-1];
  integer off_bits       [0:SL_GROUPS-1];
  integer skipped_bits   [0:SL_GROUPS-1];
  integer bad_plain      [0:SL_GROUPS-1];
  integer bad_displaced  [0:SL_GROUPS-1];
  integer late_locks     [0:SL_GROUPS-1];
  integer lock_losses    [0:SL_GROUPS-1];
  integer strobes        [0:SL_GROUPS-1];
  integer locks          [0:SL_GROUPS-1];
  real    lock_worst     [0:SL_GROUPS-1];
  real    lock_total     [0:SL_GROUPS-1];
  real    distance_worst [0:SL_GROUPS-1];
  real    offset;
  real    lock_bits;
  real    freq_at_lock;
  real    start_phase;
  reg     displaced;
  reg     late;
  integer losses;
  integer wrong_before;
  integer off_before;
  integer skips_before;
  integer checked_before;
  integer wrong;
  integer skips;
  integer failures;
  integer printed;
  failures = 0;
  printed  = 0;
  for (group = 0; group < SL_GROUPS && !tb_finished; group = group + 1) begin
    code   = sl_group_code(group);
    offset = sl_group_offset(group);
    full   = sl_group_rounds(group);
    rounds = (LONG_RUN != 0) ? full : full / SL_ICARUS_SHARE;
    if (LONG_RUN == 0)
      $display(
          "INFO: %s at %0.1f %%: Icarus runs %0d of %0d acquisitions, the rest left out for time",
          code_name(
              code
          ),
          offset * 100.0,
          rounds,
          full
      );
    tm_on = 1'b0;
    tt_reset_idle(code, inc_of_clocks(fastest_clocks(code)), KP_DEFAULT);
    repeat (4) @(negedge clk);
    // The RNRZ-L bit is due one bit time after its cell's start, the Bi-phase bit two.
    tm_lag_bits            = (code == CODE_RNRZL) ? 1 : 2;
    tm_window_bits         = (code == CODE_RNRZL) ? 0.5 : 0.25;
    acquisitions[group]    = 0;
    displaced_count[group] = 0;
    wrong_bits[group]      = 0;
    off_bits[group]        = 0;
    skipped_bits[group]    = 0;
    bad_plain[group]       = 0;
    bad_displaced[group]   = 0;
    late_locks[group]      = 0;
    lock_losses[group]     = 0;
    strobes[group]         = 0;
    locks[group]           = 0;
    lock_worst[group]      = 0.0;
    lock_total[group]      = 0.0;
    tm_worst               = 0.0;
    for (round = 0; round < rounds && !tb_finished; round = round + 1) begin
      displaced      = round % 2;
      wrong_before   = tm_wrong;
      off_before     = tm_off;
      skips_before   = tm_skips;
      checked_before = tm_checked;
      sl_acquire(code, offset, displaced, lock_bits, late, losses, freq_at_lock, start_phase);
      tm_on                  = 1'b0;
      wrong                  = tm_wrong - wrong_before;
      skips                  = tm_skips - skips_before;
      acquisitions[group]    = acquisitions[group] + 1;
      displaced_count[group] = displaced_count[group] + displaced;
      wrong_bits[group]      = wrong_bits[group] + wrong;
      off_bits[group]        = off_bits[group] + tm_off - off_before;
      skipped_bits[group]    = skipped_bits[group] + skips;
      strobes[group]         = strobes[group] + tm_checked - checked_before;
      lock_losses[group]     = lock_losses[group] + losses;
      if (late) begin
        late_locks[group] = late_locks[group] + 1;
      end else begin
        locks[group]      = locks[group] + 1;
        lock_total[group] = lock_total[group] + lock_bits;
        if (lock_bits > lock_worst[group]) lock_worst[group] = lock_bits;
        if (lock_bits > tb_worst_lock) tb_worst_lock = lock_bits;
      end
      if (wrong != 0 || skips != 0) begin
        if (displaced) bad_displaced[group] = bad_displaced[group] + 1;
        else bad_plain[group] = bad_plain[group] + 1;
      end
      if ((wrong != 0 || skips != 0 || late) && printed < SL_PRINT_LIMIT) begin
        printed = printed + 1;
        $display(
            "INFO: %s at %0.1f %%, acquisition %0d (%s): start phase %0.3f bit, lock at %0.1f bit times (%s), frequency term at lock %0.3f %%, %0d wrong and %0d repeated or skipped bits in lock, %0d losses",
            code_name(code), offset * 100.0, round,
            displaced ? "edges displaced from the lock" : "jitter throughout", start_phase,
            lock_bits, late ? "late" : "in time", freq_at_lock * 100.0, wrong, skips, losses);
      end
    end
    distance_worst[group] = tm_worst;
    window                = fastest_clocks(code) * tm_window_bits;
    // Back to the bench's 1/4 bit, so that nothing after the group reads with the wider window.
    tm_window_bits        = 0.25;
    $display(
        "PERF bs_settled_lock code=%0d %s clocks_per_bit=%0.0f offset=%0.1f%% jitter=0.125 acquisitions=%0d displaced=%0d strobes_checked_in_lock=%0d wrong_in_lock=%0d no_bit_due=%0d repeated_or_skipped=%0d acquisitions_with_any=%0d (jitter %0d, displaced %0d) late_locks=%0d worst_lock_bits=%0.1f mean_lock_bits=%0.1f (limit %0d) losses_after_lock=%0d worst_strobe_distance=%0.2f_clocks (limit %0.1f)",
        code, code_name(code), fastest_clocks(code), offset * 100.0, acquisitions[group],
        displaced_count[group], strobes[group], wrong_bits[group], off_bits[group],
        skipped_bits[group], bad_plain[group] + bad_displaced[group], bad_plain[group],
        bad_displaced[group], late_locks[group], lock_worst[group],
        (locks[group] > 0) ? lock_total[group] / $itor(locks[group]) : 0.0, LOCK_LIMIT,
        lock_losses[group], distance_worst[group], window);
    failures         = failures + wrong_bits[group] + skipped_bits[group] + late_locks[group];
    tb_total_checked = tb_total_checked + strobes[group];
  end
  sl_record_from = -1;
  if (failures != 0) tb_fail("wrong_bits_in_lock");
endtask
