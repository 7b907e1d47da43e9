// tb_bs_lock.sv: unit testbench of the lock detector bs_lock; +test=bs_lock_limits or
// bs_lock_random, +seed=<n>. A reference model written from the specification's "Lock detection"
// gives every output in every clock; the bench stands in for bs_config (cf_* loaded at each
// lk_restart, with the port clamps) and bs_nco (cell events at the programmed rate, the flip rule)
// and draws the classed transitions itself, its error samples not tied to the NCO's phase.
// verilator coverage_off
module tb_bs_lock;
  `include "bs_defs.vh"

  // Unit timing, derived from the top-level timings of "Lock detection" and "Line input" (E the
  // capture edge of a transition, V a cell event's edge): lf_tr_valid is high in the clock that
  // ends at E+5, where the transition is counted; its window is judged in the next clock, so that
  // stat_lock, stat_lock_losses and the one-clock flip request lk_flip change at E+6. nc_wrap and
  // nc_mid are high in the clock after V and count at V+1. lk_restart is high in the clock that
  // ends at a sampling edge: with restart itself, in the first clock after the reset release, and
  // in the clock after a loss or a dropout while acquiring. Where the specification names no
  // winner the model takes these readings: an acquisition restart at an edge overrides a lock, a
  // loss, a flip request and a dropout found at that edge (restart: "ACQUIRE at once, no loss
  // counted"); the flip request at an edge where a dropout restarts acquisition is left free (the
  // NCO drops it at the sampling edge that follows, so nothing outside the unit can tell); a window
  // judged at a restart's own edge is not one judged since that restart, so from kp 4 the first
  // window counted after it has none before it.

  localparam integer CLK_HALF = 5;
  localparam integer MAX_ERRORS_SHOWN = 30;
  localparam integer MAX_CASES_SHOWN = 60;
  localparam integer FIFO_N = 1024;
  localparam integer EXP_N = 64;
  localparam integer HARD_CYCLE_LIMIT = 3000000;
  // Random test length in clocks (Icarus runs a fifth of it, within its time budget), and the
  // clocks a single wait may take before the bench gives up.
`ifdef VERILATOR
  localparam integer RANDOM_CYCLES = 2000000;
`else
  localparam integer RANDOM_CYCLES = 400000;
`endif
  localparam integer WAIT_LIMIT = 40000;
  // Figures of "Lock detection", typed in from the specification (not from the design's
  // constants): the pull-in span, the per-transition bases of the mean limit, the kp from which
  // the limit is 8 times wider and the kp from which lock takes two qualifying windows.
  localparam integer PULL_IN = 32;
  localparam integer LIMIT_BASE_NRZ = 16;
  localparam integer LIMIT_BASE_BIPH = 8;
  localparam integer KP_WIDE_LIMIT = 6;
  localparam integer WIDE_LIMIT_FACTOR = 8;
  localparam integer KP_TWO_WINDOWS = 4;
  // Error samples: in phase -64 to 63 for both families ("Phase detector"), 8 bits signed.
  localparam integer ERR_IN_LO = -64;
  localparam integer ERR_IN_HI = 63;
  localparam integer ERR_MIN = -128;
  localparam integer ERR_MAX = 127;
  // Fastest rates of each family ("Configuration"), 8 and 16 clocks per cell.
  localparam [31:0] INC_FAST_NRZ = 32'h2000_0000;
  localparam [31:0] INC_FAST_BIPH = 32'h1000_0000;
  localparam [31:0] INC_RESET = 32'h0000_2000;
  localparam [32:0] HALF_TURN = 33'h0_8000_0000;

  // Verdicts of a judged window or a counted event, as the outputs show them in the clock after.
  localparam integer V_NONE = 0;  // acquiring, no lock, no flip, no restart
  localparam integer V_LOCK = 1;
  localparam integer V_FLIP = 2;
  localparam integer V_KEEP = 3;  // locked before and after, no loss
  localparam integer V_LOSS = 4;  // lock dropped, one loss, acquisition restart next edge
  localparam integer V_DROP_ACQ = 5;  // acquiring, acquisition restart next edge, no loss
  localparam integer V_RESTART = 6;  // a restart took the edge: no lock, no loss, no flip
  localparam integer V_LOSS_CEILING = 7;  // as V_LOSS with the count held at 65,535

  // Transition feed: gaps from the queue, in every counted event's clock, or none.
  localparam integer DRV_NORMAL = 0;
  localparam integer DRV_ALIGN = 1;
  localparam integer DRV_HOLD = 2;
  // Per-transition placement flags.
  localparam integer F_AT_EVENT = 1;  // only in a counted event's clock
  localparam integer F_BEFORE_EVENT = 2;  // only in the clock before a counted event
  localparam integer F_RESTART_JUDGE = 4;  // restart high in the judging clock after it

  // Judged windows of the two-window cases: five that qualify, four that fail by one term.
  localparam integer WK_INNER = 0;
  localparam integer WK_AT_COUNT = 1;
  localparam integer WK_SUM_IN_HI = 2;  // sum L - 1
  localparam integer WK_SUM_IN_LO = 3;  // sum -(L - 1)
  localparam integer WK_LEAD_AT = 4;  // Bi-phase: the lead at its bound
  localparam integer WK_SHORT_COUNT = 5;  // in phase one short of the lock count
  localparam integer WK_SUM_AT_HI = 6;  // sum L
  localparam integer WK_SUM_AT_LO = 7;  // sum -L
  localparam integer WK_LEAD_SHORT = 8;  // Bi-phase: the lead 2 short of its bound
  localparam integer WK_BELOW_UNLOCK = 9;  // in phase W/2 - 1 (in lock, below an unlock count W/2)
  // Planned steps other than a window, and what goes in front of a planned case's steps.
  localparam integer ST_RESTART = 16;  // restart alone, two clocks after the last check
  localparam integer ST_HALF_RESTART = 17;  // half a window, then restart
  localparam integer ST_DROPOUT = 18;  // no transitions until a dropout while acquiring
  localparam integer LEAD_NONE = 0;
  localparam integer LEAD_IN = 1;  // push_lead_in
  localparam integer LEAD_PULL_IN = 2;  // push_pull_in
  localparam integer PLAN_CASES = 256;
  localparam integer PLAN_STEPS = 1536;

  // ---------------------------------------------------------------- unit under test
  logic        clk;
  logic        rst_n;
  logic        restart;
  logic        lf_tr_valid;
  logic        lf_tr_inphase;
  logic        lf_tr_mid;
  logic [ 7:0] lf_tr_err;
  logic        nc_wrap;
  logic        nc_mid;
  logic [ 2:0] cf_code;
  logic        cf_biphase;
  logic [ 3:0] cf_kp_shift;
  logic [ 1:0] cf_lock_window;
  logic [ 7:0] cf_lock_count;
  logic [ 7:0] cf_unlock_count;
  logic [ 8:0] cf_dropout_bits;
  wire         lk_restart;
  wire         lk_flip;
  wire         stat_lock;
  wire  [15:0] stat_lock_losses;

  bs_lock u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .restart         (restart),
      .lf_tr_valid     (lf_tr_valid),
      .lf_tr_inphase   (lf_tr_inphase),
      .lf_tr_mid       (lf_tr_mid),
      .lf_tr_err       (lf_tr_err),
      .nc_wrap         (nc_wrap),
      .nc_mid          (nc_mid),
      .cf_code         (cf_code),
      .cf_biphase      (cf_biphase),
      .cf_kp_shift     (cf_kp_shift),
      .cf_lock_window  (cf_lock_window),
      .cf_lock_count   (cf_lock_count),
      .cf_unlock_count (cf_unlock_count),
      .cf_dropout_bits (cf_dropout_bits),
      .lk_restart      (lk_restart),
      .lk_flip         (lk_flip),
      .stat_lock       (stat_lock),
      .stat_lock_losses(stat_lock_losses)
  );

  always #CLK_HALF clk = ~clk;

  // ---------------------------------------------------------------- bench state
  string        test_name;
  int           seed;
  int           errors;
  int           checks;
  int           cyc;  // clock index: cycle n lies between edge n and edge n+1
  int           watchdog_limit;
  string        case_name;
  int           case_errors;
  int           cases_run;
  int           cases_failed;
  int           cases_skipped;
  int           mismatches;

  // Port settings, as the cfg_* ports would carry them; bs_config takes them at a sampling edge.
  logic  [ 2:0] p_code;
  logic  [ 3:0] p_kp;
  logic  [ 1:0] p_window;
  logic  [ 7:0] p_lock;
  logic  [ 7:0] p_unlock;
  logic  [ 7:0] p_dropout;
  logic  [31:0] p_inc;
  logic         cf_load_next;
  logic  [ 2:0] n_code;
  logic  [ 3:0] n_kp;
  logic  [ 1:0] n_window;
  logic  [ 7:0] n_lock;
  logic  [ 7:0] n_unlock;
  logic  [ 8:0] n_dropout;
  logic  [31:0] n_inc;

  // Bench NCO: "NCO and bit timing" without the proportional step, the frequency term a slow
  // random walk within +-inc/64.
  logic  [31:0] nco_phase;
  logic  [31:0] nco_step;
  logic  [31:0] nco_inc;
  int           nco_freq;
  logic         nco_mid_done;
  logic         nco_wrap_q;
  logic         nco_mid_q;
  logic         nco_event_prev;
  logic         nco_flip_pend;
  int           nco_flips;
  logic  [31:0] pk_phase;
  logic         pk_wrap;
  logic         pk_mid;
  logic         pk_mid_done;
  logic         pk_flip_pend;
  logic         pk_flipped;

  // Transition queue.
  logic         q_inph                                                        [    0:FIFO_N-1];
  logic         q_mid                                                         [    0:FIFO_N-1];
  logic  [ 7:0] q_err                                                         [    0:FIFO_N-1];
  int           q_tag                                                         [    0:FIFO_N-1];
  int           q_flags                                                       [    0:FIFO_N-1];
  int           q_head;
  int           q_count;
  int           drv_mode;
  int           gap_min;
  int           gap_extra;
  int           next_gap;
  int           last_tr_cyc;
  int           restart_at;
  logic         restart_req;
  logic         man_tr;
  logic         man_inph;
  logic         man_mid;
  logic  [ 7:0] man_err;
  logic         emitted;  // a transition in the clock just run
  logic         ev_seen;  // a counted event in the clock just run
  // Counted events in clocks without a transition since the last transition or sampling edge,
  // counted by the bench for its own timing of dropout runs.
  int           ev_since_tr;
  // Directed cases keep queued transitions out of a clock that ends at a sampling edge, so that
  // their windows start where they are queued; the random test lets them fall there.
  logic         avoid_sampling;

  // Named expectations: a verdict at a clock (a window's judging clock plus one, or a counted
  // event's clock plus one), checked against the unit's outputs and against the model's.
  string        exp_name                                                      [     0:EXP_N-1];
  int           exp_verdict                                                   [     0:EXP_N-1];
  int           exp_cycle                                                     [     0:EXP_N-1];
  logic         exp_done                                                      [     0:EXP_N-1];
  int           exp_count;
  int           exp_next;  // earliest clock of a named check not yet made

  // Window under construction.
  logic         w_inph                                                        [         0:127];
  logic         w_mid                                                         [         0:127];
  int           w_err                                                         [         0:127];
  int           s_val                                                         [         0:127];
  int           s_min                                                         [         0:127];
  int           s_max                                                         [         0:127];
  int           s_perm                                                        [         0:127];

  // Outputs of the previous clock, the unit's and the model's, for the verdicts.
  logic         d_prev_lock;
  logic  [15:0] d_prev_losses;
  logic         m_prev_lock;
  logic  [15:0] m_prev_losses;
  int           dut_restart_cycles;

  // ---------------------------------------------------------------- reference model
  logic         m_locked;
  logic  [15:0] m_losses;
  logic         m_flip;
  logic         m_flip_free;
  logic         m_pending;
  int           m_count;
  int           m_inphase;
  int           m_boundary;
  int           m_midcount;
  int           m_sum;
  int           m_since;
  int           m_drop;
  logic         m_judge;
  int           m_j_inphase;
  int           m_j_boundary;
  int           m_j_mid;
  int           m_j_sum;
  int           m_j_since;
  // The window judged before, since the last acquisition restart: judged at all, and qualified.
  logic         m_prev_seen;
  logic         m_prev_ok;

  // Planned cases of the two-window section and their steps.
  string        pc_name                                                       [0:PLAN_CASES-1];
  int           pc_code                                                       [0:PLAN_CASES-1];
  int           pc_kp                                                         [0:PLAN_CASES-1];
  int           pc_wsel                                                       [0:PLAN_CASES-1];
  int           pc_unlock                                                     [0:PLAN_CASES-1];
  int           pc_dropout                                                    [0:PLAN_CASES-1];
  int           pc_lead                                                       [0:PLAN_CASES-1];
  int           pc_first                                                      [0:PLAN_CASES-1];
  int           pc_steps                                                      [0:PLAN_CASES-1];
  int           ps_kind                                                       [0:PLAN_STEPS-1];
  int           ps_verdict                                                    [0:PLAN_STEPS-1];
  int           ps_flags                                                      [0:PLAN_STEPS-1];
  string        ps_note                                                       [0:PLAN_STEPS-1];
  int           plan_cases;
  int           plan_steps;

  // Boundary classes reached (bs_lock_random reports them and fails on any never reached).
  localparam integer CL_N = 30;
  int           cl_count  [0:CL_N-1];
  string        cl_name   [0:CL_N-1];

  // Bench random numbers: xorshift32, seeded from $urandom once; a system-function call costs
  // Icarus far more than these shifts, and the stimulus draws several numbers a clock.
  logic  [31:0] rng_state;

  function automatic logic [31:0] urand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // Uniform in hi..lo (hi >= lo), as $urandom_range(hi, lo).
  function automatic int urand(input int hi, input int lo);
    logic [31:0] span;
    span = 32'(hi - lo + 1);
    return lo + int'(urand32() % span);
  endfunction

  function automatic int window_of(input logic [1:0] sel);
    return 16 << sel;
  endfunction

  // Mean limit: L = 16 W (NRZ codes, RNRZ-L) or 8 W (Bi-phase) up to kp 5, 8 times that from kp 6.
  function automatic int mean_limit(input logic biphase, input logic [3:0] kp, input int w);
    int base;
    base = (biphase ? LIMIT_BASE_BIPH : LIMIT_BASE_NRZ) * w;
    return (int'(kp) >= KP_WIDE_LIMIT) ? base * WIDE_LIMIT_FACTOR : base;
  endfunction

  // From kp 4 lock also needs the window judged before it, since the same restart, to qualify.
  function automatic logic two_windows(input logic [3:0] kp);
    return int'(kp) >= KP_TWO_WINDOWS;
  endfunction

  // Lead: the class that should always carry a transition (mid-cell for Bi-phase-L, the boundary
  // for Bi-phase-M and -S) less the other.
  function automatic int lead_of(input logic [2:0] code, input int boundary, input int mid);
    if (code == BS_CODE_BIPHL) return mid - boundary;
    return boundary - mid;
  endfunction

  function automatic logic half_proven(input int w, input int lead, input int inphase);
    int out_of_phase;
    out_of_phase = w - inphase;
    return (lead >= w / 4) && (lead >= 2 * out_of_phase + 2);
  endfunction

  function automatic logic half_off(input int w, input int lead, input int inphase);
    int out_of_phase;
    out_of_phase = w - inphase;
    return (lead <= -(w / 4)) && (lead <= -(2 * out_of_phase + 2));
  endfunction

  function automatic logic is_biphase(input logic [2:0] code);
    return (code == BS_CODE_BIPHL) || (code == BS_CODE_BIPHM) || (code == BS_CODE_BIPHS);
  endfunction

  // The counted event: the wrap for Bi-phase-L, the mid event for every other code.
  function automatic logic counted_event(input logic [2:0] code, input logic wrap, input logic mid);
    return (code == BS_CODE_BIPHL) ? wrap : mid;
  endfunction

  function automatic int err_value(input logic [7:0] err);
    return (err >= 8'd128) ? int'(err) - 256 : int'(err);
  endfunction

  task automatic model_reset;
    m_locked     = 1'b0;
    m_losses     = 16'd0;
    m_flip       = 1'b0;
    m_flip_free  = 1'b0;
    m_pending    = 1'b1;  // the first edge after the release samples the configuration
    m_count      = 0;
    m_inphase    = 0;
    m_boundary   = 0;
    m_midcount   = 0;
    m_sum        = 0;
    m_since      = 0;
    m_drop       = 0;
    m_judge      = 1'b0;
    m_j_inphase  = 0;
    m_j_boundary = 0;
    m_j_mid      = 0;
    m_j_sum      = 0;
    m_j_since    = 0;
    m_prev_seen  = 1'b0;
    m_prev_ok    = 1'b0;
  endtask

  // Boundary classes of one judged window (inputs of the model at its judging clock).
  task automatic note_window(input logic locked, input int w, input int limit, input int lead);
    logic proven;
    logic count_met;
    logic past_span;
    logic sum_within;
    logic pair_ok;
    logic qualify;
    int   bound;
    proven     = !cf_biphase || half_proven(w, lead, m_j_inphase);
    count_met  = m_j_inphase >= int'(cf_lock_count);
    past_span  = m_j_since > PULL_IN;
    sum_within = (m_j_sum > -limit) && (m_j_sum < limit);
    bound      = 2 * (w - m_j_inphase) + 2;
    // A class is decisive only where every other term of the lock rule is met, the window before
    // included from kp 4.
    pair_ok    = !two_windows(cf_kp_shift) || m_prev_ok;
    qualify    = count_met && sum_within && proven;
    if (!locked) begin
      if (past_span && qualify) begin
        if (two_windows(cf_kp_shift)) begin
          if (m_prev_seen && !m_prev_ok) cl_count[25]++;
          if (m_prev_ok) cl_count[26]++;
          if (m_prev_ok && m_j_since <= PULL_IN + w && m_j_since > w) cl_count[27]++;
          if (!m_prev_seen) cl_count[28]++;
        end else if (m_prev_seen && !m_prev_ok) cl_count[29]++;
      end
      if (past_span && count_met && proven && pair_ok) begin
        if (m_j_sum >= limit - 2 && m_j_sum <= limit + 2) cl_count[cf_biphase?2 : 0]++;
        if (m_j_sum >= -limit - 2 && m_j_sum <= -limit + 2) cl_count[cf_biphase?3 : 1]++;
      end
      if (past_span && sum_within && proven && pair_ok && int'(cf_lock_count) <= w &&
          (m_j_inphase == int'(cf_lock_count) || m_j_inphase + 1 == int'(cf_lock_count)))
        cl_count[4]++;
      if (cf_biphase && count_met) begin
        if (past_span && sum_within && pair_ok) begin
          if (lead >= w / 4 - 2 && lead <= w / 4 + 2) cl_count[6]++;
          if (lead >= bound - 2 && lead <= bound + 2) cl_count[7]++;
        end
        if (lead >= -(w / 4) - 2 && lead <= -(w / 4) + 2) cl_count[8]++;
        if (lead >= -bound - 2 && lead <= -bound + 2) cl_count[9]++;
      end
      if (m_j_since == PULL_IN && qualify && pair_ok) cl_count[11]++;
      if (m_j_since > PULL_IN && m_j_since <= PULL_IN + w && qualify && pair_ok) cl_count[12]++;
    end else begin
      if (int'(cf_unlock_count) <= w && (m_j_inphase == int'(cf_unlock_count) ||
                                         m_j_inphase + 1 == int'(cf_unlock_count)))
        cl_count[5]++;
      if (cf_biphase && ((lead >= -(w / 4) - 2 && lead <= -(w / 4) + 2) ||
                         (lead >= -bound - 2 && lead <= -bound + 2)))
        cl_count[10]++;
    end
  endtask

  // One edge of the model: the inputs and settings of the clock that ends at it.
  task automatic model_edge;
    logic sampling;
    logic event_counted;
    logic drop_found;
    logic qualify;
    logic lock_ok;
    logic flip_ok;
    logic loss_ok;
    logic was_locked;
    int   w;
    int   limit;
    int   lead;
    sampling = restart | m_pending;
    w = window_of(cf_lock_window);
    event_counted = counted_event(cf_code, nc_wrap, nc_mid);
    drop_found    = !sampling && !lf_tr_valid && event_counted &&
        (m_drop + 1 >= int'(cf_dropout_bits));
    qualify = 1'b0;
    lock_ok = 1'b0;
    flip_ok = 1'b0;
    loss_ok = 1'b0;
    was_locked = m_locked;
    if (m_judge) begin
      limit = mean_limit(cf_biphase, cf_kp_shift, w);
      lead = lead_of(cf_code, m_j_boundary, m_j_mid);
      qualify = (m_j_inphase >= int'(cf_lock_count)) && (m_j_sum > -limit) && (m_j_sum < limit) &&
          (!cf_biphase || half_proven(w, lead, m_j_inphase));
      lock_ok = qualify && (m_j_since > PULL_IN) && (!two_windows(cf_kp_shift) || m_prev_ok);
      flip_ok = cf_biphase && (m_j_inphase >= int'(cf_lock_count)) &&
          half_off(w, lead, m_j_inphase);
      loss_ok = (m_j_inphase < int'(cf_unlock_count)) ||
          (cf_biphase && half_off(w, lead, m_j_inphase));
      note_window(m_locked, w, limit, lead);
      if (restart) cl_count[17]++;
      if (drop_found) cl_count[18]++;
      if (!sampling && !drop_found) begin
        if (!m_locked && lock_ok) cl_count[19]++;
        if (!m_locked && flip_ok) cl_count[20]++;
        if (m_locked && loss_ok) cl_count[21]++;
      end
    end
    if (!sampling && lf_tr_valid && event_counted && m_drop + 1 == int'(cf_dropout_bits))
      cl_count[16]++;
    if (!sampling && lf_tr_valid && m_drop + 1 == int'(cf_dropout_bits)) cl_count[13]++;
    if (drop_found) cl_count[was_locked?14 : 15]++;
    if (restart && m_locked) cl_count[23]++;
    if (restart && !lf_tr_valid && event_counted && m_drop + 1 == int'(cf_dropout_bits))
      cl_count[24]++;
    m_prev_lock   = m_locked;
    m_prev_losses = m_losses;
    m_flip_free   = 1'b0;
    m_flip        = 1'b0;
    if (sampling) begin
      m_locked    = 1'b0;
      m_pending   = 1'b0;
      m_count     = 0;
      m_inphase   = 0;
      m_boundary  = 0;
      m_midcount  = 0;
      m_sum       = 0;
      m_since     = 0;
      m_drop      = 0;
      m_judge     = 1'b0;
      m_prev_seen = 1'b0;
      m_prev_ok   = 1'b0;
    end else begin
      m_pending = 1'b0;
      if (drop_found) begin
        if (m_locked) begin
          m_locked = 1'b0;
          if (m_losses != 16'hFFFF) m_losses = m_losses + 16'd1;
        end
        m_pending = 1'b1;
        if (!was_locked && m_judge && flip_ok) m_flip_free = 1'b1;
      end else if (m_judge) begin
        if (!m_locked) begin
          if (lock_ok) m_locked = 1'b1;
          if (flip_ok) m_flip = 1'b1;
        end else if (loss_ok) begin
          m_locked  = 1'b0;
          m_pending = 1'b1;
          if (m_losses != 16'hFFFF) m_losses = m_losses + 16'd1;
        end
      end
      // This window is the one judged before the next, until the next acquisition restart.
      if (m_judge) begin
        m_prev_seen = 1'b1;
        m_prev_ok   = qualify;
      end
      m_judge = 1'b0;
      if (lf_tr_valid) begin
        m_count = m_count + 1;
        if (lf_tr_inphase) m_inphase = m_inphase + 1;
        if (lf_tr_mid) m_midcount = m_midcount + 1;
        else m_boundary = m_boundary + 1;
        m_sum = m_sum + err_value(lf_tr_err);
        if (m_since < 255) m_since = m_since + 1;
        if (m_count == w) begin
          m_judge      = 1'b1;
          m_j_inphase  = m_inphase;
          m_j_boundary = m_boundary;
          m_j_mid      = m_midcount;
          m_j_sum      = m_sum;
          m_j_since    = m_since;
          m_count      = 0;
          m_inphase    = 0;
          m_boundary   = 0;
          m_midcount   = 0;
          m_sum        = 0;
        end
        m_drop = 0;
      end else if (event_counted) begin
        m_drop = m_drop + 1;
      end
    end
  endtask

  // ---------------------------------------------------------------- reporting
  task automatic report_error(input string message);
    errors      = errors + 1;
    case_errors = case_errors + 1;
    if (errors <= MAX_ERRORS_SHOWN) $display("ERROR: clock %0d [%s]: %s", cyc, case_name, message);
  endtask

  task automatic fail_watchdog(input string reason);
    $display("INFO: watchdog: %s at clock %0d [%s]", reason, cyc, case_name);
    $display("RESULT: FAIL %s watchdog", test_name);
    $fatal(1);
  endtask

  function automatic string verdict_name(input int verdict);
    case (verdict)
      V_NONE:         return "no lock";
      V_LOCK:         return "lock";
      V_FLIP:         return "flip";
      V_KEEP:         return "lock kept";
      V_LOSS:         return "loss";
      V_DROP_ACQ:     return "dropout restart";
      V_RESTART:      return "restart";
      V_LOSS_CEILING: return "loss at the ceiling";
      default:        return "?";
    endcase
  endfunction

  function automatic logic verdict_seen(input int verdict, input logic prev_lock,
                                        input logic now_lock, input logic [15:0] prev_losses,
                                        input logic [15:0] now_losses, input logic flip,
                                        input logic restart_now);
    logic one_loss;
    logic no_loss;
    one_loss = (now_losses == prev_losses + 16'd1);
    no_loss  = (now_losses == prev_losses);
    case (verdict)
      V_NONE: return !prev_lock && !now_lock && !flip && !restart_now && no_loss;
      V_LOCK: return !prev_lock && now_lock && !flip && !restart_now && no_loss;
      V_FLIP: return !prev_lock && !now_lock && flip && !restart_now && no_loss;
      V_KEEP: return prev_lock && now_lock && !restart_now && no_loss;
      V_LOSS: return prev_lock && !now_lock && restart_now && one_loss;
      V_DROP_ACQ: return !prev_lock && !now_lock && restart_now && no_loss;
      V_RESTART: return !now_lock && !flip && !restart_now && no_loss;
      V_LOSS_CEILING:
      return prev_lock && !now_lock && restart_now && no_loss && now_losses == 16'hFFFF;
      default: return 1'b0;
    endcase
  endfunction

  task automatic expect_verdict(input int at_cycle, input int verdict, input string name);
    if (exp_count >= EXP_N) begin
      report_error("bench: too many named expectations in one case");
      return;
    end
    exp_name[exp_count]    = name;
    exp_verdict[exp_count] = verdict;
    exp_cycle[exp_count]   = at_cycle;
    exp_done[exp_count]    = 1'b0;
    exp_count              = exp_count + 1;
    if (at_cycle >= 0 && at_cycle < exp_next) exp_next = at_cycle;
  endtask

  // Named checks due in this clock; restart is low in every clock that a directed check reads.
  task automatic check_expectations;
    logic dut_ok;
    logic model_ok;
    exp_next = 32'h7FFF_FFFF;
    for (int i = 0; i < exp_count; i++) begin
      if (!exp_done[i] && exp_cycle[i] > cyc && exp_cycle[i] < exp_next) exp_next = exp_cycle[i];
      if (!exp_done[i] && exp_cycle[i] == cyc) begin
        exp_done[i] = 1'b1;
        checks = checks + 1;
        dut_ok = verdict_seen(
            exp_verdict[i],
            d_prev_lock,
            stat_lock,
            d_prev_losses,
            stat_lock_losses,
            lk_flip,
            lk_restart
        );
        model_ok = verdict_seen(
            exp_verdict[i],
            m_prev_lock,
            m_locked,
            m_prev_losses,
            m_losses,
            m_flip,
            restart | m_pending
        );
        if (!dut_ok)
          report_error($sformatf(
                       "%s: expected %s; unit: stat_lock %b->%b, losses %0d->%0d, lk_flip %b, lk_restart %b",
                       exp_name[i],
                       verdict_name(
                           exp_verdict[i]
                       ),
                       d_prev_lock,
                       stat_lock,
                       d_prev_losses,
                       stat_lock_losses,
                       lk_flip,
                       lk_restart
                       ));
        if (!model_ok)
          report_error($sformatf(
                       "%s: expected %s, but the model gives stat_lock %b->%b, losses %0d->%0d, flip %b (bench fault)",
                       exp_name[i],
                       verdict_name(
                           exp_verdict[i]
                       ),
                       m_prev_lock,
                       m_locked,
                       m_prev_losses,
                       m_losses,
                       m_flip
                       ));
      end
    end
  endtask

  task automatic compare_outputs;
    logic exp_restart;
    checks      = checks + 1;
    exp_restart = restart | m_pending;
    // The common case first: the report below is built only on a mismatch.
    if (lk_restart === exp_restart && (m_flip_free || lk_flip === m_flip) &&
        stat_lock === m_locked && stat_lock_losses === m_losses)
      return;
    if ((^{lk_restart, lk_flip, stat_lock, stat_lock_losses}) === 1'bx) begin
      mismatches = mismatches + 1;
      report_error($sformatf(
                   "output unknown: lk_restart %b lk_flip %b stat_lock %b losses %b",
                   lk_restart,
                   lk_flip,
                   stat_lock,
                   stat_lock_losses
                   ));
    end else if (lk_restart !== exp_restart || (!m_flip_free && lk_flip !== m_flip) ||
                 stat_lock !== m_locked || stat_lock_losses !== m_losses) begin
      mismatches = mismatches + 1;
      report_error($sformatf(
                   "unit lk_restart %b lk_flip %b stat_lock %b losses %0d; model %b %b%s %b %0d (window %0d of %0d, in phase %0d, sum %0d, since restart %0d, dropout count %0d of %0d)",
                   lk_restart,
                   lk_flip,
                   stat_lock,
                   stat_lock_losses,
                   exp_restart,
                   m_flip,
                   m_flip_free ? "(free)" : "",
                   m_locked,
                   m_losses,
                   m_count,
                   window_of(
                       cf_lock_window
                   ),
                   m_inphase,
                   m_sum,
                   m_since,
                   m_drop,
                   cf_dropout_bits
                   ));
    end
  endtask

  // ---------------------------------------------------------------- bs_config and bs_nco stand-ins
  function automatic logic [31:0] clamp_inc(input logic [2:0] code, input logic [31:0] inc);
    logic [31:0] top;
    top = is_biphase(code) ? INC_FAST_BIPH : INC_FAST_NRZ;
    if (inc < INC_RESET) return INC_RESET;
    if (inc > top) return top;
    return inc;
  endfunction

  // Port values taken at the sampling edge that ends this clock ("Configuration": code 7 read as
  // NRZ-L, kp 0 as 1, dropout 0 as 256, the increment clamped).
  task automatic capture_config;
    n_code       = (p_code == BS_CODE_RESERVED) ? BS_CODE_NRZL : p_code;
    n_kp         = (p_kp == 4'd0) ? 4'd1 : p_kp;
    n_window     = p_window;
    n_lock       = p_lock;
    n_unlock     = p_unlock;
    n_dropout    = (p_dropout == 8'd0) ? 9'd256 : {1'b0, p_dropout};
    n_inc        = clamp_inc(n_code, p_inc);
    cf_load_next = 1'b1;
  endtask

  task automatic apply_config;
    if (cf_load_next) begin
      cf_code         = n_code;
      cf_biphase      = is_biphase(n_code);
      cf_kp_shift     = n_kp;
      cf_lock_window  = n_window;
      cf_lock_count   = n_lock;
      cf_unlock_count = n_unlock;
      cf_dropout_bits = n_dropout;
      cf_load_next    = 1'b0;
    end
  endtask

  task automatic config_reset;
    cf_code         = BS_CODE_NRZL;
    cf_biphase      = 1'b0;
    cf_kp_shift     = 4'd1;
    cf_lock_window  = 2'd0;
    cf_lock_count   = 8'd0;
    cf_unlock_count = 8'd0;
    cf_dropout_bits = 9'd256;
    cf_load_next    = 1'b0;
  endtask

  task automatic nco_reset;
    nco_phase      = 32'd0;
    nco_step       = INC_RESET;
    nco_inc        = INC_RESET;
    nco_freq       = 0;
    nco_mid_done   = 1'b0;
    nco_wrap_q     = 1'b0;
    nco_mid_q      = 1'b0;
    nco_event_prev = 1'b0;
    nco_flip_pend  = 1'b0;
  endtask

  // The NCO's next edge, given this clock's flip request and sampling edge (the flip rule: only
  // at the second edge after an event, the edge between no event, and not where the step alone
  // would wrap or first reach 2^31; a sampling edge drops a flip not yet applied).
  task automatic nco_peek(input logic flip_request, input logic sampling);
    logic [32:0] sum;
    logic        pend;
    logic        natural_wrap;
    logic        natural_mid;
    pend = (nco_flip_pend | flip_request) & !sampling;
    sum = {1'b0, nco_phase} + {1'b0, nco_step};
    natural_wrap = sum[32];
    natural_mid = !sum[32] && !nco_mid_done && sum[31];
    pk_flipped   = pend && nco_event_prev && !(nco_wrap_q | nco_mid_q) && !natural_wrap &&
        !natural_mid;
    if (pk_flipped) begin
      sum          = sum + HALF_TURN;
      pk_wrap      = nco_mid_done;
      pk_mid       = !nco_mid_done;
      pk_mid_done  = !nco_mid_done;
      pk_flip_pend = 1'b0;
    end else begin
      pk_wrap      = natural_wrap;
      pk_mid       = natural_mid;
      pk_mid_done  = natural_wrap ? 1'b0 : (nco_mid_done | natural_mid);
      pk_flip_pend = pend;
    end
    pk_phase = sum[31:0];
  endtask

  task automatic nco_commit(input logic sampling);
    int drift;
    nco_event_prev = nco_wrap_q | nco_mid_q;
    nco_wrap_q     = pk_wrap;
    nco_mid_q      = pk_mid;
    nco_phase      = pk_phase;
    nco_mid_done   = pk_mid_done;
    nco_flip_pend  = pk_flip_pend;
    if (pk_flipped) nco_flips = nco_flips + 1;
    nco_step = nco_inc + nco_freq;
    if (sampling) begin
      nco_inc  = n_inc;
      nco_freq = 0;
    end else if (pk_wrap) begin
      drift    = urand(2 * int'(nco_inc >> 9), 0) - int'(nco_inc >> 9);
      nco_freq = nco_freq + drift;
      if (nco_freq > int'(nco_inc >> 6)) nco_freq = nco_inc >> 6;
      if (nco_freq < -int'(nco_inc >> 6)) nco_freq = -int'(nco_inc >> 6);
    end
  endtask

  // This clock's counted event and the next clock's, for a restart planned in this clock.
  task automatic look(input logic planned_restart, output logic ev_now, output logic ev_next);
    logic       sampling;
    logic [2:0] next_code;
    sampling = planned_restart | m_pending;
    nco_peek(m_flip, sampling);
    next_code = sampling ? ((p_code == BS_CODE_RESERVED) ? BS_CODE_NRZL : p_code) : cf_code;
    ev_now    = counted_event(cf_code, nco_wrap_q, nco_mid_q);
    ev_next   = counted_event(next_code, pk_wrap, pk_mid);
  endtask

  // ---------------------------------------------------------------- one clock
  // Called at a falling edge: drives the inputs of the clock, compares the outputs with the
  // model, runs the model over the rising edge that ends the clock and waits for the next fall.
  task automatic cycle;
    logic ev_now;
    logic ev_next;
    logic emit;
    logic from_queue;
    logic planned_restart;
    logic sampling;
    int   since_tr;
    int   flags;
    apply_config();
    nc_wrap         = nco_wrap_q;
    nc_mid          = nco_mid_q;
    planned_restart = restart_req || (cyc == restart_at);
    look(planned_restart, ev_now, ev_next);
    since_tr   = cyc - last_tr_cyc;
    emit       = 1'b0;
    from_queue = 1'b0;
    if (man_tr) begin
      emit = 1'b1;
    end else if (drv_mode != DRV_HOLD && q_count > 0 && since_tr >= 2 &&
                 !(avoid_sampling && (planned_restart | m_pending))) begin
      flags      = q_flags[q_head];
      from_queue = 1'b1;
      if ((flags & F_AT_EVENT) != 0) emit = ev_now;
      else if ((flags & F_BEFORE_EVENT) != 0) emit = !ev_now && ev_next;
      else if (drv_mode == DRV_ALIGN) emit = ev_now || (!ev_next && since_tr >= next_gap);
      else emit = since_tr >= next_gap;
    end else if (drv_mode == DRV_ALIGN && q_count == 0 && since_tr >= 2 && ev_now &&
                 !(avoid_sampling && (planned_restart | m_pending))) begin
      // Queue empty: a filler in phase, in the class that always carries one, keeps every
      // counted event covered (D = 1 would drop out at the first one left bare).
      emit     = 1'b1;
      man_inph = 1'b1;
      man_mid  = (cf_code == BS_CODE_BIPHL);
      man_err  = 8'd0;
    end
    restart = planned_restart;
    if (emit) begin
      lf_tr_valid = 1'b1;
      if (from_queue) begin
        lf_tr_inphase = q_inph[q_head];
        lf_tr_mid     = q_mid[q_head];
        lf_tr_err     = q_err[q_head];
        if (q_tag[q_head] >= 0) begin
          exp_cycle[q_tag[q_head]] = cyc + 2;
          if (cyc + 2 < exp_next) exp_next = cyc + 2;
        end
        if ((q_flags[q_head] & F_RESTART_JUDGE) != 0) restart_at = cyc + 1;
        q_head  = (q_head + 1) % FIFO_N;
        q_count = q_count - 1;
      end else begin
        lf_tr_inphase = man_inph;
        lf_tr_mid     = man_mid;
        lf_tr_err     = man_err;
      end
      last_tr_cyc = cyc;
      next_gap    = gap_min + urand(gap_extra, 0);
    end else begin
      // Class and sample lines carry noise between transitions: the unit must read them only
      // with lf_tr_valid.
      lf_tr_valid                           = 1'b0;
      {lf_tr_inphase, lf_tr_mid, lf_tr_err} = 10'((cyc * 32'h9E37_79B1) >> 20);
    end
    emitted = emit;
    ev_seen = ev_now;
    if (planned_restart | m_pending | emit) ev_since_tr = 0;
    else if (ev_now) ev_since_tr = ev_since_tr + 1;
    #1;
    compare_outputs();
    if (cyc == exp_next) check_expectations();
    if (lk_restart === 1'b1) dut_restart_cycles = dut_restart_cycles + 1;
    d_prev_lock   = stat_lock;
    d_prev_losses = stat_lock_losses;
    sampling      = restart | m_pending;
    if (sampling) capture_config();
    model_edge();
    nco_commit(sampling);
    man_tr      = 1'b0;
    restart_req = 1'b0;
    @(negedge clk);
    cyc = cyc + 1;
    if (cyc > watchdog_limit) fail_watchdog("cycle limit");
  endtask

  // Asynchronous reset between edges, then release at a falling edge, half a clock before the
  // first edge after it (a sampling edge).
  task automatic reset_pulse(input int clocks);
    #2;
    rst_n = 1'b0;
    model_reset();
    config_reset();
    nco_reset();
    q_count     = 0;
    ev_since_tr = 0;
    restart     = 1'b0;
    lf_tr_valid = 1'b0;
    nc_wrap     = 1'b0;
    nc_mid      = 1'b0;
    #1;
    repeat (clocks) begin
      checks = checks + 1;
      if (stat_lock !== 1'b0 || stat_lock_losses !== 16'd0 || lk_flip !== 1'b0)
        report_error(
            $sformatf(
            "in reset: stat_lock %b losses %0d lk_flip %b", stat_lock, stat_lock_losses, lk_flip));
      @(negedge clk);
      cyc = cyc + 1;
    end
    rst_n         = 1'b1;
    d_prev_lock   = 1'b0;
    d_prev_losses = 16'd0;
    m_prev_lock   = 1'b0;
    m_prev_losses = 16'd0;
    last_tr_cyc   = cyc - 8;
  endtask

  // ---------------------------------------------------------------- case control
  task automatic begin_case(input string name);
    case_name   = name;
    case_errors = 0;
    exp_count   = 0;
    exp_next    = 32'h7FFF_FFFF;
    q_count     = 0;
    restart_at  = -1;
    cases_run   = cases_run + 1;
  endtask

  // A case whose named checks were never reached, or that found an error, fails; a model and a
  // unit that parted stay parted, so a reset puts both in the same state again.
  task automatic end_case;
    for (int i = 0; i < exp_count; i++) begin
      if (!exp_done[i]) begin
        errors      = errors + 1;
        case_errors = case_errors + 1;
        if (errors <= MAX_ERRORS_SHOWN)
          $display(
              "ERROR: [%s] %s: never reached (expected %s)",
              case_name,
              exp_name[i],
              verdict_name(
                  exp_verdict[i]
              )
          );
      end
    end
    if (case_errors > 0) begin
      cases_failed = cases_failed + 1;
      if (cases_failed <= MAX_CASES_SHOWN) $display("INFO: case failed: %s", case_name);
      reset_pulse(2);
    end
    exp_count = 0;
    exp_next  = 32'h7FFF_FFFF;
  endtask

  task automatic set_ports(input int code, input int kp, input int window_sel, input int lock_count,
                           input int unlock_count, input int dropout);
    p_code    = 3'(code);
    p_kp      = 4'(kp);
    p_window  = 2'(window_sel);
    p_lock    = 8'(lock_count);
    p_unlock  = 8'(unlock_count);
    p_dropout = 8'(dropout);
    p_inc     = is_biphase(3'(code)) ? INC_FAST_BIPH : INC_FAST_NRZ;
  endtask

  // restart high for one clock: its edge samples the programmed settings.
  task automatic acquire;
    restart_req = 1'b1;
    cycle();
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) cycle();
  endtask

  // Runs clocks until the queue is empty and every named check has been made.
  task automatic run_checks;
    int   waited;
    logic pending;
    waited  = 0;
    pending = 1'b1;
    while (pending) begin
      pending = (q_count > 0);
      for (int i = 0; i < exp_count; i++) if (!exp_done[i]) pending = 1'b1;
      if (pending) begin
        cycle();
        waited = waited + 1;
        if (waited > WAIT_LIMIT) fail_watchdog("named checks not reached");
      end
    end
  endtask

  task automatic push(input logic inph, input logic mid, input int err, input int tag,
                      input int flags);
    int slot;
    if (q_count >= FIFO_N) fail_watchdog("bench: transition queue full");
    slot          = (q_head + q_count) % FIFO_N;
    q_inph[slot]  = inph;
    q_mid[slot]   = mid;
    q_err[slot]   = 8'(err);
    q_tag[slot]   = tag;
    q_flags[slot] = flags;
    q_count       = q_count + 1;
  endtask

  // Queues the window under construction; the named verdict is due in the clock after its
  // judging clock. last_flags go to the W-th transition, before_last to the one before it.
  task automatic push_window(input int w, input int verdict, input string name,
                             input int last_flags, input int before_last);
    int tag;
    tag = -1;
    if (verdict >= 0) begin
      expect_verdict(-1, verdict, name);
      tag = exp_count - 1;
    end
    for (int i = 0; i < w; i++)
      push(w_inph[i], w_mid[i], w_err[i], (i == w - 1) ? tag : -1,
           (i == w - 1) ? last_flags : ((i == w - 2) ? before_last : 0));
  endtask

  // ---------------------------------------------------------------- window construction
  // Ranges of a window's error sum with n_in samples in phase (-64..63) and the rest out of
  // phase, m of those positive (64..127) and the others negative (-128..-65).
  function automatic int sum_low(input int w, input int n_in, input int m);
    return ERR_IN_LO * n_in + (ERR_IN_HI + 1) * m + ERR_MIN * (w - n_in - m);
  endfunction

  function automatic int sum_high(input int w, input int n_in, input int m);
    return ERR_IN_HI * n_in + ERR_MAX * m + (ERR_IN_LO - 1) * (w - n_in - m);
  endfunction

  function automatic logic sum_feasible(input int w, input int n_in, input int sum_target);
    if (n_in < 0 || n_in > w) return 1'b0;
    if (sum_target < sum_low(w, n_in, 0) || sum_target > sum_high(w, n_in, w - n_in)) return 1'b0;
    for (int m = 0; m <= w - n_in; m++)
    if (sum_target >= sum_low(w, n_in, m) && sum_target <= sum_high(w, n_in, m)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic shuffle(input int w);
    int j;
    int t;
    for (int i = 0; i < w; i++) s_perm[i] = i;
    for (int i = w - 1; i > 0; i--) begin
      j         = urand(i, 0);
      t         = s_perm[i];
      s_perm[i] = s_perm[j];
      s_perm[j] = t;
    end
  endtask

  // Error samples and in-phase flags of a window: exactly n_in in phase, summing to sum_target.
  task automatic fill_errors(input int w, input int n_in, input int sum_target, output logic ok);
    int feasible;
    int pick;
    int chosen;
    int remaining;
    int room;
    int amount;
    int i;
    int j;
    ok       = 1'b0;
    feasible = 0;
    chosen   = -1;
    if (n_in < 0 || n_in > w) return;
    for (int m = 0; m <= w - n_in; m++)
      if (sum_target >= sum_low(w, n_in, m) && sum_target <= sum_high(w, n_in, m))
        feasible = feasible + 1;
    if (feasible == 0) return;
    pick = urand(feasible - 1, 0);
    for (int m = 0; m <= w - n_in; m++) begin
      if (sum_target >= sum_low(w, n_in, m) && sum_target <= sum_high(w, n_in, m)) begin
        if (pick == 0 && chosen < 0) chosen = m;
        pick = pick - 1;
      end
    end
    for (int k = 0; k < w; k++) begin
      if (k < n_in) begin
        s_min[k] = ERR_IN_LO;
        s_max[k] = ERR_IN_HI;
      end else if (k < n_in + chosen) begin
        s_min[k] = ERR_IN_HI + 1;
        s_max[k] = ERR_MAX;
      end else begin
        s_min[k] = ERR_MIN;
        s_max[k] = ERR_IN_LO - 1;
      end
      s_val[k] = s_min[k];
    end
    // Spread what is left over the samples in a random order, then trade random amounts
    // between pairs: the sum and every sample's class stay as they are.
    remaining = sum_target - sum_low(w, n_in, chosen);
    shuffle(w);
    for (int k = 0; k < w && remaining > 0; k++) begin
      i         = s_perm[k];
      room      = s_max[i] - s_val[i];
      amount    = (remaining < room) ? remaining : room;
      s_val[i]  = s_val[i] + amount;
      remaining = remaining - amount;
    end
    for (int k = 0; k < 2 * w; k++) begin
      i = urand(w - 1, 0);
      j = urand(w - 1, 0);
      if (i != j) begin
        room = s_val[i] - s_min[i];
        if (s_max[j] - s_val[j] < room) room = s_max[j] - s_val[j];
        if (room > 0) begin
          amount   = urand(room, 0);
          s_val[i] = s_val[i] - amount;
          s_val[j] = s_val[j] + amount;
        end
      end
    end
    shuffle(w);
    for (int k = 0; k < w; k++) begin
      w_err[s_perm[k]]  = s_val[k];
      w_inph[s_perm[k]] = (k < n_in);
    end
    ok = 1'b1;
  endtask

  // A window of w transitions: n_in in phase, error sum sum_target and, for Bi-phase, the given
  // lead (same parity as w); for the NRZ codes the half class has no meaning and is random. Every
  // caller asks only for windows that exist, so a failure is a bench error.
  task automatic make_window(input int w, input logic [2:0] code, input int n_in,
                             input int sum_target, input int lead, output logic ok);
    int n_always;
    int n_mid;
    fill_errors(w, n_in, sum_target, ok);
    if (!ok) begin
      report_error($sformatf(
                   "bench: no window of %0d with %0d in phase and sum %0d", w, n_in, sum_target));
      return;
    end
    if (is_biphase(code)) begin
      if (((w + lead) % 2) != 0 || lead > w || lead < -w) begin
        ok = 1'b0;
        report_error($sformatf("bench: no window of %0d with lead %0d", w, lead));
        return;
      end
      n_always = (w + lead) / 2;
      n_mid    = (code == BS_CODE_BIPHL) ? n_always : w - n_always;
      shuffle(w);
      for (int k = 0; k < w; k++) w_mid[s_perm[k]] = (k < n_mid);
    end else begin
      for (int k = 0; k < w; k++) w_mid[k] = 1'(urand32());
    end
  endtask

  // The reachable sum nearest to a target (the ranges of m overlap from W = 16 on, so every sum
  // between the two ends is reachable).
  function automatic int nearest_sum(input int w, input int n_in, input int sum_target);
    if (sum_target < sum_low(w, n_in, 0)) return sum_low(w, n_in, 0);
    if (sum_target > sum_high(w, n_in, w - n_in)) return sum_high(w, n_in, w - n_in);
    return sum_target;
  endfunction

  // A sum well inside the limit that the in-phase count allows.
  function automatic int inner_sum(input int w, input int n_in, input int limit);
    return nearest_sum(w, n_in, urand(limit / 2, 0) - limit / 4);
  endfunction

  // A window that meets the lock rule at the programmed settings, past the span.
  task automatic make_lockable(input int w, input logic [2:0] code, input int n_in);
    logic ok;
    int   limit;
    limit = mean_limit(is_biphase(code), (p_kp == 4'd0) ? 4'd1 : p_kp, w);
    make_window(w, code, n_in, inner_sum(w, n_in, limit), w, ok);
    if (!ok) report_error("bench: no lockable window");
  endtask

  function automatic int pull_in_windows(input int w);
    return (w >= 64) ? 0 : PULL_IN / w;
  endfunction

  // Windows of a fresh acquisition before the first one past the span, all in phase, the sum well
  // within the limit, the half proven (qualifying where the lock count is at most W): no lock.
  task automatic push_pull_in(input int w, input logic [2:0] code, input string what);
    for (int k = 0; k < pull_in_windows(w); k++) begin
      make_lockable(w, code, w);
      push_window(w, V_NONE, $sformatf(
                  "%s: pull-in window %0d (%0d counted)", what, k + 1, (k + 1) * w), 0, 0);
    end
  endtask

  // The kp in force after the next sampling edge (0 read as 1).
  function automatic logic [3:0] port_kp();
    return (p_kp == 4'd0) ? 4'd1 : p_kp;
  endfunction

  // The windows in front of a case's test window, so that from kp 4 the window judged before it
  // qualifies (lock count at most W): the pull-in windows, or from W = 64, where there are none and
  // from kp 4 the first window after the restart cannot lock (none judged before it), one such
  // window; with pull_in_only the pull-in windows alone. One window builder, in the loop (each
  // task call is inlined by a Verilator build, whose time grows steeply with them).
  task automatic push_lead_in(input int w, input logic [2:0] code, input string what,
                              input logic pull_in_only);
    int n_pull;
    int n_lead;
    n_pull = pull_in_windows(w);
    n_lead = n_pull;
    if (n_pull == 0 && !pull_in_only && two_windows(port_kp())) n_lead = 1;
    for (int k = 0; k < n_lead; k++) begin
      make_lockable(w, code, w);
      if (n_pull > 0)
        push_window(w, V_NONE, $sformatf(
                    "%s: pull-in window %0d (%0d counted)", what, k + 1, (k + 1) * w), 0, 0);
      else
        push_window(
            w, V_NONE, $sformatf(
            "%s: first window after the restart (kp %0d, none judged before it)", what, port_kp()),
            0, 0);
    end
  endtask

  // A window judged at the settings in force that qualifies, or fails by one term alone, every
  // other term met (kinds WK_*). ok is 0, with nothing built, where 8-bit samples cannot give it.
  task automatic make_judged(input int w, input logic [2:0] code, input int kind, output logic ok,
                             output string what);
    int   limit;
    int   lock_count;
    int   n_in;
    int   n_floor;
    int   target;
    int   lead;
    int   bound;
    logic biphase;
    logic exists;
    biphase    = is_biphase(code);
    limit      = mean_limit(biphase, port_kp(), w);
    lock_count = int'(p_lock);
    // A lead of W proves the half only with 2 (W - in phase) + 2 <= W.
    n_floor    = biphase ? w / 2 + 1 : 0;
    n_in       = w;
    target     = 0;
    lead       = w;
    exists     = 1'b1;
    case (kind)
      WK_INNER: begin
        what = "qualifies (all in phase, the sum well within)";
      end
      WK_AT_COUNT: begin
        what   = $sformatf("qualifies (in phase %0d, at the lock count)", lock_count);
        n_in   = lock_count;
        exists = (n_in >= n_floor && n_in <= w);
      end
      WK_SUM_IN_HI, WK_SUM_IN_LO, WK_SUM_AT_HI, WK_SUM_AT_LO: begin
        case (kind)
          WK_SUM_IN_HI: target = limit - 1;
          WK_SUM_IN_LO: target = -(limit - 1);
          WK_SUM_AT_HI: target = limit;
          default:      target = -limit;
        endcase
        what = $sformatf(
            "%s (sum %0d, L %0d)",
            (kind == WK_SUM_IN_HI || kind == WK_SUM_IN_LO) ? "qualifies" : "does not qualify",
            target,
            limit
        );
        // As many in phase as the samples allow, at least the lock count.
        if (n_floor < lock_count) n_floor = lock_count;
        n_in = -1;
        for (int n = w; n >= n_floor && n_in < 0; n--) if (sum_feasible(w, n, target)) n_in = n;
        exists = (n_in >= 0);
      end
      WK_LEAD_AT, WK_LEAD_SHORT: begin
        n_in  = lock_count;
        bound = 2 * (w - n_in) + 2;
        lead  = (bound > w / 4) ? bound : w / 4;
        if (kind == WK_LEAD_SHORT) lead = lead - 2;
        what = $sformatf(
            "%s (Bi-phase lead %0d, in phase %0d)",
            (kind == WK_LEAD_AT) ? "qualifies, the half proven" : "does not qualify, the half unproven",
            lead,
            n_in
        );
        exists = biphase && n_in <= w && lead <= w && lead > 0;
      end
      WK_BELOW_UNLOCK: begin
        n_in = w / 2 - 1;
        what = $sformatf("in phase %0d, below the unlock count %0d", n_in, int'(p_unlock));
      end
      default: begin
        what = $sformatf("does not qualify (in phase %0d, one short of the lock count)",
                         lock_count - 1);
        n_in = lock_count - 1;
        exists = (n_in >= 0 && n_in >= n_floor && n_in < w);
      end
    endcase
    ok = 1'b0;
    if (!exists) return;
    if (kind != WK_SUM_IN_HI && kind != WK_SUM_IN_LO && kind != WK_SUM_AT_HI &&
        kind != WK_SUM_AT_LO)
      target = inner_sum(w, n_in, limit);
    make_window(w, code, n_in, target, lead, ok);
  endtask

  function automatic string code_name(input logic [2:0] code);
    case (code)
      3'd0:    return "NRZ-L";
      3'd1:    return "NRZ-M";
      3'd2:    return "NRZ-S";
      3'd3:    return "Bi-phase-L";
      3'd4:    return "Bi-phase-M";
      3'd5:    return "Bi-phase-S";
      3'd6:    return "RNRZ-L";
      default: return "code 7";
    endcase
  endfunction

  // ---------------------------------------------------------------- bs_lock_limits sections
  // Mean limit: sums of exactly L, L - 1, L + 1 and their negatives, every other condition for
  // lock met, past the span (from kp 4 after a qualifying window), for each family, each kp arm and
  // each window.
  task automatic run_mean_limits;
    int          kp_list    [0:6];
    int          nrz_codes  [0:4];
    int          biph_codes [0:2];
    int          w;
    int          limit;
    int          target;
    int          n_in;
    int          n_floor;
    int          rotation;
    int          lock_count;
    int          skipped;
    int          verdict;
    logic  [2:0] code;
    logic        ok;
    string       name;
    kp_list    = '{0, 1, 3, 4, 5, 6, 15};
    nrz_codes  = '{0, 1, 2, 6, 7};
    biph_codes = '{3, 4, 5};
    rotation   = 0;
    skipped    = 0;
    for (int family = 0; family < 2; family++) begin
      for (int k = 0; k < 7; k++) begin
        for (int wsel = 0; wsel < 4; wsel++) begin
          for (int s = 0; s < 6; s++) begin
            code     = (family == 1) ? 3'(biph_codes[rotation%3]) : 3'(nrz_codes[rotation%5]);
            rotation = rotation + 1;
            w        = window_of(2'(wsel));
            limit    = mean_limit(family == 1, (kp_list[k] == 0) ? 4'd1 : 4'(kp_list[k]), w);
            case (s)
              0:       target = limit;
              1:       target = limit - 1;
              2:       target = -limit;
              3:       target = -(limit - 1);
              4:       target = limit + 1;
              default: target = -(limit + 1);
            endcase
            verdict = (target > -limit && target < limit) ? V_LOCK : V_NONE;
            name = $sformatf(
                "mean limit %s kp %0d W %0d: sum %0d, L %0d",
                code_name(
                    code
                ),
                kp_list[k],
                w,
                target,
                limit
            );
            // As many in phase as the samples allow; for Bi-phase enough that a lead of W
            // proves the half (2 (W - in-phase) + 2 <= W).
            n_floor = (family == 1) ? w / 2 + 1 : 0;
            n_in = -1;
            for (int n = w; n >= n_floor && n_in < 0; n--) if (sum_feasible(w, n, target)) n_in = n;
            if (n_in < 0) begin
              skipped       = skipped + 1;
              cases_skipped = cases_skipped + 1;
              $display("INFO: skipped, not reachable with 8-bit samples: %s", name);
              continue;
            end
            lock_count = n_in - (rotation % 3);
            if (lock_count < 0) lock_count = 0;
            begin_case(name);
            set_ports(int'(code), kp_list[k], wsel, lock_count, rotation % (w + 2), 128);
            acquire();
            push_lead_in(w, code, name, 1'b0);
            make_window(w, code, n_in, target, w, ok);
            if (!ok) report_error("bench: window not built");
            push_window(w, verdict, name, 0, 0);
            run_checks();
            end_case();
          end
        end
      end
    end
    $display("INFO: mean limit: %0d cases skipped as out of the samples' reach", skipped);
  endtask

  // Pull-in span: lock refused from a window judged with 32 transitions counted since the
  // restart, given from the first judged with more; for every port code.
  task automatic run_pull_in;
    int          w;
    logic  [2:0] code;
    logic        ok;
    string       name;
    for (int port_code = 0; port_code < 8; port_code++) begin
      for (int wsel = 0; wsel < 3; wsel++) begin
        w    = window_of(2'(wsel));
        code = (port_code == 7) ? 3'd0 : 3'(port_code);
        name = $sformatf("pull-in %s W %0d", code_name(3'(port_code)), w);
        begin_case(name);
        set_ports(port_code, 3, wsel, w - 2, 0, 128);
        acquire();
        push_pull_in(w, code, name);
        make_lockable(w, code, w - 1);
        push_window(
            w, V_LOCK, $sformatf(
            "%s: first window past the span (%0d counted)", name, (pull_in_windows(w) + 1) * w), 0,
            0);
        run_checks();
        end_case();
      end
    end
    // A Bi-phase window half a bit off flips in the span too, and lock follows past it.
    for (int port_code = 3; port_code < 6; port_code++) begin
      for (int wsel = 0; wsel < 2; wsel++) begin
        w    = window_of(2'(wsel));
        code = 3'(port_code);
        name = $sformatf("flip in the pull-in span %s W %0d", code_name(code), w);
        begin_case(name);
        set_ports(port_code, 3, wsel, w, 0, 128);
        acquire();
        for (int k = 0; k < pull_in_windows(w); k++) begin
          make_window(w, code, w, 0, -w, ok);
          push_window(w, V_FLIP, $sformatf("%s: window %0d half a bit off", name, k + 1), 0, 0);
        end
        make_lockable(w, code, w);
        push_window(w, V_LOCK, $sformatf("%s: then lock", name), 0, 0);
        run_checks();
        end_case();
      end
    end
  endtask

  // Kinds of window for the two-window cases at the settings in force (lock count W - 2): the
  // NRZ limit from kp 6 (128 W) is out of the samples' reach with W - 2 in phase, so there only
  // the in-phase count fails or binds.
  // Failing kinds are WK_SHORT_COUNT + i, qualifying kinds WK_INNER + i, for i below these counts.
  task automatic kind_lists(input logic biphase, input int kp, output int n_fail,
                            output int n_pass);
    if (biphase) begin
      n_fail = 4;
      n_pass = 5;
    end else if (kp < KP_WIDE_LIMIT) begin
      n_fail = 3;
      n_pass = 4;
    end else begin
      n_fail = 1;
      n_pass = 2;
    end
  endtask

  // Port codes in turn: NRZ-L, NRZ-M, NRZ-S, RNRZ-L and code 7, or the three Bi-phase codes.
  function automatic logic [2:0] pick_code(input logic biphase, input int rotation);
    int nrz_codes[0:4];
    nrz_codes = '{0, 1, 2, 6, 7};
    return biphase ? 3'(3 + rotation % 3) : 3'(nrz_codes[rotation%5]);
  endfunction

  // Queues the first length transitions of a window of the given kind with its named verdict
  // (none: -1), last_flags on the last; every kind asked for exists at the case's settings, so a
  // failure is a bench error.
  task automatic push_judged(input int w, input logic [2:0] code, input int kind, input int verdict,
                             input string name, input string note, input int last_flags,
                             input int length);
    logic  ok;
    string what;
    make_judged(w, code, kind, ok, what);
    if (!ok) begin
      report_error($sformatf("bench: no window of kind %0d for %s", kind, name));
      return;
    end
    push_window(length, verdict, $sformatf("%s: %s, %s", name, what, note), last_flags, 0);
  endtask

  // Cases of the two-window section, planned first and run by one loop, so that the window
  // builders are called from one place (the Verilator build inlines every task call).
  task automatic plan_case(input string name, input logic [2:0] code, input int kp, input int wsel,
                           input int unlock, input int dropout, input int lead);
    if (plan_cases >= PLAN_CASES) fail_watchdog("bench: too many planned cases");
    pc_name[plan_cases]    = name;
    pc_code[plan_cases]    = int'(code);
    pc_kp[plan_cases]      = kp;
    pc_wsel[plan_cases]    = wsel;
    pc_unlock[plan_cases]  = unlock;
    pc_dropout[plan_cases] = dropout;
    pc_lead[plan_cases]    = lead;
    pc_first[plan_cases]   = plan_steps;
    pc_steps[plan_cases]   = 0;
    plan_cases             = plan_cases + 1;
  endtask

  task automatic plan_step(input int kind, input int verdict, input string note, input int flags);
    if (plan_steps >= PLAN_STEPS) fail_watchdog("bench: too many planned steps");
    ps_kind[plan_steps]    = kind;
    ps_verdict[plan_steps] = verdict;
    ps_note[plan_steps]    = note;
    ps_flags[plan_steps]   = flags;
    plan_steps             = plan_steps + 1;
    pc_steps[plan_cases-1] = pc_steps[plan_cases-1] + 1;
  endtask

  task automatic run_plan;
    int          w;
    int          step;
    logic        half;
    logic  [2:0] code;
    string       name;
    for (int c = 0; c < plan_cases; c++) begin
      name = pc_name[c];
      code = 3'(pc_code[c]);
      w    = window_of(2'(pc_wsel[c]));
      begin_case(name);
      set_ports(pc_code[c], pc_kp[c], pc_wsel[c], w - 2, pc_unlock[c], pc_dropout[c]);
      acquire();
      if (pc_lead[c] != LEAD_NONE) push_lead_in(w, code, name, pc_lead[c] == LEAD_PULL_IN);
      for (int k = 0; k < pc_steps[c]; k++) begin
        step = pc_first[c] + k;
        half = (ps_kind[step] == ST_HALF_RESTART);
        case (ps_kind[step])
          ST_RESTART: begin
            run_checks();
            idle(2);
            acquire();
          end
          ST_DROPOUT: begin
            run_checks();
            drv_mode = DRV_HOLD;
            wait_events(pc_dropout[c]);
            expect_verdict(cyc, V_DROP_ACQ, $sformatf(
                           "%s: %0d counted events, dropout", name, pc_dropout[c]));
            idle(2);
            drv_mode = DRV_NORMAL;
          end
          default: begin
            // ST_HALF_RESTART: half a window that qualifies, then restart.
            push_judged(w, code, half ? WK_INNER : ps_kind[step], ps_verdict[step], name,
                        ps_note[step], ps_flags[step], half ? w / 2 : w);
            if (half) begin
              run_checks();
              acquire();
            end
          end
        endcase
      end
      run_checks();
      end_case();
    end
  endtask

  // The window before ("Lock detection"): from kp 4 a qualifying window past the span gives lock
  // only when the window judged before it since the same acquisition restart qualified too; that
  // one may be a pull-in window, and the first window after a restart has none. Up to kp 3 one
  // qualifying window past the span gives lock. Lock count W - 2 throughout.
  task automatic run_two_windows;
    int          w;
    int          kp;
    int          rotation;
    int          n_fail;
    int          n_pass;
    int          kp_list    [0:3];
    int          one_list   [0:2];
    int          n_pull;
    logic  [2:0] code;
    logic        used;
    int          n_list;
    int          n_families;
    int          n_windows;
    int          n_variants;
    int          n_sides;
    string       name;
    // Loop bounds held in variables: a Verilator build unrolls a loop with constant bounds.
    n_families = 2;
    n_windows  = 4;
    n_variants = 5;
    n_sides    = 2;
    plan_cases = 0;
    plan_steps = 0;
    rotation   = 0;
    // Past the span: a window that fails by each term in turn, then a qualifying window (no lock:
    // the window before did not qualify), then another (lock); kp 4 at W = 16, 32 and 64, kp 5 at
    // 16, 32 and 128, kp 6 at 16 and 64, kp 15 at 16.
    kp_list    = '{4, 5, 6, 15};
    n_list     = 4;
    for (int k = 0; k < n_list; k++) begin
      kp = kp_list[k];
      for (int family = 0; family < n_families; family++) begin
        kind_lists(family == 1, kp, n_fail, n_pass);
        for (int wsel = 0; wsel < n_windows; wsel++) begin
          case (kp)
            4:       used = (wsel != 3);
            5:       used = (wsel != 2);
            6:       used = ((wsel % 2) == 0);
            default: used = (wsel == 0);
          endcase
          if (!used) continue;
          w = window_of(2'(wsel));
          for (int f = 0; f < n_fail; f++) begin
            code = pick_code(family == 1, rotation);
            name = $sformatf("two windows %s kp %0d W %0d, the window before fails",
                             code_name(code), kp, w);
            plan_case(name, code, kp, wsel, 0, 128, LEAD_IN);
            plan_step(WK_SHORT_COUNT + f, V_NONE, "past the span: no lock", 0);
            plan_step(WK_INNER + rotation % n_pass, V_NONE,
                      "past the span, the window before did not qualify: no lock", 0);
            plan_step(WK_INNER + (rotation + 1) % n_pass, V_LOCK,
                      "the window before qualified too: lock", 0);
            rotation = rotation + 1;
          end
        end
      end
    end
    // A pull-in window as the window before: at W = 16 the second pull-in window, at W = 32 the
    // first. Variant 0: it qualifies (an earlier one at W = 16 fails), and the first window past
    // the span locks. Variant 1: it fails (an earlier one qualifies), no lock from the first past
    // the span, lock from the next.
    n_list = 2;
    for (int k = 0; k < n_list; k++) begin
      kp = kp_list[k];
      for (int family = 0; family < n_families; family++) begin
        kind_lists(family == 1, kp, n_fail, n_pass);
        for (int wsel = 0; wsel < n_windows / 2; wsel++) begin
          w      = window_of(2'(wsel));
          n_pull = pull_in_windows(w);
          for (int variant = 0; variant < n_sides; variant++) begin
            code = pick_code(family == 1, rotation);
            name = $sformatf(
                "two windows %s kp %0d W %0d, the pull-in window before %s",
                code_name(
                    code
                ),
                kp,
                w,
                (variant == 0) ? "qualifies" : "fails"
            );
            plan_case(name, code, kp, wsel, 0, 128, LEAD_NONE);
            for (int j = 0; j < n_pull; j++) begin
              if ((j == n_pull - 1) == (variant == 0))
                plan_step(WK_INNER + (rotation + j) % n_pass, V_NONE, $sformatf(
                          "pull-in window %0d: no lock", j + 1), 0);
              else
                plan_step(WK_SHORT_COUNT + (rotation + j) % n_fail, V_NONE, $sformatf(
                          "pull-in window %0d: no lock", j + 1), 0);
            end
            if (variant == 1)
              plan_step(WK_INNER + (rotation + 1) % n_pass, V_NONE,
                        "first past the span, the pull-in window before failed: no lock", 0);
            plan_step(WK_INNER + (rotation + 2) % n_pass, V_LOCK,
                      "past the span, the window before qualified: lock", 0);
            rotation = rotation + 1;
          end
        end
      end
    end
    // From W = 64 no pull-in window: the first window after the restart gives lock at kp 0 (read
    // as 1) and 3, none at kp 4 and 5 (no window judged before it), and the second then does.
    kp_list = '{0, 3, 4, 5};
    n_list  = 4;
    for (int wsel = 2; wsel < n_windows; wsel++) begin
      w = window_of(2'(wsel));
      for (int family = 0; family < n_families; family++) begin
        for (int k = 0; k < n_list; k++) begin
          kp = kp_list[k];
          kind_lists(family == 1, kp, n_fail, n_pass);
          code = pick_code(family == 1, rotation);
          name =
              $sformatf("first window after the restart %s kp %0d W %0d", code_name(code), kp, w);
          plan_case(name, code, kp, wsel, 0, 128, LEAD_NONE);
          if (kp >= KP_TWO_WINDOWS) begin
            plan_step(WK_INNER + rotation % n_pass, V_NONE, "none judged before it: no lock", 0);
            plan_step(WK_INNER + (rotation + 1) % n_pass, V_LOCK,
                      "the window before qualified: lock", 0);
          end else begin
            plan_step(WK_INNER + rotation % n_pass, V_LOCK, "one window up to kp 3: lock", 0);
          end
          rotation = rotation + 1;
        end
      end
    end
    // An acquisition restart between two qualifying windows (kp 4 at W = 64, kp 5 at W = 128): the
    // window after it has none before it. Variant 0: restart alone between them; 1: restart after
    // half a window; 2: restart in the judging clock of a window that would lock; 3: a dropout
    // while acquiring (D = 2); 4: a loss of lock by the unlock count (W/2).
    for (int wsel = 2; wsel < n_windows; wsel++) begin
      w  = window_of(2'(wsel));
      kp = (wsel == 2) ? 4 : 5;
      for (int family = 0; family < n_families; family++) begin
        kind_lists(family == 1, kp, n_fail, n_pass);
        for (int variant = 0; variant < n_variants; variant++) begin
          code = pick_code(family == 1, rotation);
          case (variant)
            0:       name = "restart between two qualifying windows";
            1:       name = "restart half a window after a qualifying window";
            2:       name = "restart in the judging clock of a window that would lock";
            3:       name = "dropout while acquiring after a qualifying window";
            default: name = "loss of lock, then a qualifying window";
          endcase
          name = $sformatf("%s %s kp %0d W %0d", name, code_name(code), kp, w);
          plan_case(name, code, kp, wsel, (variant == 4) ? w / 2 : 0, (variant == 3) ? 2 : 128,
                    LEAD_NONE);
          plan_step(WK_INNER + rotation % n_pass, V_NONE, "first window after the restart: no lock",
                    0);
          case (variant)
            0: plan_step(ST_RESTART, -1, "", 0);
            1: plan_step(ST_HALF_RESTART, -1, "", 0);
            2:
            plan_step(WK_INNER + (rotation + 1) % n_pass, V_RESTART,
                      "restart in its judging clock: no lock", F_RESTART_JUDGE);
            3: plan_step(ST_DROPOUT, -1, "", 0);
            default: begin
              plan_step(WK_INNER + (rotation + 1) % n_pass, V_LOCK,
                        "the window before qualified: lock", 0);
              plan_step(WK_BELOW_UNLOCK, V_LOSS, "in lock: loss", 0);
            end
          endcase
          plan_step(WK_INNER + (rotation + 2) % n_pass, V_NONE,
                    "first window since the acquisition restart: no lock", 0);
          plan_step(WK_INNER + (rotation + 3) % n_pass, V_LOCK, "the window before qualified: lock",
                    0);
          rotation = rotation + 1;
        end
      end
    end
    // Up to kp 3 one window: a qualifying window past the span after one that fails (the failing
    // term in turn) gives lock, at kp 3 for every W, at kp 0 (read as 1) and 2 at W = 32.
    one_list = '{3, 0, 2};
    n_list   = 3;
    for (int k = 0; k < n_list; k++) begin
      kp = one_list[k];
      for (int family = 0; family < n_families; family++) begin
        kind_lists(family == 1, kp, n_fail, n_pass);
        for (int wsel = 0; wsel < n_windows; wsel++) begin
          if (k > 0 && wsel != 1) continue;
          w = window_of(2'(wsel));
          code = pick_code(family == 1, rotation);
          name = $sformatf("one window %s kp %0d W %0d, the window before fails", code_name(code),
                           kp, w);
          plan_case(name, code, kp, wsel, 0, 128, LEAD_PULL_IN);
          plan_step(WK_SHORT_COUNT + rotation % n_fail, V_NONE, "past the span: no lock", 0);
          plan_step(WK_INNER + rotation % n_pass, V_LOCK,
                    "up to kp 3 the window before plays no part: lock", 0);
          rotation = rotation + 1;
        end
      end
    end
    run_plan();
  endtask

  // In-phase count at the lock count and one below it while acquiring; at the unlock count and
  // one below it in lock; counts of 0 and above W.
  task automatic run_counts;
    int          w;
    int          limit;
    int          count;
    int          n_in;
    int          list         [0:6];
    int          list_len;
    int          rotation;
    logic  [2:0] code;
    logic        ok;
    logic        short_pushed;
    string       name;
    rotation = 0;
    for (int family = 0; family < 2; family++) begin
      for (int wsel = 0; wsel < 4; wsel++) begin
        w = window_of(2'(wsel));
        if (family == 0) begin
          list     = '{0, 1, w / 2, w - 1, w, w + 1, 255};
          list_len = 7;
        end else begin
          list     = '{0, w / 2 + 2, 3 * w / 4, w - 1, w, w + 1, 0};
          list_len = 6;
        end
        for (int k = 0; k < list_len; k++) begin
          count    = list[k];
          code     = (family == 1) ? 3'(3 + rotation % 3) : 3'((rotation % 2 == 0) ? 0 : 6);
          rotation = rotation + 1;
          name     = $sformatf("lock count %0d %s W %0d", count, code_name(code), w);
          begin_case(name);
          set_ports(int'(code), 3 + rotation % 3, wsel, count, 0, 128);
          limit = mean_limit(family == 1, p_kp, w);
          acquire();
          push_lead_in(w, code, name, 1'b0);
          short_pushed = 1'b0;
          if (count >= 1 && count - 1 <= w) begin
            n_in = count - 1;
            make_window(w, code, n_in, inner_sum(w, n_in, limit), w, ok);
            push_window(w, V_NONE, $sformatf("%s: in phase %0d", name, n_in), 0, 0);
            short_pushed = 1'b1;
          end
          if (count <= w) begin
            n_in = (family == 1 && count == 0) ? w / 2 + 1 : count;
            // From kp 4 the window after one short of the count has no qualifying window
            // before it: no lock from it, lock from the next.
            if (short_pushed && two_windows(p_kp)) begin
              make_window(w, code, n_in, inner_sum(w, n_in, limit), w, ok);
              push_window(w, V_NONE, $sformatf(
                          "%s: in phase %0d, the window before short of the count (kp %0d)",
                          name,
                          n_in,
                          p_kp
                          ), 0, 0);
            end
            make_window(w, code, n_in, inner_sum(w, n_in, limit), w, ok);
            push_window(w, V_LOCK, $sformatf("%s: in phase %0d", name, n_in), 0, 0);
          end else begin
            make_window(w, code, w, inner_sum(w, w, limit), w, ok);
            push_window(w, V_NONE, $sformatf("%s: all %0d in phase, count above W", name, w), 0, 0);
          end
          run_checks();
          end_case();
        end
        // Unlock count, in lock: the error sum plays no part there, so it is taken beyond the
        // limit where the samples reach.
        list = '{0, 1, w / 2, w - 1, w, w + 1, 0};
        for (int k = 0; k < 6; k++) begin
          count    = list[k];
          code     = (family == 1) ? 3'(3 + rotation % 3) : 3'(rotation % 3);
          rotation = rotation + 1;
          name     = $sformatf("unlock count %0d %s W %0d", count, code_name(code), w);
          begin_case(name);
          set_ports(int'(code), 3, wsel, (family == 1) ? w / 2 + 1 : 0, count, 128);
          limit = mean_limit(family == 1, p_kp, w);
          acquire();
          push_pull_in(w, code, name);
          make_lockable(w, code, w);
          push_window(w, V_LOCK, $sformatf("%s: lock", name), 0, 0);
          if (count <= w) begin
            n_in = count;
            make_window(w, code, n_in, sum_feasible(w, n_in, limit + 3) ? limit + 3 : inner_sum(
                        w, n_in, limit), w, ok);
            push_window(w, V_KEEP, $sformatf("%s: in phase %0d", name, n_in), 0, 0);
          end
          if (count >= 1) begin
            n_in = (count - 1 > w) ? w : count - 1;
            make_window(w, code, n_in, sum_feasible(w, n_in, -limit - 3) ? -limit - 3 : inner_sum(
                        w, n_in, limit), w, ok);
            push_window(w, V_LOSS, $sformatf("%s: in phase %0d", name, n_in), 0, 0);
          end
          run_checks();
          end_case();
        end
      end
    end
  endtask

  // Bi-phase half-bit evidence at each bound and one transition short of it (the lead moves by
  // two per transition: it has the parity of W, so the nearest lead short of a bound is the bound
  // less 2). o: transitions out of phase.
  task automatic run_leads;
    int          w;
    int          limit;
    int          out_of_phase;
    int          bound;
    int          at_lead;
    int          short_lead;
    int          o_list       [0:3];
    string       o_what       [0:3];
    logic  [2:0] code;
    logic        ok;
    string       name;
    for (int code_index = 3; code_index < 6; code_index++) begin
      code = 3'(code_index);
      for (int wsel = 0; wsel < 4; wsel++) begin
        w      = window_of(2'(wsel));
        o_list = '{(w / 4 - 4) / 2, w / 8 - 1, w / 8, w / 4};
        o_what = '{"W/4 binds", "W/4 = 2o+2", "2o+2 binds, 2o = W/4", "2o+2 binds"};
        for (int k = 0; k < 4; k++) begin
          out_of_phase = o_list[k];
          bound = 2 * out_of_phase + 2;
          at_lead = (bound > w / 4) ? bound : w / 4;
          short_lead = at_lead - 2;
          // Acquiring: proven at the bound (lock), unproven one short (no lock).
          name = $sformatf("lead %s W %0d o %0d (%s)", code_name(code), w, out_of_phase, o_what[k]);
          begin_case({name, ": lock side"});
          set_ports(int'(code), 3, wsel, w - out_of_phase, 0, 128);
          limit = mean_limit(1'b1, p_kp, w);
          acquire();
          push_pull_in(w, code, name);
          make_window(w, code, w - out_of_phase, inner_sum(w, w - out_of_phase, limit), short_lead,
                      ok);
          push_window(w, V_NONE, $sformatf("%s: lead %0d, half unproven", name, short_lead), 0, 0);
          make_window(w, code, w - out_of_phase, inner_sum(w, w - out_of_phase, limit), at_lead,
                      ok);
          push_window(w, V_LOCK, $sformatf("%s: lead %0d, half proven", name, at_lead), 0, 0);
          run_checks();
          end_case();
          // Acquiring: half a bit off at the bound (flip), not one short (no flip); a flip
          // reads no sum; then lock.
          begin_case({name, ": flip side"});
          set_ports(int'(code), 3, wsel, w - out_of_phase, 0, 128);
          acquire();
          push_pull_in(w, code, name);
          make_window(w, code, w - out_of_phase, inner_sum(w, w - out_of_phase, limit), -short_lead,
                      ok);
          push_window(w, V_NONE, $sformatf("%s: lead %0d, not half a bit off", name, -short_lead),
                      0, 0);
          make_window(w, code, w - out_of_phase, sum_feasible(w, w - out_of_phase, limit
                      ) ? limit : inner_sum(w, w - out_of_phase, limit), -at_lead, ok);
          push_window(w, V_FLIP, $sformatf("%s: lead %0d, half a bit off", name, -at_lead), 0, 0);
          make_lockable(w, code, w);
          push_window(w, V_LOCK, $sformatf("%s: lock after the flip", name), 0, 0);
          run_checks();
          end_case();
          // In lock: short of a bound keeps lock, at it a loss (unlock count 0 in the first
          // arm: only the in-phase count is switched off by it).
          begin_case({name, ": in lock"});
          set_ports(int'(code), 3, wsel, w / 2 + 1, (k == 0) ? 0 : w - out_of_phase, 128);
          acquire();
          push_pull_in(w, code, name);
          make_lockable(w, code, w);
          push_window(w, V_LOCK, $sformatf("%s: lock", name), 0, 0);
          make_window(w, code, w - out_of_phase, inner_sum(w, w - out_of_phase, limit), -short_lead,
                      ok);
          push_window(w, V_KEEP, $sformatf("%s: in lock, lead %0d", name, -short_lead), 0, 0);
          make_window(w, code, w - out_of_phase, inner_sum(w, w - out_of_phase, limit), -at_lead,
                      ok);
          push_window(w, V_LOSS, $sformatf("%s: in lock, lead %0d", name, -at_lead), 0, 0);
          run_checks();
          end_case();
        end
        // Half a bit off without the in-phase count for lock: no flip.
        name = $sformatf("no flip without the in-phase count %s W %0d", code_name(code), w);
        begin_case(name);
        set_ports(int'(code), 3, wsel, w - 1, 0, 128);
        acquire();
        make_window(w, code, w - 2, 0, -w, ok);
        push_window(w, V_NONE, name, 0, 0);
        run_checks();
        end_case();
      end
    end
  endtask

  // Runs clocks until count counted events have passed without a transition since the last one
  // (or the last sampling edge); returns with the clock of the count-th just run.
  task automatic wait_events(input int count);
    int waited;
    waited = 0;
    while (ev_since_tr < count) begin
      cycle();
      waited = waited + 1;
      if (waited > WAIT_LIMIT) fail_watchdog("counted events not seen");
    end
  endtask

  // Runs clocks until count counted events have passed in clocks without a transition, whatever
  // restarts acquisition meanwhile.
  task automatic wait_bare_events(input int count);
    int seen;
    int waited;
    seen   = 0;
    waited = 0;
    while (seen < count) begin
      cycle();
      if (ev_seen && !emitted) seen = seen + 1;
      waited = waited + 1;
      if (waited > WAIT_LIMIT) fail_watchdog("counted events not seen");
    end
  endtask

  // restart high in the next counted event's clock, no transition there: the restart and the
  // event's count meet at one edge.
  task automatic restart_in_event_clock;
    logic ev_now;
    logic ev_next;
    int   waited;
    waited = 0;
    forever begin
      look(1'b0, ev_now, ev_next);
      if (ev_now) break;
      cycle();
      waited = waited + 1;
      if (waited > WAIT_LIMIT) fail_watchdog("no counted event for the restart");
    end
    restart_req = 1'b1;
    cycle();
  endtask

  // From the filler feed, the clock of a transition in a counted event's clock, then no
  // transitions: a run counted from there, its next counted event a cell away.
  task automatic start_run;
    int waited;
    drv_mode = DRV_ALIGN;
    waited   = 0;
    forever begin
      cycle();
      if (emitted && ev_seen) break;
      waited = waited + 1;
      if (waited > WAIT_LIMIT) fail_watchdog("no transition in a counted event's clock");
    end
    drv_mode = DRV_HOLD;
  endtask

  // One manual transition, in phase, in the always-carrying class, as soon as the spacing
  // allows and not in a counted event's clock (in_event: only in one).
  task automatic transition_now(input logic in_event);
    logic ev_now;
    logic ev_next;
    int   waited;
    waited = 0;
    forever begin
      look(1'b0, ev_now, ev_next);
      if (cyc - last_tr_cyc >= 2 && (in_event ? ev_now : !ev_now)) break;
      cycle();
      waited = waited + 1;
      if (waited > WAIT_LIMIT) fail_watchdog("no clock for a transition");
    end
    man_tr   = 1'b1;
    man_inph = 1'b1;
    man_err  = 8'd0;
    // The class that always carries one: mid-cell for Bi-phase-L, the boundary otherwise.
    man_mid  = (cf_code == BS_CODE_BIPHL);
    cycle();
  endtask

  // Dropouts at D - 1 and D counted events, in lock and while acquiring, for D = 256 (port 0), 1,
  // 2 and 128, on the mid event (NRZ-L, Bi-phase-M) and the wrap (Bi-phase-L); Bi-phase-S and
  // RNRZ-L at D = 1 and 2 only, to keep the run short.
  task automatic run_dropouts;
    int          d_list   [0:3];
    int          code_list[0:4];
    int          d_port;
    int          d_events;
    int          w;
    int          mark;
    logic  [2:0] code;
    string       name;
    d_list    = '{0, 1, 2, 128};
    code_list = '{0, 4, 3, 5, 6};
    w         = 64;
    for (int c = 0; c < 5; c++) begin
      for (int k = 0; k < 4; k++) begin
        code   = 3'(code_list[c]);
        d_port = d_list[k];
        if (c >= 3 && (d_port == 0 || d_port == 128)) continue;
        d_events = (d_port == 0) ? 256 : d_port;
        name     = $sformatf("dropout %0d (port %0d) %s", d_events, d_port, code_name(code));
        // In lock.
        begin_case({name, ", in lock"});
        set_ports(int'(code), 3, 2, w / 2 + 1, 1, d_port);
        drv_mode = DRV_ALIGN;
        acquire();
        make_lockable(w, code, w);
        push_window(w, V_LOCK, $sformatf("%s: lock", name), 0, 0);
        run_checks();
        start_run();
        // D - 1 events (for D = 1 none: a transition in every counted event's clock), then a
        // transition in the D-th event's clock: that event is not counted, lock held throughout.
        if (d_events == 1) for (int e = 0; e < 4; e++) transition_now(1'b1);
        else wait_events(d_events - 1);
        expect_verdict(cyc, V_KEEP, $sformatf("%s: %0d events, lock held", name, d_events - 1));
        transition_now(1'b1);
        expect_verdict(cyc, V_KEEP, $sformatf("%s: transition in the D-th event's clock", name));
        cycle();
        wait_events(d_events);
        expect_verdict(cyc, V_LOSS, $sformatf("%s: %0d events, loss", name, d_events));
        idle(2);
        drv_mode = DRV_NORMAL;
        end_case();
        // While acquiring.
        begin_case({name, ", acquiring"});
        set_ports(int'(code), 3, 2, w / 2 + 1, 1, d_port);
        drv_mode = DRV_HOLD;
        acquire();
        mark = dut_restart_cycles;
        if (d_events == 1) begin
          for (int e = 0; e < 4; e++) transition_now(1'b1);
        end else begin
          wait_events(d_events - 1);
          transition_now(1'b0);
        end
        checks = checks + 1;
        if (dut_restart_cycles != mark || stat_lock !== 1'b0)
          report_error($sformatf(
                       "%s: %0d events while acquiring restarted acquisition", name, d_events - 1));
        wait_events(d_events);
        expect_verdict(cyc, V_DROP_ACQ, $sformatf("%s: %0d events while acquiring", name, d_events
                       ));
        if (d_events <= 2) begin
          cycle();
          wait_events(d_events);
          expect_verdict(cyc, V_DROP_ACQ, $sformatf(
                         "%s: the next %0d events while acquiring", name, d_events));
        end
        idle(2);
        drv_mode = DRV_NORMAL;
        end_case();
        if (d_events > 2) continue;
        // restart in the D-th event's clock: the restart takes the edge, no dropout found there
        // (no loss counted, no second sampling edge after it).
        begin_case({name, ", restart in the D-th event's clock, in lock"});
        set_ports(int'(code), 3, 2, w / 2 + 1, 1, d_port);
        drv_mode = DRV_ALIGN;
        acquire();
        make_lockable(w, code, w);
        push_window(w, V_LOCK, $sformatf("%s: lock", name), 0, 0);
        run_checks();
        start_run();
        wait_events(d_events - 1);
        restart_in_event_clock();
        expect_verdict(cyc, V_RESTART, $sformatf(
                       "%s: restart in the D-th event's clock, in lock", name));
        idle(2);
        end_case();
        begin_case({name, ", restart in the D-th event's clock, acquiring"});
        set_ports(int'(code), 3, 2, w / 2 + 1, 1, d_port);
        drv_mode = DRV_HOLD;
        acquire();
        wait_events(d_events - 1);
        restart_in_event_clock();
        expect_verdict(cyc, V_RESTART, $sformatf(
                       "%s: restart in the D-th event's clock, acquiring", name));
        idle(2);
        drv_mode = DRV_NORMAL;
        end_case();
      end
    end
  endtask

  // restart in a judging clock: no lock, no loss, no flip from that window; restart in the W-th
  // transition's own clock (not counted) and in the clock before it (counted in the new window).
  task automatic run_restarts;
    int          w;
    int          limit;
    logic  [2:0] code;
    logic        ok;
    string       name;
    w = 64;
    for (int code_index = 0; code_index < 7; code_index++) begin
      code = 3'(code_index);
      name = $sformatf("restart %s", code_name(code));
      begin_case({name, ", acquiring"});
      set_ports(int'(code), 3, 2, w - 1, w / 2, 128);
      limit = mean_limit(is_biphase(code), 4'd3, w);
      acquire();
      make_lockable(w, code, w);
      push_window(w, V_RESTART, $sformatf(
                  "%s: at the judging clock of a window that would lock", name), F_RESTART_JUDGE,
                  0);
      make_lockable(w, code, w);
      push_window(w, V_LOCK, $sformatf("%s: then the next window locks", name), 0, 0);
      run_checks();
      end_case();
      begin_case({name, ", in lock"});
      set_ports(int'(code), 3, 2, w - 1, w / 2, 128);
      acquire();
      make_lockable(w, code, w);
      push_window(w, V_LOCK, $sformatf("%s: lock", name), 0, 0);
      make_lockable(w, code, w);
      push_window(w, V_RESTART, $sformatf(
                  "%s: at the judging clock of a window that keeps lock", name), F_RESTART_JUDGE,
                  0);
      make_lockable(w, code, w);
      push_window(w, V_LOCK, $sformatf("%s: lock again", name), 0, 0);
      make_window(w, code, w / 2 - 1, inner_sum(w, w / 2 - 1, limit), w, ok);
      push_window(w, V_RESTART, $sformatf(
                  "%s: at the judging clock of a window that loses lock", name), F_RESTART_JUDGE,
                  0);
      run_checks();
      end_case();
      if (is_biphase(code)) begin
        begin_case({name, ", half a bit off"});
        set_ports(int'(code), 3, 2, w - 1, w / 2, 128);
        acquire();
        make_window(w, code, w, 0, -w, ok);
        push_window(w, V_RESTART, $sformatf(
                    "%s: at the judging clock of a window half a bit off", name), F_RESTART_JUDGE,
                    0);
        make_lockable(w, code, w);
        push_window(w, V_LOCK, $sformatf("%s: then the next window locks", name), 0, 0);
        run_checks();
        end_case();
      end
      // The W-th transition in the restart's clock: not counted, the next W make the window.
      begin_case({name, ", restart with the W-th transition"});
      set_ports(int'(code), 3, 2, w - 1, w / 2, 128);
      acquire();
      make_lockable(w, code, w);
      push_window(w - 1, -1, "", 0, 0);
      run_checks();
      idle(2);
      man_tr      = 1'b1;
      man_inph    = 1'b1;
      man_mid     = (cf_code == BS_CODE_BIPHL);
      man_err     = 8'd0;
      restart_req = 1'b1;
      cycle();
      expect_verdict(cyc + 1, V_NONE, $sformatf("%s: no window judged", name));
      make_lockable(w, code, w);
      push_window(w, V_LOCK, $sformatf("%s: the next %0d transitions lock", name, w), 0, 0);
      run_checks();
      end_case();
      begin_case({name, ", restart in the clock before a transition"});
      set_ports(int'(code), 3, 2, w - 1, w / 2, 128);
      acquire();
      idle(3);
      restart_req = 1'b1;
      cycle();
      man_tr   = 1'b1;
      man_inph = 1'b1;
      man_mid  = (cf_code == BS_CODE_BIPHL);
      man_err  = 8'd0;
      cycle();
      make_lockable(w, code, w);
      push_window(w - 1, V_LOCK, $sformatf("%s: it counts, %0d more lock", name, w - 1), 0, 0);
      run_checks();
      end_case();
    end
  endtask

  // A dropout (D = 1) found at a window's judging edge: it overrides the lock while acquiring,
  // and in lock it is one loss whatever the window says.
  task automatic run_dropout_at_judge;
    int          w;
    int          limit;
    logic  [2:0] code;
    logic        ok;
    string       name;
    w = 64;
    for (int code_index = 0; code_index < 7; code_index++) begin
      code  = 3'(code_index);
      name  = $sformatf("dropout at the judging clock %s", code_name(code));
      limit = mean_limit(is_biphase(code), 4'd3, w);
      begin_case({name, ", acquiring"});
      set_ports(int'(code), 3, 2, w / 2 + 1, w / 2, 1);
      drv_mode = DRV_ALIGN;
      acquire();
      make_lockable(w, code, w);
      push_window(w, V_DROP_ACQ, $sformatf("%s: a window that would lock", name), F_BEFORE_EVENT,
                  F_AT_EVENT);
      make_lockable(w, code, w);
      push_window(w, V_LOCK, $sformatf("%s: the next window locks", name), 0, 0);
      run_checks();
      end_case();
      begin_case({name, ", in lock"});
      set_ports(int'(code), 3, 2, w / 2 + 1, w / 2, 1);
      acquire();
      make_lockable(w, code, w);
      push_window(w, V_LOCK, $sformatf("%s: lock", name), 0, 0);
      make_lockable(w, code, w);
      push_window(w, V_LOSS, $sformatf("%s: a window that keeps lock", name), F_BEFORE_EVENT,
                  F_AT_EVENT);
      make_lockable(w, code, w);
      push_window(w, V_LOCK, $sformatf("%s: lock again", name), 0, 0);
      make_window(w, code, w / 2 - 1, inner_sum(w, w / 2 - 1, limit), w, ok);
      push_window(w, V_LOSS, $sformatf("%s: a window that loses lock, one loss", name),
                  F_BEFORE_EVENT, F_AT_EVENT);
      run_checks();
      drv_mode = DRV_NORMAL;
      end_case();
    end
  endtask

  // stat_lock_losses saturates at 65,535: a loss at the ceiling leaves it there. Each loss is a
  // lock at the third window of 16 (lock count 0) and a dropout (D = 1) at the next bare event.
  task automatic run_saturation;
    int waited;
    begin_case("losses saturating at 65,535");
    // About 110 clocks a loss; the cycle limit moves with it.
    watchdog_limit = cyc + 65536 * 160;
    set_ports(0, 3, 0, 0, 0, 1);
    gap_extra = 0;
    acquire();
    while (m_losses != 16'hFFFF || !m_locked) begin
      drv_mode = DRV_ALIGN;
      for (int k = 0; k < 48; k++) push(1'b1, 1'b0, 0, -1, 0);
      run_checks();
      idle(2);
      if (!m_locked) report_error("bench: no lock on the way to the ceiling");
      if (m_losses == 16'hFFFF) break;
      drv_mode = DRV_HOLD;
      waited   = 0;
      while (m_locked) begin
        cycle();
        waited = waited + 1;
        if (waited > WAIT_LIMIT) fail_watchdog("no loss on the way to the ceiling");
      end
      idle(1);
      if (case_errors > 0) break;
    end
    drv_mode = DRV_HOLD;
    wait_events(1);
    expect_verdict(cyc, V_LOSS_CEILING, "a loss at 65,535 (the count stays there)");
    checks = checks + 1;
    if (stat_lock_losses !== 16'hFFFF)
      report_error($sformatf("losses at the ceiling: %0d, not 65535", stat_lock_losses));
    cycle();
    drv_mode  = DRV_NORMAL;
    gap_extra = 2;
    end_case();
  endtask

  task automatic run_limits;
    watchdog_limit = HARD_CYCLE_LIMIT;
    avoid_sampling = 1'b1;
    gap_min        = 2;
    gap_extra      = 2;
    drv_mode       = DRV_NORMAL;
    run_mean_limits();
    $display("INFO: mean limits done at clock %0d, %0d cases", cyc, cases_run);
    run_pull_in();
    $display("INFO: pull-in span done at clock %0d, %0d cases", cyc, cases_run);
    run_two_windows();
    $display("INFO: the window before (from kp 4) done at clock %0d, %0d cases", cyc, cases_run);
    run_counts();
    $display("INFO: lock and unlock counts done at clock %0d, %0d cases", cyc, cases_run);
    run_leads();
    $display("INFO: Bi-phase leads done at clock %0d, %0d cases", cyc, cases_run);
    run_dropouts();
    $display("INFO: dropouts done at clock %0d, %0d cases", cyc, cases_run);
    run_restarts();
    $display("INFO: restarts done at clock %0d, %0d cases", cyc, cases_run);
    run_dropout_at_judge();
    $display("INFO: dropout at the judging clock done at clock %0d, %0d cases", cyc, cases_run);
`ifdef VERILATOR
    run_saturation();
    $display("INFO: losses saturation done at clock %0d, %0d cases", cyc, cases_run);
`else
    $display(
        "INFO: not run in Icarus: stat_lock_losses saturating at 65,535 (about 7 million clocks; the Verilator run of bs_lock_limits makes it)");
`endif
  endtask

  // ---------------------------------------------------------------- bs_lock_random
  task automatic random_settings;
    int r;
    p_code   = 3'(urand(7, 0));
    r        = urand(9, 0);
    p_kp     = (r < 7) ? 4'(urand(6, 0)) : 4'(urand(15, 0));
    r        = urand(9, 0);
    p_window = (r < 4) ? 2'd0 : ((r < 7) ? 2'd1 : 2'(urand(3, 2)));
    r        = urand(9, 0);
    if (r < 6) p_lock = 8'((16 << p_window) - urand((16 << p_window) / 4, 0));
    else if (r < 8) p_lock = 8'(urand((16 << p_window) + 2, 0));
    else p_lock = 8'(urand(255, 0));
    r = urand(9, 0);
    if (r < 6) p_unlock = 8'(urand((16 << p_window) / 2 + 2, 0));
    else if (r < 9) p_unlock = 8'(urand((16 << p_window) + 2, 0));
    else p_unlock = 8'(urand(255, 0));
    r = urand(15, 0);
    case (r)
      0, 1:    p_dropout = 8'd1;
      2, 3, 4: p_dropout = 8'd2;
      5, 6:    p_dropout = 8'(urand(6, 3));
      7:       p_dropout = 8'd0;
      8:       p_dropout = 8'd255;
      default: p_dropout = 8'(urand(160, 7));
    endcase
    if (is_biphase((p_code == BS_CODE_RESERVED) ? BS_CODE_NRZL : p_code))
      p_inc = INC_FAST_BIPH - 32'(urand(32'h0800_0000, 0));
    else p_inc = INC_FAST_NRZ - 32'(urand(32'h1000_0000, 0));
  endtask

  // A window aimed at the rule's edges at the settings in force: one rule term near its edge and
  // the others met (three foci), every term met, or every term drawn on its own.
  task automatic random_window(output int w);
    int   limit;
    int   n_in;
    int   target;
    int   lead;
    int   bound;
    int   count;
    int   focus;
    int   r;
    logic ok;
    w     = window_of(cf_lock_window);
    limit = mean_limit(cf_biphase, cf_kp_shift, w);
    count = m_locked ? int'(cf_unlock_count) : int'(cf_lock_count);
    focus = urand(23, 0);
    // From kp 4, after a window that did not qualify, half the time one that does: an edge window
    // then follows a qualifying one often enough to be decisive.
    if (two_windows(cf_kp_shift) && !m_locked && !m_prev_ok && urand(1, 0) == 1) focus = 20;
    if (focus >= 20) begin
      // Every term met, so that from kp 4 qualifying windows come in pairs as well as alone.
      n_in = w - urand(w / 8, 0);
      if (count <= w && n_in < count) n_in = count;
      target = urand(limit, 0) - limit / 2;
      lead   = w;
    end else if (focus < 5) begin
      // The error sum within 2 of +-L, the in-phase count met, the half proven by a lead of W.
      n_in = w - urand(w / 8, 0);
      if (count <= w && n_in < count) n_in = count;
      target = ((urand(1, 0) == 1) ? limit : -limit) + urand(4, 0) - 2;
      lead   = w;
    end else if (focus < 9) begin
      // The in-phase count at the lock or unlock count or one below.
      n_in   = count - urand(1, 0);
      target = urand(limit, 0) - limit / 2;
      lead   = w;
    end else if (focus < 13) begin
      // A lead within 2 of +-W/4 or +-(2o+2), a few transitions out of phase.
      n_in  = w - urand(w / 4, 0);
      bound = 2 * (w - n_in) + 2;
      lead  = (urand(1, 0) == 1) ? w / 4 : bound;
      if (m_locked || urand(1, 0) == 1) lead = -lead;
      lead   = lead + 2 * (urand(2, 0) - 1);
      target = urand(limit, 0) - limit / 2;
    end else begin
      r = urand(9, 0);
      if (r < 4) n_in = count - urand(1, 0);
      else if (r < 7) n_in = w - urand(w / 8, 0);
      else n_in = urand(w, 0);
      r = urand(9, 0);
      if (r < 3) target = limit + urand(4, 0) - 2;
      else if (r < 6) target = -limit + urand(4, 0) - 2;
      else target = urand(2 * limit, 0) - limit;
      r = urand(6, 0);
      if (r < 2) lead = w;
      else if (r < 3) lead = -w;
      else lead = 2 * urand(w, 0) - w;
    end
    if (n_in < 0) n_in = 0;
    if (n_in > w) n_in = w;
    if (lead > w) lead = w;
    if (lead < -w) lead = -w;
    // A sum out of the samples' reach becomes the nearest they give.
    make_window(w, cf_code, n_in, nearest_sum(w, n_in, target), lead, ok);
    if (!ok) report_error("bench: random window not built");
  endtask

  task automatic run_random;
    int   w;
    int   r;
    int   last_flags;
    int   before_last;
    int   events;
    int   partial;
    logic reset_in_lock;
    watchdog_limit = RANDOM_CYCLES + 200000;
    avoid_sampling = 1'b0;
    gap_min        = 2;
    gap_extra      = 6;
    begin_case("random");
    random_settings();
    acquire();
    while (cyc < RANDOM_CYCLES) begin
      // Ports change between sampling edges; only a sampling edge takes them.
      if (urand(3, 0) == 0) random_settings();
      r = urand(99, 0);
      if (r < 8) begin
        random_settings();
        acquire();
      end else if (r < 10 && (m_locked || urand(3, 0) == 0)) begin
        reset_in_lock = m_locked;
        random_settings();
        reset_pulse(urand(3, 1));
        if (reset_in_lock) cl_count[22]++;
      end else if (r < 17) begin
        // A run without transitions near the dropout count, closed by a transition in or out of
        // a counted event's clock.
        drv_mode = DRV_HOLD;
        events   = int'(cf_dropout_bits) - 2 + urand(3, 0);
        if (events < 0) events = 0;
        if (events > 0) wait_bare_events(events);
        if (urand(3, 0) == 0) restart_in_event_clock();
        else transition_now(urand(1, 0) == 1);
      end else if (r < 20) begin
        // Part of a window, then a restart at a random clock near its last transition.
        drv_mode = (urand(1, 0) == 1) ? DRV_ALIGN : DRV_NORMAL;
        random_window(w);
        partial = urand(w - 1, 1);
        push_window(partial, -1, "", 0, 0);
        run_checks();
        r = urand(3, 0);
        if (r > 0) idle(r - 1);
        restart_req = 1'b1;
        if (urand(1, 0) == 1) begin
          man_tr   = 1'b1;
          man_inph = 1'(urand32());
          man_mid  = 1'(urand32());
          man_err  = 8'(urand32());
        end
        cycle();
      end else begin
        r = urand(9, 0);
        if (cf_dropout_bits <= 9'd2) drv_mode = (r < 9) ? DRV_ALIGN : DRV_NORMAL;
        else drv_mode = (r < 2) ? DRV_ALIGN : DRV_NORMAL;
        random_window(w);
        last_flags  = 0;
        before_last = 0;
        r           = urand(19, 0);
        if (r == 0) last_flags = F_RESTART_JUDGE;
        else if (r < 5 && drv_mode == DRV_ALIGN && cf_dropout_bits == 9'd1) begin
          last_flags  = F_BEFORE_EVENT;
          before_last = F_AT_EVENT;
        end
        push_window(w, -1, "", last_flags, before_last);
        run_checks();
        idle(2);
      end
    end
    drv_mode = DRV_NORMAL;
    idle(4);
    end_case();
    for (int k = 0; k < CL_N; k++) begin
      $display("INFO: reached %-58s %0d", cl_name[k], cl_count[k]);
      checks = checks + 1;
      if (cl_count[k] == 0) begin
        errors = errors + 1;
        $display("ERROR: boundary class never reached: %s", cl_name[k]);
      end
    end
    $display("INFO: %0d half-bit flips applied by the bench NCO; %0d clocks of random stimulus",
             nco_flips, RANDOM_CYCLES);
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    cl_name = '{
        "sum within 2 of +L, NRZ (decisive)",
        "sum within 2 of -L, NRZ (decisive)",
        "sum within 2 of +L, Bi-phase (decisive)",
        "sum within 2 of -L, Bi-phase (decisive)",
        "in phase at the lock count or one below (decisive)",
        "in phase at the unlock count or one below, in lock",
        "lead within 2 of +W/4 (decisive)",
        "lead within 2 of +(2o+2) (decisive)",
        "lead within 2 of -W/4, count met, acquiring",
        "lead within 2 of -(2o+2), count met, acquiring",
        "lead within 2 of -W/4 or -(2o+2), in lock",
        "window judged with 32 counted, otherwise lockable",
        "first window past the span, lockable",
        "transition after exactly D-1 counted events",
        "dropout in lock",
        "dropout while acquiring",
        "transition in the D-th counted event's clock",
        "restart in a judging clock",
        "dropout found at a judging edge",
        "lock",
        "flip request",
        "loss by a window",
        "reset in lock",
        "restart in lock",
        "restart in the D-th counted event's clock",
        "kp >= 4: qualifying past the span, the window before not (no lock)",
        "kp >= 4: qualifying past the span, the window before too (lock)",
        "kp >= 4: first past the span, a qualifying pull-in window before",
        "kp >= 4: qualifying past the span, first since the restart",
        "kp <= 3: qualifying past the span, the window before not (lock)"
    };
    for (int k = 0; k < CL_N; k++) cl_count[k] = 0;
    clk                = 1'b0;
    rst_n              = 1'b0;
    restart            = 1'b0;
    lf_tr_valid        = 1'b0;
    lf_tr_inphase      = 1'b0;
    lf_tr_mid          = 1'b0;
    lf_tr_err          = 8'd0;
    nc_wrap            = 1'b0;
    nc_mid             = 1'b0;
    errors             = 0;
    checks             = 0;
    cyc                = 0;
    watchdog_limit     = HARD_CYCLE_LIMIT;
    case_name          = "reset";
    case_errors        = 0;
    cases_run          = 0;
    cases_failed       = 0;
    cases_skipped      = 0;
    mismatches         = 0;
    q_head             = 0;
    q_count            = 0;
    drv_mode           = DRV_NORMAL;
    gap_min            = 2;
    gap_extra          = 4;
    next_gap           = 2;
    last_tr_cyc        = -8;
    restart_at         = -1;
    restart_req        = 1'b0;
    man_tr             = 1'b0;
    man_inph           = 1'b0;
    man_mid            = 1'b0;
    man_err            = 8'd0;
    exp_count          = 0;
    exp_next           = 32'h7FFF_FFFF;
    nco_flips          = 0;
    dut_restart_cycles = 0;
    ev_since_tr        = 0;
    avoid_sampling     = 1'b1;
    set_ports(0, 3, 1, 26, 16, 128);
    config_reset();
    nco_reset();
    model_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "bs_lock_limits";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO: test %s seed %0d", test_name, seed);
    void'($urandom(seed));
    rng_state = $urandom | 32'd1;
    repeat (2) @(negedge clk);
    reset_pulse(2);
    if (test_name == "bs_lock_limits") run_limits();
    else if (test_name == "bs_lock_random") run_random();
    else begin
      $display("RESULT: FAIL %s unknown test", test_name);
      $fatal(1);
    end
    $display(
        "INFO: %0d clocks, %0d checks, %0d cases (%0d failed, %0d skipped), %0d output mismatches, %0d errors",
        cyc, checks, cases_run, cases_failed, cases_skipped, mismatches, errors);
    if (errors == 0) begin
      $display("RESULT: PASS %s", test_name);
      $finish;
    end else begin
      $display("RESULT: FAIL %s %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
