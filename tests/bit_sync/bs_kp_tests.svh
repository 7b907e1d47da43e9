// bs_kp_tests.svh: bs_kp_steps, a test of tb_pcm_bit_sync included in its module body: acquisitions
// from a restart at kp 2, 4 and 5, the recommended gains beside the defaults' kp 3, every
// out_strobe while stat_lock is 1 matched by its time to the generated bit due then. It reads
// nothing inside the design.

// ---------------------------------------------------------------- bs_kp_steps
// "Lock detection": the mean limit L (16 W for the NRZ codes and RNRZ-L, 8 W for Bi-phase) bounds
// the standing error a lock admits at every kp up to 5, and from kp 4, where the 32-transition
// pull-in span is less than two of the loop's time constants, lock also needs the window before
// the judged one to qualify. kp 3 is bs_settled_lock's; this test takes kp 4 and 5, where the
// loop is slower than the span, and kp 2, a loop of twice the gain. ki is 2 kp + 2 at each (6, 10,
// 12): the recommended range is 2 kp + 1 to 2 kp + 4 ("Configuration"), and 2 kp + 2 is the
// defaults' relation (kp 3, ki 8), which keeps zeta = sqrt(D) x 2^(ki/2 - kp - 1) over the
// factor-two spread of Ki where the defaults have it (0.71 to 0.50 for random NRZ data, "Loop
// filter").
// The other settings are the defaults (W = 32, lock count 26, unlock count 16, dropout 128).
//
// Groups, per kp: NRZ-L and RNRZ-L at inc 2^29 (8 clocks a bit), Bi-phase-L, -M and -S at inc 2^28
// (16 clocks a bit), each with the line exactly 1 % fast and 1 % slow and, in fewer acquisitions,
// on the programmed rate, where a pull-in window can qualify (so that from kp 4 the first window
// past the span can give lock); random data, uniform random
// jitter of +-1/8 bit on every edge. Each acquisition is sl_acquire's (bs_lock_tests.svh): the line
// still, a one-clock restart, the line's first cell 1/8 to 1 bit time after it at a chosen phase
// against the NCO (every code but RNRZ-L 1/16 to 1/4 bit on the side that drives the frequency term
// away from the line's offset, RNRZ-L a random phase), and in every second acquisition every edge
// from the lock on 1/8 bit early (fast line) or late (slow line) without further jitter; then 48
// bits after the lock with the strobes checked. The configuration is set on the ports before each
// group's acquisitions; sl_acquire's restart samples it.
//
// Checks, over every acquisition before the test's verdict: every strobe while stat_lock is 1, from
// the lock's first on, matched by its time alone to the generated bit due then (the bench's timed
// monitor; a window of 1/4 bit for Bi-phase, half the distance to a decode half a bit off, and 1/2
// bit for NRZ-L and RNRZ-L, as in bs_settled_lock). Failing: wrong bits (a wrong value, or no bit
// due), bits repeated or skipped between two strobes in lock, and an acquisition that does not lock
// within KP_LOCK_LIMIT bit times of its first cell. The 256-bit lock target is stated at the
// defaults only, so lock times are measured (worst and mean per group) and locks later than 256
// bit times are counted on a line of their own, which fails nothing. Losses of lock after a lock
// are counted and printed; they fail nothing (a loss is no wrong bit). Icarus runs a share of each
// group and prints what it leaves out.
localparam integer KP_STEPS = 3;
localparam integer KP_CODES = 5;
// Offsets per code: +1 %, -1 % and, in fewer acquisitions, the programmed rate.
localparam integer KP_OFFSETS = 3;
localparam integer KP_GROUPS = KP_STEPS * KP_CODES * KP_OFFSETS;
// Lock time that sl_acquire waits for and counts as in time, in bit times: four times the target
// at the defaults, so that a late lock at these gains is still found and checked.
localparam integer KP_LOCK_LIMIT = 1024;
// Acquisitions with a failure printed in full, per group.
localparam integer KP_PRINT_LIMIT = 8;
// Acquisitions per group in Verilator; Icarus runs one in KP_ICARUS_SHARE of them.
localparam integer KP_ROUNDS = 150;
localparam integer KP_ROUNDS_ON_RATE = 30;
localparam integer KP_ICARUS_SHARE = 12;
// Cycle watchdog: over twice the Verilator run (about 16 million clocks at seed 71: kp 5 locks take
// about 400 bit times, up to 13,000 clocks an acquisition).
localparam integer KP_STEPS_CYCLES = 40000000;

// The loop gain of a group: kp 2, 4, 5 (and kp 3 is bs_settled_lock's).
function integer ks_group_kp(input integer group);
  case (group / (KP_CODES * KP_OFFSETS))
    0:       ks_group_kp = 2;
    1:       ks_group_kp = 4;
    default: ks_group_kp = 5;
  endcase
endfunction

// The integral shift for a kp: 2 kp + 2, inside the recommended 2 kp + 1 to 2 kp + 4.
function integer ks_ki_of(input integer kp);
  ks_ki_of = 2 * kp + 2;
endfunction

function integer ks_group_code(input integer group);
  case ((group % (KP_CODES * KP_OFFSETS)) / KP_OFFSETS)
    0:       ks_group_code = CODE_NRZL;
    1:       ks_group_code = CODE_RNRZL;
    2:       ks_group_code = CODE_BIPHL;
    3:       ks_group_code = CODE_BIPHM;
    default: ks_group_code = CODE_BIPHS;
  endcase
endfunction

// Per code: the line 1 % fast, 1 % slow, then on the programmed rate.
function real ks_group_offset(input integer group);
  case (group % KP_OFFSETS)
    0:       ks_group_offset = 0.01;
    1:       ks_group_offset = -0.01;
    default: ks_group_offset = 0.0;
  endcase
endfunction

function integer ks_group_rounds(input integer group);
  ks_group_rounds = (group % KP_OFFSETS == 2) ? KP_ROUNDS_ON_RATE : KP_ROUNDS;
endfunction

task automatic run_bs_kp_steps();
  integer group;
  integer code;
  integer kp;
  integer ki;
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
  integer no_locks;
  integer after_target;
  integer lock_losses;
  integer strobes;
  integer locks;
  real    lock_worst;
  real    lock_total;
  real    residual_worst;
  integer failures;
  integer printed;
  integer all_after_target;
  integer all_locks;
  string  mode_text;
  string  lock_text;
  failures         = 0;
  all_after_target = 0;
  all_locks        = 0;
  sl_lock_limit    = KP_LOCK_LIMIT;
  for (group = 0; group < KP_GROUPS && !tb_finished; group = group + 1) begin
    kp     = ks_group_kp(group);
    ki     = ks_ki_of(kp);
    code   = ks_group_code(group);
    offset = ks_group_offset(group);
    rounds = (LONG_RUN != 0) ? ks_group_rounds(group) : ks_group_rounds(group) / KP_ICARUS_SHARE;
    if (LONG_RUN == 0)
      $display(
          "INFO: kp %0d, %s at %0.1f %%: Icarus runs %0d of %0d acquisitions, the rest left out for time",
          kp,
          code_name(
              code
          ),
          offset * 100.0,
          rounds,
          ks_group_rounds(
              group
          )
      );
    tm_on = 1'b0;
    tt_reset_idle(code, inc_of_clocks(fastest_clocks(code)), kp[3:0]);
    cfg_ki_shift = ki[3:0];
    repeat (4) @(negedge clk);
    // Bi-phase-M and -S give their bit two bit times after its cell's start, the others one.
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
    no_locks        = 0;
    after_target    = 0;
    lock_losses     = 0;
    strobes         = 0;
    locks           = 0;
    lock_worst      = 0.0;
    lock_total      = 0.0;
    residual_worst  = 0.0;
    printed         = 0;
    for (round = 0; round < rounds && !tb_finished; round = round + 1) begin
      displaced      = round % 2;
      wrong_before   = tm_wrong;
      off_before     = tm_off;
      skips_before   = tm_skips;
      checked_before = tm_checked;
      sl_acquire(code, offset, displaced, lock_bits, late, losses, freq_at_lock, start_phase);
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
      if (late) begin
        no_locks = no_locks + 1;
      end else begin
        locks      = locks + 1;
        lock_total = lock_total + lock_bits;
        if (lock_bits > lock_worst) lock_worst = lock_bits;
        if (lock_bits > tb_worst_lock) tb_worst_lock = lock_bits;
        if (lock_bits > $itor(LOCK_LIMIT)) after_target = after_target + 1;
        // The frequency term's distance from the line's offset when lock was declared.
        residual = offset - freq_at_lock;
        if (residual < 0.0) residual = -residual;
        if (residual > residual_worst) residual_worst = residual;
      end
      if (wrong != 0 || skips != 0) begin
        if (displaced) bad_displaced = bad_displaced + 1;
        else bad_plain = bad_plain + 1;
      end
      if ((wrong != 0 || skips != 0 || late) && printed < KP_PRINT_LIMIT) begin
        printed = printed + 1;
        if (displaced) mode_text = "edges displaced from the lock";
        else mode_text = "jitter throughout";
        if (late) lock_text = "no lock within the limit";
        else lock_text = "in time";
        $display(
            "INFO: kp %0d, ki %0d, %s at %0.1f %%, seed %0d, acquisition %0d (%s): start phase %0.3f bit, lock at %0.1f bit times (%s), frequency term at lock %0.3f %%, %0d wrong and %0d repeated or skipped bits in lock, %0d losses",
            kp, ki, code_name(code), offset * 100.0, tb_seed, round, mode_text, start_phase,
            lock_bits, lock_text, freq_at_lock * 100.0, wrong, skips, losses);
      end
    end
    $display(
        "PERF bs_kp_steps kp=%0d ki=%0d code=%0d %s clocks_per_bit=%0.0f offset=%0.1f%% jitter=0.125 acquisitions=%0d displaced=%0d strobes_checked_in_lock=%0d wrong_in_lock=%0d no_bit_due=%0d repeated_or_skipped=%0d acquisitions_with_any=%0d (jitter %0d, displaced %0d) no_lock=%0d worst_lock_bits=%0.1f mean_lock_bits=%0.1f (limit %0d) worst_freq_residual_at_lock=%0.3f%% losses_after_lock=%0d worst_strobe_distance=%0.2f_clocks (limit %0.2f)",
        kp, ki, code, code_name(code), fastest_clocks(code), offset * 100.0, acquisitions,
        displaced_count, strobes, wrong_bits, off_bits, skipped_bits, bad_plain + bad_displaced,
        bad_plain, bad_displaced, no_locks, lock_worst, (locks > 0) ? lock_total / $itor(locks)
        : 0.0, KP_LOCK_LIMIT, residual_worst * 100.0, lock_losses, tm_worst,
        tb_bit_ps / CLK_PS * tm_window_bits);
    $display(
        "PERF bs_kp_steps kp=%0d code=%0d %s offset=%0.1f%% locks_later_than_%0d_bits=%0d of %0d (the %0d-bit target is stated at the defaults only: counted, not failed)",
        kp, code, code_name(code), offset * 100.0, LOCK_LIMIT, after_target, locks, LOCK_LIMIT);
    all_after_target = all_after_target + after_target;
    all_locks        = all_locks + locks;
    failures         = failures + wrong_bits + skipped_bits + no_locks;
    tb_total_checked = tb_total_checked + strobes;
  end
  // Back to the bench's settings, so that nothing after the test reads with this test's.
  tm_window_bits = 0.25;
  sl_lock_limit  = LOCK_LIMIT;
  sl_record_from = -1;
  $display("INFO: bs_kp_steps: %0d of %0d locks later than %0d bit times (not failed)",
           all_after_target, all_locks, LOCK_LIMIT);
  if (failures != 0) tb_fail("wrong_bits_or_no_lock");
endtask
