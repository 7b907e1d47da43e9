// bs_gain_tests.svh: bs_gain_jitter_ki5, _ki6, _ki7 and bs_gain_jitter, tests of tb_pcm_bit_sync
// included in its module body: long runs in lock at every recommended (kp, ki) with the rated
// jitter, every out_strobe while stat_lock is 1 matched by its time to the generated bit due then.
// They read nothing inside the design.

// ---------------------------------------------------------------- bs_gain_jitter
// One test in four runs, so that each stays well inside the run time limit: bs_gain_jitter_ki5,
// _ki6 and _ki7 run kp 2 with that ki, bs_gain_jitter the other thirteen pairs.
// "Targets": no bit error and no slip with random edge jitter up to +-1/8 bit, the line within
// +-1 %, every code at its fastest rate; the target names no gain setting, so it holds at every
// recommended one ("Configuration": cfg_kp_shift 2 to 5, cfg_ki_shift 2 kp + 1 to 2 kp + 4), and
// "Top-level ports" makes every bit given while stat_lock is 1 meaningful. "Loop filter" estimates
// the frequency term's wander under that jitter, sigma_F^2 = Ki^2 x 0.072^2 x D / (2 zeta wn):
// about 0.16 % rms at the defaults, it grows with Ki, to 0.45 to 0.90 % at kp 2, ki 5 over the
// factor-two spread of Ki (0.23 to 0.45 % at ki 6, 0.11 to 0.23 % at ki 7); at ki 5 and 6 two sigma
// from a line 1 % off pass the clamp of +-1/64 (1.5625 %). Those three pairs get the long runs and
// two more offsets; the others shorter runs.
//
// Groups: the 16 recommended pairs (kp 2, 3, 4, 5; ki 2 kp + 1 to 2 kp + 4), each with Bi-phase-L,
// -M and -S at inc 2^28 (16 clocks a bit) and NRZ-L, NRZ-M, NRZ-S and RNRZ-L at inc 2^29 (8 clocks
// a bit), the fastest rate of each code; the line exactly 1 % fast and 1 % slow and, for kp 2 with
// ki 5, 6 and 7, also 0.58 % fast and on the programmed rate (the target holds inside the range,
// not only at its ends); random data, uniform random jitter of +-1/8 bit on every edge. The other
// settings are the defaults (W = 32, lock count 26, unlock count 16, dropout 128). Per group: from
// reset, the pair and code set on the ports, one acquisition of sl_acquire (bs_lock_tests.svh; its
// one-clock restart samples the configuration, the first cell 1/8 to 1 bit time after it, every
// edge jittered), then the line runs on with random data: 40,000 bits after the lock for the three
// pairs above, 5,000 for the others. Icarus runs fewer bits, most of them at kp 2, ki 5, the
// largest wander: 4,000 there, 500 at ki 6 and 7 (every code and offset), and at the other pairs
// only the line 1 % fast, 100 bits (the slow locks of kp 4 and 5 take most of their time).
//
// Checks: every strobe while stat_lock is 1, from the lock's first on, matched by its time alone to
// the generated bit due then (the bench's timed monitor; a window of 1/4 bit for Bi-phase, half the
// distance to a decode half a bit off, and 1/2 bit for the NRZ codes and RNRZ-L, as in
// bs_kp_steps). Failing, counted per group and judged after the last: a wrong bit (a wrong value,
// or no bit due), a bit repeated or skipped between two strobes in lock, a loss of lock after the
// lock (stat_lock_losses counting, or stat_lock falling), fewer strobes checked in lock than bits
// sent less two, and no lock within GJ_LOCK_LIMIT bit times of the first cell (then nothing is
// checked). The 256-bit lock target is stated at the defaults only: lock times are printed, not
// failed. Printed per group: the least and greatest frequency term while stat_lock is 1 (the port
// stat_freq_offset, as a fraction of the increment).
localparam integer GJ_PAIRS = 16;
localparam integer GJ_CODES = 7;
// Pairs 0 to 2 (kp 2; ki 5, 6, 7): four offsets; the others two (Icarus one).
localparam integer GJ_LONG_PAIRS = 3;
localparam integer GJ_LONG_OFFSETS = 4;
localparam integer GJ_SHORT_OFFSETS = (LONG_RUN != 0) ? 2 : 1;
// Bits sent after the lock per group: Verilator, then Icarus (kp 2 with ki 5; ki 6 and 7; others).
localparam integer GJ_LONG_BITS = 40000;
localparam integer GJ_SHORT_BITS = 5000;
localparam integer GJ_ICARUS_FIRST_BITS = 4000;
localparam integer GJ_ICARUS_LONG_BITS = 500;
localparam integer GJ_ICARUS_SHORT_BITS = 100;
// Lock bound, in bit times from the first cell: 64 times the target at the defaults; at the
// slowest pairs (kp 5) lock takes far longer than at the defaults, and a group without lock checks
// nothing.
localparam integer GJ_LOCK_LIMIT = 16384;
// Groups with a failure printed in full.
localparam integer GJ_PRINT_LIMIT = 40;
// Cycle watchdogs, about twice each run: a kp-2 run (the ki-5 one the longest), the other pairs.
localparam integer GAIN_KP2_CYCLES = (LONG_RUN != 0) ? 30000000 : 3000000;
localparam integer GAIN_PAIRS_CYCLES = (LONG_RUN != 0) ? 30000000 : 2000000;

// The frequency term while stat_lock is 1, and the falls of stat_lock after the group's first
// rise, while gj_on is set.
reg     gj_on;
reg     gj_rose;
reg     gj_lock_prev;
integer gj_falls;
integer gj_freq_min;
integer gj_freq_max;

initial begin : gain_jitter_init
  gj_on        = 1'b0;
  gj_rose      = 1'b0;
  gj_lock_prev = 1'b0;
  gj_falls     = 0;
  gj_freq_min  = 0;
  gj_freq_max  = 0;
end

always @(posedge clk) begin : gain_jitter_monitor
  integer value;
  if (gj_on) begin
    if (stat_lock) begin
      value = $signed(stat_freq_offset);
      if (!gj_rose || value < gj_freq_min) gj_freq_min = value;
      if (!gj_rose || value > gj_freq_max) gj_freq_max = value;
      gj_rose = 1'b1;
    end else if (gj_lock_prev && gj_rose) begin
      gj_falls = gj_falls + 1;
    end
  end
  gj_lock_prev = stat_lock;
end

// Pair p: kp 2 + p / 4, ki 2 kp + 1 + p % 4.
function integer gj_pair_kp(input integer pair);
  gj_pair_kp = 2 + pair / 4;
endfunction

function integer gj_pair_ki(input integer pair);
  gj_pair_ki = 2 * gj_pair_kp(pair) + 1 + pair % 4;
endfunction

function integer gj_bits_of(input integer pair);
  if (LONG_RUN != 0) gj_bits_of = (pair < GJ_LONG_PAIRS) ? GJ_LONG_BITS : GJ_SHORT_BITS;
  else if (pair == 0) gj_bits_of = GJ_ICARUS_FIRST_BITS;
  else gj_bits_of = (pair < GJ_LONG_PAIRS) ? GJ_ICARUS_LONG_BITS : GJ_ICARUS_SHORT_BITS;
endfunction

function integer gj_offsets_of(input integer pair);
  gj_offsets_of = (pair < GJ_LONG_PAIRS) ? GJ_LONG_OFFSETS : GJ_SHORT_OFFSETS;
endfunction

// Bi-phase first (the codes at 16 clocks a bit), then the NRZ codes and RNRZ-L.
function integer gj_code_of(input integer index);
  case (index)
    0:       gj_code_of = CODE_BIPHL;
    1:       gj_code_of = CODE_BIPHM;
    2:       gj_code_of = CODE_BIPHS;
    3:       gj_code_of = CODE_NRZL;
    4:       gj_code_of = CODE_NRZM;
    5:       gj_code_of = CODE_NRZS;
    default: gj_code_of = CODE_RNRZL;
  endcase
endfunction

function real gj_offset_of(input integer index);
  case (index)
    0:       gj_offset_of = 0.01;
    1:       gj_offset_of = -0.01;
    2:       gj_offset_of = 0.0058;
    default: gj_offset_of = 0.0;
  endcase
endfunction

// Pairs first_pair to last_pair (0 to 2: kp 2 with ki 5, 6, 7; 3 to 15 the others).
task automatic run_bs_gain_jitter(input integer first_pair, input integer last_pair);
  integer pair;
  integer code_index;
  integer offset_index;
  integer offsets;
  integer code;
  integer kp;
  integer ki;
  integer bits;
  real    offset;
  real    lock_bits;
  real    freq_at_lock;
  real    start_phase;
  reg     late;
  integer losses;
  integer losses_before;
  integer wrong_before;
  integer off_before;
  integer skips_before;
  integer checked_before;
  integer wrong;
  integer no_bit_due;
  integer skips;
  integer checked;
  integer group;
  integer groups_failed;
  integer printed;
  integer pair_wrong;
  integer pair_losses;
  integer pair_failed;
  integer all_wrong;
  integer all_skips;
  integer all_losses;
  integer all_falls;
  integer all_unchecked;
  integer no_locks;
  integer start_cycle;
  real    lock_worst;
  real    freq_min;
  real    freq_max;
  reg     bad;
  string  lock_text;
  string  lock_flag;
  string  fail_flag;
  groups_failed = 0;
  printed       = 0;
  all_wrong     = 0;
  all_skips     = 0;
  all_losses    = 0;
  all_falls     = 0;
  all_unchecked = 0;
  no_locks      = 0;
  lock_worst    = 0.0;
  group         = 0;
  start_cycle   = tb_cycle;
  sl_lock_limit = GJ_LOCK_LIMIT;
  if (LONG_RUN == 0)
    $display(
        "INFO: bs_gain_jitter: Icarus runs %0d bits after the lock at kp 2, ki 5 and %0d at kp 2 with ki 6 and 7 (every code and offset), of the Verilator run's %0d, and at the other pairs only the line 1 %% fast, %0d bits of its %0d, leaving out their groups at -1 %%; the rest left out for time",
        GJ_ICARUS_FIRST_BITS,
        GJ_ICARUS_LONG_BITS,
        GJ_LONG_BITS,
        GJ_ICARUS_SHORT_BITS,
        GJ_SHORT_BITS
    );
  for (pair = first_pair; pair <= last_pair && !tb_finished; pair = pair + 1) begin
    kp          = gj_pair_kp(pair);
    ki          = gj_pair_ki(pair);
    offsets     = gj_offsets_of(pair);
    bits        = gj_bits_of(pair);
    pair_wrong  = 0;
    pair_losses = 0;
    pair_failed = 0;
    for (code_index = 0; code_index < GJ_CODES && !tb_finished; code_index = code_index + 1) begin
      code = gj_code_of(code_index);
      for (offset_index = 0; offset_index < offsets; offset_index = offset_index + 1) begin
        offset = gj_offset_of(offset_index);
        // From reset with the group's code, rate and gains on the ports; sl_acquire's restart
        // samples them.
        tm_on  = 1'b0;
        gj_on  = 1'b0;
        tt_reset_idle(code, inc_of_clocks(fastest_clocks(code)), kp[3:0]);
        cfg_ki_shift = ki[3:0];
        repeat (4) @(negedge clk);
        timed_set(code);
        wrong_before   = tm_wrong;
        off_before     = tm_off;
        skips_before   = tm_skips;
        checked_before = tm_checked;
        gj_rose        = 1'b0;
        gj_falls       = 0;
        gj_on          = 1'b1;
        sl_acquire(code, offset, 1'b0, lock_bits, late, losses, freq_at_lock, start_phase);
        if (!late) begin
          // sl_acquire has sent SL_CHECK_BITS bits after the lock; the rest of the run here.
          losses_before = stat_lock_losses;
          run_bits(bits - SL_CHECK_BITS);
          losses = losses + stat_lock_losses - losses_before;
          if (lock_bits > lock_worst) lock_worst = lock_bits;
          if (lock_bits > tb_worst_lock) tb_worst_lock = lock_bits;
        end
        tm_on = 1'b0;
        gj_on = 1'b0;
        wrong = tm_wrong - wrong_before;
        no_bit_due = tm_off - off_before;
        skips = tm_skips - skips_before;
        checked = tm_checked - checked_before;
        freq_min = $itor(gj_freq_min) / $itor(tb_inc);
        freq_max = $itor(gj_freq_max) / $itor(tb_inc);
        tb_total_checked = tb_total_checked + checked;
        bad              = late || wrong != 0 || skips != 0 || losses != 0 || gj_falls != 0 ||
            checked < bits - 2;
        if (late) begin
          lock_text = "no lock within the bound";
          lock_flag = " no_lock";
        end else begin
          lock_text = $sformatf("lock at %0.1f bit times", lock_bits);
          lock_flag = "";
        end
        if (bad) fail_flag = " FAILING";
        else fail_flag = "";
        $display(
            "PERF bs_gain_jitter kp=%0d ki=%0d code=%0d %s clocks_per_bit=%0.0f offset=%0.2f%% jitter=0.125 bits_after_lock=%0d strobes_checked_in_lock=%0d wrong_in_lock=%0d no_bit_due=%0d repeated_or_skipped=%0d losses_after_lock=%0d lock_falls=%0d lock_bits=%0.1f (limit %0d)%s freq_term_in_lock=%0.3f%%..%0.3f%% (clamp 1.5625%%) worst_strobe_distance=%0.2f_clocks (window %0.2f)%s",
            kp, ki, code, code_name(code), fastest_clocks(code), offset * 100.0, late ? 0 : bits,
            checked, wrong, no_bit_due, skips, losses, gj_falls, lock_bits, GJ_LOCK_LIMIT,
            lock_flag, gj_rose ? freq_min * 100.0 : 0.0, gj_rose ? freq_max * 100.0 : 0.0,
            tm_worst, tb_bit_ps / CLK_PS * tm_window_bits, fail_flag);
        if (bad && printed < GJ_PRINT_LIMIT) begin
          printed = printed + 1;
          $display(
              "INFO: bs_gain_jitter kp %0d, ki %0d, %s at %0.2f %%, seed %0d, group %0d: start phase %0.3f bit, %s, frequency term at lock %0.3f %%, %0d wrong, %0d repeated or skipped, %0d losses, %0d falls of stat_lock, %0d strobes checked of %0d bits",
              kp, ki, code_name(code), offset * 100.0, tb_seed, group, start_phase, lock_text,
              freq_at_lock * 100.0, wrong, skips, losses, gj_falls, checked, late ? 0 : bits);
        end
        if (late) no_locks = no_locks + 1;
        else if (checked < bits - 2) all_unchecked = all_unchecked + 1;
        if (bad) begin
          groups_failed = groups_failed + 1;
          pair_failed   = pair_failed + 1;
        end
        pair_wrong  = pair_wrong + wrong;
        pair_losses = pair_losses + losses;
        all_wrong   = all_wrong + wrong;
        all_skips   = all_skips + skips;
        all_losses  = all_losses + losses;
        all_falls   = all_falls + gj_falls;
        group       = group + 1;
      end
    end
    $display(
        "INFO: bs_gain_jitter kp %0d, ki %0d: %0d of %0d groups failing, %0d wrong, %0d losses",
        kp, ki, pair_failed, GJ_CODES * offsets, pair_wrong, pair_losses);
  end
  // Back to the bench's settings, so that nothing after the test reads with this test's.
  tm_window_bits = 0.25;
  tm_lag_bits    = 1;
  sl_lock_limit  = LOCK_LIMIT;
  $display(
      "INFO: bs_gain_jitter: %0d groups, %0d failing: %0d wrong, %0d repeated or skipped, %0d losses, %0d falls of stat_lock in lock, %0d groups with strobes unchecked, %0d without lock; worst lock %0.1f bit times; %0d clocks",
      group, groups_failed, all_wrong, all_skips, all_losses, all_falls, all_unchecked, no_locks,
      lock_worst, tb_cycle - start_cycle);
  if (no_locks != 0) tb_fail("no_lock");
  if (groups_failed != 0) tb_fail("wrong_bits_or_loss_in_lock");
endtask
