// bs_window_tests.svh: bs_wide_window, a test of tb_pcm_bit_sync included in its module body:
// acquisitions from a restart at lock windows of 64 and 128 transitions, with every out_strobe
// while stat_lock is 1 matched by its time to the generated bit due then. It reads nothing inside
// the design; the acquisition is bs_settled_lock's (sl_acquire).

// ---------------------------------------------------------------- bs_wide_window
// At W = 64 and 128 the pull-in span (32 transitions, "Lock detection") ends inside the first
// window, so the first window may give lock: beside the in-phase count, only the window's mean
// limit holds back a lock declared while the loop still pulls in, over a window that holds the
// pull-in transient. Settings: cfg_lock_window 2 and 3 (W = 64, 128), the lock and unlock counts at
// the defaults' ratio to W (26/32 and 16/32: 52 and 32 at W = 64, 104 and 64 at W = 128), every
// other field at the defaults (kp 3, ki 8, dropout 128). Ten groups per window: Bi-phase-M, -S and
// -L at inc 2^28 (16 clocks a bit), NRZ-L and RNRZ-L at 2^29 (8 clocks a bit), each with the line
// exactly 1 % fast and 1 % slow; random data, uniform random jitter of +-1/8 bit on every edge.
// Each acquisition is sl_acquire's: a restart on a still line, the first cell 1/8 to 1 bit time
// after the acquisition's restart, Bi-phase and NRZ-L started 1/16 to 1/4 bit from the NCO's
// boundary on the side that drives the frequency term away from the line's offset (RNRZ-L at a
// random phase), and in every second acquisition every edge from the lock on 1/8 bit early on the
// fast line (late on the slow one) without further jitter.
//
// Lock time: the 256-bit target is stated at the defaults (W = 32) only, where 256 bit times are
// four windows of random NRZ data (twelve of Bi-phase). A window of W transitions lasts W/32 times
// as long, so this test waits for the same number of windows, 8 W bit times (512 at W = 64, 1024 at
// W = 128), and fails only an acquisition that does not lock within it. Lock times are printed
// (worst, mean, and the locks later than 256 bit times, which fail nothing here).
//
// Checks, over every acquisition before the test's verdict: every strobe while stat_lock is 1,
// from the lock's first on until the line stops for the next acquisition, matched by its time alone
// to the generated bit due then, by the bench's timed monitor: sl_acquire's 48 bits after the lock
// and WW_EXTRA_BITS more, 128 in all, four settling time constants of the NRZ loop at the defaults
// (1/(zeta wn) = 32 bits, "Loop filter") and eleven of Bi-phase's, for a loop declared locked while
// it still pulls in to slip or decide wrong. Windows as in bs_settled_lock: 1/4 bit for Bi-phase,
// 1/2 bit for the NRZ codes (no half-bit decode; a slip is a whole bit). Counted and failed: wrong
// bits (a wrong value, or no bit due), bits repeated or skipped between two strobes in lock, and
// acquisitions with no lock within the limit. Printed, failing nothing: losses of lock after a
// lock, and the line's offset less the frequency term at the lock (the residual). Icarus runs a
// share of each group.
localparam integer WW_GROUPS = 20;
localparam integer WW_EXTRA_BITS = 80;
localparam integer WW_PRINT_LIMIT = 12;
// Acquisitions per group in Verilator; Icarus runs one in WW_ICARUS_SHARE of them.
localparam integer WW_ROUNDS = 200;
localparam integer WW_ICARUS_SHARE = 20;
// Cycle watchdog: three times the Verilator run (13.3 million clocks for its 4,000 acquisitions,
// about 3,300 a piece).
localparam integer WIDE_WINDOW_CYCLES = 40000000;

function integer ww_group_code(input integer group);
  case (group % 5)
    0:       ww_group_code = CODE_BIPHM;
    1:       ww_group_code = CODE_BIPHS;
    2:       ww_group_code = CODE_BIPHL;
    3:       ww_group_code = CODE_NRZL;
    default: ww_group_code = CODE_RNRZL;
  endcase
endfunction

// Groups 0 to 9 at W = 64, 10 to 19 at W = 128; in each, five codes at +1 %, then at -1 %.
function integer ww_group_window(input integer group);
  ww_group_window = (group < 10) ? 2 : 3;
endfunction

function real ww_group_offset(input integer group);
  ww_group_offset = ((group / 5) % 2 == 0) ? 0.01 : -0.01;
endfunction

task automatic run_bs_wide_window();
  integer group;
  integer code;
  integer window;
  integer round;
  integer rounds;
  real    offset;
  real    lock_bits;
  real    freq_at_lock;
  real    start_phase;
  real    residual;
  reg     displaced;
  reg     late;
  integer losses;
  integer losses_before;
  integer wrong_before;
  integer off_before;
  integer skips_before;
  integer checked_before;
  integer wrong;
  integer skips;
  integer acquisitions;
  integer displaced_count;
  integer wrong_bits;
  integer off_bits;
  integer skipped_bits;
  integer bad_plain;
  integer bad_displaced;
  integer unlocked;
  integer beyond_target;
  integer lock_losses;
  integer strobes;
  integer locks;
  real    lock_worst;
  real    lock_total;
  real    residual_worst;
  real    residual_total;
  integer failures;
  integer no_locks;
  integer printed;
  string  edges;
  string  verdict;
  failures = 0;
  no_locks = 0;
  printed  = 0;
  for (group = 0; group < WW_GROUPS && !tb_finished; group = group + 1) begin
    code   = ww_group_code(group);
    window = 16 << ww_group_window(group);
    offset = ww_group_offset(group);
    rounds = (LONG_RUN != 0) ? WW_ROUNDS : WW_ROUNDS / WW_ICARUS_SHARE;
    if (LONG_RUN == 0)
      $display(
          "INFO: %s at W = %0d, %0.1f %%: Icarus runs %0d of %0d acquisitions, the rest left out for time",
          code_name(
              code
          ),
          window,
          offset * 100.0,
          rounds,
          WW_ROUNDS
      );
    tm_on = 1'b0;
    tt_reset_idle(code, inc_of_clocks(fastest_clocks(code)), KP_DEFAULT);
    // The defaults' ratio of the lock and unlock counts to W (26 and 16 of 32).
    cfg_lock_window  = ww_group_window(group);
    cfg_lock_count   = window * 26 / 32;
    cfg_unlock_count = window / 2;
    sl_lock_limit    = 8 * window;
    repeat (4) @(negedge clk);
    // Bi-phase-M and -S give bit n at the end of cell n+1 ("Decoding"), every other code at its own.
    tm_lag_bits     = (code == CODE_BIPHM || code == CODE_BIPHS) ? 2 : 1;
    tm_window_bits  = (is_biphase(code) != 0) ? 0.25 : 0.5;
    tm_worst        = 0.0;
    acquisitions    = 0;
    displaced_count = 0;
    wrong_bits      = 0;
    off_bits        = 0;
    skipped_bits    = 0;
    bad_plain       = 0;
    bad_displaced   = 0;
    unlocked        = 0;
    beyond_target   = 0;
    lock_losses     = 0;
    strobes         = 0;
    locks           = 0;
    lock_worst      = 0.0;
    lock_total      = 0.0;
    residual_worst  = 0.0;
    residual_total  = 0.0;
    for (round = 0; round < rounds && !tb_finished; round = round + 1) begin
      displaced      = round % 2;
      wrong_before   = tm_wrong;
      off_before     = tm_off;
      skips_before   = tm_skips;
      checked_before = tm_checked;
      sl_acquire(code, offset, displaced, lock_bits, late, losses, freq_at_lock, start_phase);
      if (!late) begin
        // The timed monitor still on: more bits in lock, the edges as sl_acquire left them.
        losses_before = stat_lock_losses;
        run_bits(WW_EXTRA_BITS);
        losses = losses + stat_lock_losses - losses_before;
      end
      tm_on           = 1'b0;
      wrong           = tm_wrong - wrong_before;
      skips           = tm_skips - skips_before;
      acquisitions    = acquisitions + 1;
      displaced_count = displaced_count + displaced;
      wrong_bits      = wrong_bits + wrong;
      off_bits        = off_bits + tm_off - off_before;
      skipped_bits    = skipped_bits + skips;
      strobes         = strobes + tm_checked - checked_before;
      lock_losses     = lock_losses + losses;
      // The line's offset less the frequency term at the lock, positive while the term lags.
      residual        = (offset > 0.0) ? offset - freq_at_lock : freq_at_lock - offset;
      if (late) begin
        unlocked = unlocked + 1;
      end else begin
        locks          = locks + 1;
        lock_total     = lock_total + lock_bits;
        residual_total = residual_total + residual;
        if (lock_bits > lock_worst) lock_worst = lock_bits;
        if (lock_bits > $itor(LOCK_LIMIT)) beyond_target = beyond_target + 1;
        if (lock_bits > tb_worst_lock) tb_worst_lock = lock_bits;
        if (residual > residual_worst) residual_worst = residual;
      end
      if (wrong != 0 || skips != 0) begin
        if (displaced) bad_displaced = bad_displaced + 1;
        else bad_plain = bad_plain + 1;
      end
      if ((wrong != 0 || skips != 0 || late) && printed < WW_PRINT_LIMIT) begin
        printed = printed + 1;
        // String variables, not a conditional on literals, which pads the shorter one.
        if (displaced) edges = "edges displaced from the lock";
        else edges = "jitter throughout";
        if (late) verdict = "no lock within the limit";
        else verdict = "in time";
        $display(
            "INFO: %s at W = %0d, %0.1f %%, acquisition %0d (%s): start phase %0.3f bit, lock at %0.1f bit times (%s), frequency term at lock %0.3f %%, %0d wrong and %0d repeated or skipped bits in lock, %0d losses",
            code_name(code), window, offset * 100.0, round, edges, start_phase, lock_bits, verdict,
            freq_at_lock * 100.0, wrong, skips, losses);
      end
    end
    $display(
        "PERF bs_wide_window code=%0d %s window=%0d lock_count=%0d unlock_count=%0d clocks_per_bit=%0.0f offset=%0.1f%% jitter=0.125 acquisitions=%0d displaced=%0d strobes_checked_in_lock=%0d wrong_in_lock=%0d no_bit_due=%0d repeated_or_skipped=%0d acquisitions_with_any=%0d (jitter %0d, displaced %0d) no_lock_within_limit=%0d worst_lock_bits=%0.1f mean_lock_bits=%0.1f (limit %0d) locks_beyond_%0d=%0d losses_after_lock=%0d residual_at_lock_worst=%0.3f%% mean=%0.3f%% worst_strobe_distance=%0.2f_clocks (limit %0.1f)",
        code, code_name(code), window, cfg_lock_count, cfg_unlock_count, fastest_clocks(code),
        offset * 100.0, acquisitions, displaced_count, strobes, wrong_bits, off_bits, skipped_bits,
        bad_plain + bad_displaced, bad_plain, bad_displaced, unlocked, lock_worst,
        (locks > 0) ? lock_total / $itor(locks) : 0.0, sl_lock_limit, LOCK_LIMIT, beyond_target,
        lock_losses, residual_worst * 100.0, (locks > 0) ? residual_total / $itor(locks)
        * 100.0 : 0.0, tm_worst, fastest_clocks(code) * tm_window_bits);
    // Back to the bench's 1/4 bit, so that nothing after the group reads with the wider window.
    tm_window_bits   = 0.25;
    failures         = failures + wrong_bits + skipped_bits;
    no_locks         = no_locks + unlocked;
    tb_total_checked = tb_total_checked + strobes;
  end
  sl_record_from = -1;
  sl_lock_limit  = LOCK_LIMIT;
  if (failures != 0) tb_fail("wrong_bits_in_lock");
  if (no_locks != 0) tb_fail("no_lock_within_limit");
endtask
