// tb_pcm_bit_sync.sv: self-checking top-level testbench of pcm_bit_sync; +test=<bs_ test>,
// +seed=<n>. The line generator codes its own data in its own time base (1 ps units, asynchronous
// to clk); the scoreboard aligns the output bits to it once per lock and checks every bit; each
// test measures its targets (PERF lines). Inside the design it reads only the top level's lk_flip
// (the flip request), which bs_ambiguity_stray counts and bs_restart and bs_flip_edges time.
// verilator coverage_off
module tb_pcm_bit_sync;
  // Real arithmetic on integer settings and delays that may come out zero are intended.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off REALCVT */
  /* verilator lint_off ZERODLY */

  localparam real CLK_PS = 20000.0;
  localparam real TWO32 = 4294967296.0;
  localparam real F_CLK = 50.0e6;
  // Targets: lock within this many bit times of the first bit of random data.
  localparam integer LOCK_LIMIT = 256;
  // Output bits skipped after lock before the alignment window (the derandomizer's 15 stages and
  // the one-cell delay of Bi-phase-M and -S), and the largest lag of the output behind the line.
  localparam integer SETTLE_BITS = 16;
  localparam integer LAG_LIMIT = 5;
  // Depth of the line generator's record of bit starts and data.
  localparam integer GEN_RING = 65536;
  // Defaults of the specification's test plan.
  localparam [3:0] KP_DEFAULT = 4'd3;
  localparam [3:0] KI_DEFAULT = 4'd8;
  localparam [1:0] WINDOW_DEFAULT = 2'd1;
  localparam [7:0] LOCK_COUNT_DEFAULT = 8'd26;
  localparam [7:0] UNLOCK_COUNT_DEFAULT = 8'd16;
  localparam [7:0] DROPOUT_DEFAULT = 8'd128;
  localparam integer CODE_NRZL = 0;
  localparam integer CODE_NRZM = 1;
  localparam integer CODE_NRZS = 2;
  localparam integer CODE_BIPHL = 3;
  localparam integer CODE_BIPHM = 4;
  localparam integer CODE_BIPHS = 5;
  localparam integer CODE_RNRZL = 6;
`ifdef VERILATOR
  localparam integer LONG_RUN = 1;
`else
  localparam integer LONG_RUN = 0;
`endif

  // ---------------------------------------------------------------- ports
  reg         clk;
  reg         rst_n;
  reg         restart;
  reg  [ 2:0] cfg_line_code;
  reg  [31:0] cfg_nco_inc;
  reg  [ 3:0] cfg_kp_shift;
  reg  [ 3:0] cfg_ki_shift;
  reg  [ 1:0] cfg_lock_window;
  reg  [ 7:0] cfg_lock_count;
  reg  [ 7:0] cfg_unlock_count;
  reg  [ 7:0] cfg_dropout_bits;
  wire        line;
  wire [31:0] exp_count;
  wire        exp_bit;
  wire        out_strobe;
  wire        out_bit;
  wire        out_clk;
  wire        out_data;
  wire        stat_lock;
  wire [15:0] stat_lock_losses;
  wire [31:0] stat_freq_offset;

  bs_line_gen u_gen (
      .line     (line),
      .exp_count(exp_count),
      .exp_bit  (exp_bit)
  );

  pcm_bit_sync u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .line_in         (line),
      .restart         (restart),
      .cfg_line_code   (cfg_line_code),
      .cfg_nco_inc     (cfg_nco_inc),
      .cfg_kp_shift    (cfg_kp_shift),
      .cfg_ki_shift    (cfg_ki_shift),
      .cfg_lock_window (cfg_lock_window),
      .cfg_lock_count  (cfg_lock_count),
      .cfg_unlock_count(cfg_unlock_count),
      .cfg_dropout_bits(cfg_dropout_bits),
      .out_strobe      (out_strobe),
      .out_bit         (out_bit),
      .out_clk         (out_clk),
      .out_data        (out_data),
      .stat_lock       (stat_lock),
      .stat_lock_losses(stat_lock_losses),
      .stat_freq_offset(stat_freq_offset)
  );

  bs_scoreboard u_sb (
      .clk       (clk),
      .rst_n     (rst_n),
      .exp_count (exp_count),
      .exp_bit   (exp_bit),
      .bit_strobe(out_strobe),
      .bit_value (out_bit),
      .lock      (stat_lock)
  );

  // ---------------------------------------------------------------- testbench state
  string         tb_test;
  integer        tb_seed;
  integer        tb_cycle;
  integer        tb_cycle_limit;
  reg            tb_finished;
  reg     [31:0] tb_rng;
  // The case in progress: line code, programmed increment, line bit period, offset.
  integer        tb_code;
  reg     [31:0] tb_inc;
  real           tb_bit_ps;
  real           tb_offset;
  real           tb_first_ps;  // ideal start of the first bit of the case's random data
  real           tb_lock_ps;  // time of the last lock rise, -1 before one
  real           tb_fall_ps;  // time of the last lock fall
  real           tb_lock_bits;  // lock time of the case, in bit times
  integer        tb_lock_rises;
  integer        tb_lock_falls;
  reg            tb_lock_prev;
  integer        tb_cases;
  reg            tb_loss_watch;
  integer        tb_loss_prev;
  integer        tb_loss_bad;
  reg     [31:0] tb_inc_line;  // nonzero: the increment the line's rate is taken from (a clamp)
  reg            tb_prefix;  // the next case starts with a dense run (Bi-phase-L: all ones)
  integer        tb_total_checked;
  real           tb_worst_lock;
  // Regenerated clock monitor (bs_outclk): phase lengths, data stability, rises per strobe.
  reg            oc_on;
  integer        oc_high;
  integer        oc_low;
  integer        oc_min_high;
  integer        oc_min_low;
  integer        oc_since_data;  // clocks since out_data last changed
  integer        oc_min_setup;
  integer        oc_min_hold;
  integer        oc_rises;
  integer        oc_strobes;
  integer        oc_bad_bits;
  integer        oc_hold_pending;  // clocks since the last rise, while its hold is watched
  reg            oc_clk_prev;
  reg            oc_data_prev;
  reg            oc_strobe_bit;
  // Output-strobe monitor (bs_lock_edges, bs_freq_clamp): out_bit and out_data change only with
  // out_strobe.
  reg            sm_on;
  integer        sm_bad;
  reg            sm_bit_prev;
  reg            sm_data_prev;
  // Frequency-term monitor (bs_freq_clamp): the clamp +-inc/64 and the extremes reached.
  reg            fc_on;
  integer        fc_limit;
  integer        fc_beyond;
  integer        fc_max;
  integer        fc_min;
  // Output signature (bs_config_edges): every out_strobe's clock, out_bit, stat_lock and
  // stat_freq_offset folded into one word, over a set number of clocks from the reset release.
  reg            sg_on;
  integer        sg_start;
  integer        sg_cycles;
  reg     [31:0] sg_hash;
  // Frequency-term step monitor (bs_config_edges): the largest change between two clocks.
  reg            fs_on;
  integer        fs_prev;
  integer        fs_max_step;
  integer        fs_updates;
  // Timed bit monitor (bs_codes, bs_ambiguity_stray, bs_settled_lock, bs_biphase_margin,
  // bs_kp_steps, bs_wide_window): every out_bit while stat_lock is 1, matched by its time alone to
  // the generated bit it must be, so that a decode half a bit off or an output a cell late counts as
  // wrong bits.
  reg            tm_on;
  integer        tm_lag_bits;  // bit times from a cell's start to its strobe, less 5 clocks
  integer        tm_checked;
  integer        tm_wrong;  // wrong value, or no generated bit due at the strobe's time
  integer        tm_off;  // of those: no generated bit due
  integer        tm_skips;  // a bit repeated or left out between two checked strobes
  integer        tm_last;  // generated bit of the last checked strobe, -1 after a lock fall
  real           tm_worst;  // largest distance of a matched strobe from its due time, in clocks
  real           tm_window_bits;  // match window in bits; no bit due within it is a wrong bit
  // Lock and flip monitor (bs_ambiguity_stray): clocks with stat_lock 1 and half-bit flip
  // requests (the top level's lk_flip) while watched.
  reg            fl_on;
  integer        fl_lock_clocks;
  integer        fl_flips;
  // Regenerated clock after a restart (bs_restart): each out_clk phase in clocks between the edges
  // that set its two changes, from the outputs before each edge. A change is set two edges after
  // its cell event ("Outputs and timing"); a flip makes its event two edges after the event before
  // it ("NCO and bit timing"), so a phase of 2 clocks or less that closes at an event at or after
  // the restart's edge is a flip applied in the new acquisition.
  reg            rp_on;
  integer        rp_edge;  // clk edges since time 0
  integer        rp_restart_edge;  // the edge at which restart was high
  integer        rp_change_edge;  // the edge whose outputs first showed the last out_clk change
  reg            rp_clk_prev;
  integer        rp_phases;  // phases closed by a change set at or after the restart's edge
  integer        rp_min_phase;
  integer        rp_flips;  // phases of 2 clocks or less closed at an event from the restart on
  integer        rp_print_left;
  // Line change tracker (bs_dropout_idle): time of the line's last change, the reference from
  // which a still line's dropout is due ("Lock detection").
  real           lc_last_ps;

  function [31:0] tb_next(input [31:0] state);
    reg [31:0] value;
    value   = state;
    value   = value ^ (value << 13);
    value   = value ^ (value >> 17);
    value   = value ^ (value << 5);
    tb_next = value;
  endfunction

  function integer tb_below(input integer limit);
    tb_rng = tb_next(tb_rng);
    if (limit < 1) tb_below = 0;
    else tb_below = {1'b0, tb_rng[30:0]} % limit;
  endfunction

  function real tb_uniform(input integer dummy);
    tb_rng     = tb_next(tb_rng);
    tb_uniform = $itor({1'b0, tb_rng[30:0]}) / 2147483648.0;
  endfunction

  task automatic tb_fail(input string reason);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: FAIL %s %s", tb_test, reason);
      $fatal(1);
    end
  endtask

  function string code_name(input integer code);
    case (code)
      CODE_NRZL:  code_name = "NRZ-L";
      CODE_NRZM:  code_name = "NRZ-M";
      CODE_NRZS:  code_name = "NRZ-S";
      CODE_BIPHL: code_name = "Bi-phase-L";
      CODE_BIPHM: code_name = "Bi-phase-M";
      CODE_BIPHS: code_name = "Bi-phase-S";
      CODE_RNRZL: code_name = "RNRZ-L";
      default:    code_name = "code7";
    endcase
  endfunction

  function integer is_biphase(input integer code);
    is_biphase = (code == CODE_BIPHL || code == CODE_BIPHM || code == CODE_BIPHS) ? 1 : 0;
  endfunction

  // Increment of a rate given in clocks per bit: 2^32 / clocks, rounded.
  function [31:0] inc_of_clocks(input real clocks);
    real value;
    value         = TWO32 / clocks + 0.5;
    inc_of_clocks = $rtoi(value);
  endfunction

  function [31:0] inc_of_rate(input real bps);
    inc_of_rate = inc_of_clocks(F_CLK / bps);
  endfunction

  // The fastest rate of a code, in clocks per bit (f_clk/8, f_clk/16).
  function real fastest_clocks(input integer code);
    fastest_clocks = (is_biphase(code) != 0) ? 16.0 : 8.0;
  endfunction

  // ---------------------------------------------------------------- clock, watchdog, monitors
  initial clk = 1'b0;
  always #(CLK_PS / 2.0) clk = ~clk;

  always @(posedge clk) begin
    tb_cycle = tb_cycle + 1;
    if (tb_cycle > tb_cycle_limit && !tb_finished) begin
      $display("ERROR: cycle %0d: test cycle limit %0d reached", tb_cycle, tb_cycle_limit);
      tb_fail("watchdog");
    end
  end

  // Every step of the loss counter while it is watched.
  always @(posedge clk) begin : loss_monitor
    if (tb_loss_watch) begin
      if (stat_lock_losses < tb_loss_prev || stat_lock_losses > tb_loss_prev + 1)
        tb_loss_bad = tb_loss_bad + 1;
      tb_loss_prev = stat_lock_losses;
    end
  end

  always @(posedge clk) begin : lock_monitor
    if (stat_lock && !tb_lock_prev) begin
      tb_lock_ps    = $realtime;
      tb_lock_rises = tb_lock_rises + 1;
    end
    if (!stat_lock && tb_lock_prev) begin
      tb_fall_ps    = $realtime;
      tb_lock_falls = tb_lock_falls + 1;
    end
    tb_lock_prev = stat_lock;
  end

  // The regenerated clock and data as the frame synchronizer sees them: outputs before each edge.
  always @(posedge clk) begin : outclk_monitor
    if (!rst_n || !oc_on) begin
      oc_high         = 0;
      oc_low          = 0;
      oc_since_data   = 0;
      oc_hold_pending = -1;
      oc_clk_prev     = out_clk;
      oc_data_prev    = out_data;
    end else begin
      if (out_data != oc_data_prev) begin
        if (oc_hold_pending >= 0 && oc_hold_pending < oc_min_hold) oc_min_hold = oc_hold_pending;
        oc_hold_pending = -1;
        oc_since_data   = 0;
      end
      if (out_clk && !oc_clk_prev) begin
        if (oc_low > 0 && oc_low < oc_min_low) oc_min_low = oc_low;
        if (oc_since_data < oc_min_setup) oc_min_setup = oc_since_data;
        oc_rises = oc_rises + 1;
        if (out_data != oc_strobe_bit) oc_bad_bits = oc_bad_bits + 1;
        oc_hold_pending = 0;
        oc_low          = 0;
      end
      if (!out_clk && oc_clk_prev) begin
        if (oc_high > 0 && oc_high < oc_min_high) oc_min_high = oc_high;
        oc_high = 0;
      end
      if (out_strobe) begin
        oc_strobes    = oc_strobes + 1;
        oc_strobe_bit = out_bit;
      end
      if (out_clk) oc_high = oc_high + 1;
      else oc_low = oc_low + 1;
      oc_since_data = oc_since_data + 1;
      if (oc_hold_pending >= 0) oc_hold_pending = oc_hold_pending + 1;
      oc_clk_prev  = out_clk;
      oc_data_prev = out_data;
    end
  end

  // The outputs before each edge: a change of out_bit or out_data comes with out_strobe high.
  always @(posedge clk) begin : strobe_monitor
    if (rst_n && sm_on && !out_strobe && (out_bit != sm_bit_prev || out_data != sm_data_prev)) begin
      sm_bad = sm_bad + 1;
      if (sm_bad <= 4)
        $display("ERROR: cycle %0d: out_bit or out_data changed without out_strobe", tb_cycle);
    end
    sm_bit_prev  = out_bit;
    sm_data_prev = out_data;
  end

  // The frequency term at every clock against the clamp, limit = inc >> 6 of the programmed inc.
  always @(posedge clk) begin : freq_monitor
    integer value;
    if (rst_n && fc_on) begin
      value = $signed(stat_freq_offset);
      if (value > fc_limit || value < -fc_limit) begin
        fc_beyond = fc_beyond + 1;
        if (fc_beyond <= 4)
          $display(
              "ERROR: cycle %0d: frequency term %0d beyond the clamp +-%0d",
              tb_cycle,
              value,
              fc_limit
          );
      end
      if (value > fc_max) fc_max = value;
      if (value < fc_min) fc_min = value;
    end
  end

  always @(posedge clk) begin : signature_monitor
    if (rst_n && sg_on && out_strobe && tb_cycle - sg_start <= sg_cycles) begin
      sg_hash = tb_next(sg_hash ^ (tb_cycle - sg_start));
      sg_hash = tb_next(sg_hash ^ stat_freq_offset ^ {30'd0, stat_lock, out_bit});
    end
  end

  // The frequency term changes by -(e >>> s) per transition; a step to 0 is a clear (restart).
  always @(posedge clk) begin : freq_step_monitor
    integer value;
    integer step;
    if (rst_n && fs_on) begin
      value = $signed(stat_freq_offset);
      step  = (value > fs_prev) ? value - fs_prev : fs_prev - value;
      if (step != 0) fs_updates = fs_updates + 1;
      if (value != 0 && step > fs_max_step) fs_max_step = step;
      fs_prev = value;
    end
  end

  // Each strobe while locked, from the outputs before the edge (the strobe was set one edge
  // earlier): the bit of a cell that starts at s is due at s plus tm_lag_bits bit times plus about
  // 5 clocks, at most 2 clocks and the loop's phase error later ("Outputs and timing"). The
  // strobe takes the generated bit due nearest its time; none within tm_window_bits is a wrong bit.
  // The window is 1/4 bit, half the distance to a Bi-phase decode half a bit off; a test of the NRZ
  // codes, which have no half-bit decode, may widen it to 1/2 bit, as a strobe at 8 clocks a bit
  // can lie more than 1/4 bit from its due time.
  always @(posedge clk) begin : timed_monitor
    integer index;
    integer best;
    real    due_ps;
    real    distance_ps;
    real    best_ps;
    if (!rst_n || !tm_on || !stat_lock) begin
      tm_last = -1;
    end else if (out_strobe) begin
      due_ps  = $realtime - 6.0 * CLK_PS - $itor(tm_lag_bits) * tb_bit_ps;
      best    = -1;
      best_ps = 0.0;
      for (index = exp_count - 1; index >= 0 && index >= exp_count - 8; index = index - 1) begin
        distance_ps = due_ps - u_gen.gen_start_ps[index%GEN_RING];
        if (distance_ps < 0.0) distance_ps = -distance_ps;
        if (best < 0 || distance_ps < best_ps) begin
          best    = index;
          best_ps = distance_ps;
        end
      end
      tm_checked = tm_checked + 1;
      if (best < 0 || best_ps > tm_window_bits * tb_bit_ps) begin
        tm_off   = tm_off + 1;
        tm_wrong = tm_wrong + 1;
        if (tm_wrong <= 8)
          $display(
              "INFO: cycle %0d: strobe in lock with no bit due (nearest %0.2f bit away)",
              tb_cycle,
              best_ps / tb_bit_ps
          );
        tm_last = -1;
      end else begin
        if (best_ps / CLK_PS > tm_worst) tm_worst = best_ps / CLK_PS;
        if (u_gen.gen_data[best%GEN_RING] != out_bit) begin
          tm_wrong = tm_wrong + 1;
          if (tm_wrong <= 8)
            $display(
                "INFO: cycle %0d: out_bit %b in lock, generated bit %0d was %b",
                tb_cycle,
                out_bit,
                best,
                u_gen.gen_data[best%GEN_RING]
            );
        end
        if (tm_last >= 0 && best != tm_last + 1) tm_skips = tm_skips + 1;
        tm_last = best;
      end
    end
  end

  always @(posedge clk) begin : restart_phase_monitor
    integer length;
    rp_edge = rp_edge + 1;
    if (!rst_n) begin
      rp_change_edge = -1;
    end else if (out_clk != rp_clk_prev) begin
      // Set at the edge before this one, two edges after its cell event.
      length = rp_edge - rp_change_edge;
      if (rp_on && rp_change_edge >= 0 && rp_edge - 1 >= rp_restart_edge) begin
        rp_phases = rp_phases + 1;
        if (length < rp_min_phase) rp_min_phase = length;
        if (length <= 2 && rp_edge - 3 >= rp_restart_edge) begin
          rp_flips = rp_flips + 1;
          if (rp_print_left > 0) begin
            rp_print_left = rp_print_left - 1;
            $display(
                "INFO: cycle %0d: out_clk %s for %0d clock(s), closed by the event at edge %0d, restart at edge %0d",
                tb_cycle, out_clk ? "low" : "high", length, rp_edge - 3, rp_restart_edge);
          end
        end
      end
      rp_change_edge = rp_edge;
    end
    rp_clk_prev = out_clk;
  end

  always @(posedge clk) begin : flip_monitor
    if (rst_n && fl_on) begin
      if (stat_lock) fl_lock_clocks = fl_lock_clocks + 1;
      if (u_dut.lk_flip) fl_flips = fl_flips + 1;
    end
  end

  // The generator may finish a cell after the stop request and a run of equal bits may precede
  // it, so only the line itself tells when it last changed. Edge events, not @(line): a block on
  // @(line) whose body does not read line never ran on a change in the Verilator build.
  always @(posedge line or negedge line) begin : line_change_monitor
    lc_last_ps = $realtime;
  end

  // ---------------------------------------------------------------- case control
  task automatic set_defaults();
    restart          = 1'b0;
    cfg_kp_shift     = KP_DEFAULT;
    cfg_ki_shift     = KI_DEFAULT;
    cfg_lock_window  = WINDOW_DEFAULT;
    cfg_lock_count   = LOCK_COUNT_DEFAULT;
    cfg_unlock_count = UNLOCK_COUNT_DEFAULT;
    cfg_dropout_bits = DROPOUT_DEFAULT;
  endtask

  // Stops the line and lets the cell in progress finish.
  task automatic line_stop();
    real until_ps;
    u_gen.gen_on = 1'b0;
    until_ps     = $realtime + 1.25 * u_gen.gen_bit_ps + CLK_PS;
    while ($realtime < until_ps) @(posedge clk);
  endtask

  // The line's settings: code, bit period from the programmed increment and the offset, jitter
  // in bits, glitches in percent of cells.
  task automatic line_set(input integer code, input real offset, input real jitter,
                          input integer glitch_pct);
    tb_code              = code;
    tb_offset            = offset;
    tb_bit_ps            = TWO32 / $itor(tb_inc) * CLK_PS / (1.0 + offset);
    u_gen.gen_code       = code;
    u_gen.gen_bit_ps     = tb_bit_ps;
    u_gen.gen_jitter     = jitter;
    u_gen.gen_glitch_pct = glitch_pct;
  endtask

  // Starts the line at a random phase; its first bit is the reference of the lock time.
  task automatic line_start();
    u_gen.gen_start();
    tb_first_ps = u_gen.gen_next_ps;
    tb_lock_ps  = -1.0;
  endtask

  // A case from reset: the block's configuration (code, increment), the generator reseeded.
  task automatic case_begin(input integer cfg_code, input reg [31:0] inc, input integer line_code,
                            input real offset, input real jitter, input integer glitch_pct);
    u_sb.sb_stop();
    line_stop();
    rst_n = 1'b0;
    set_defaults();
    cfg_line_code = cfg_code[2:0];
    cfg_nco_inc   = inc;
    tb_inc        = (tb_inc_line != 32'd0) ? tb_inc_line : inc;
    tb_cases      = tb_cases + 1;
    u_gen.gen_reset(tb_seed * 7919 + tb_cases, 15'h7fff);
    line_set(line_code, offset, jitter, glitch_pct);
    if (tb_prefix) begin
      // Bi-phase-L repeats the bit before the run: ones.
      u_gen.exp_bit       = 1'b1;
      u_gen.gen_run_dense = 1'b1;
      u_gen.gen_run_left  = 200;
    end
    u_sb.sb_clear();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2 + tb_below(4)) @(negedge clk);
    u_sb.sb_arm(SETTLE_BITS);
    line_start();
  endtask

  // Waits for lock; fails past the limit of bit times from the first bit of random data.
  task automatic wait_lock(input integer limit_bits, input string what);
    real deadline_ps;
    deadline_ps = tb_first_ps + $itor(limit_bits + 1) * tb_bit_ps;
    while (!stat_lock && $realtime < deadline_ps && !tb_finished) @(posedge clk);
    if (!stat_lock) begin
      $display(
          "ERROR: %s: no lock within %0d bit times (%s, %0.1f clocks per bit, offset %0.2f %%)",
          what, limit_bits, code_name(tb_code), tb_bit_ps / CLK_PS, tb_offset * 100.0);
      tb_fail("no_lock");
    end
    tb_lock_bits = ($realtime - tb_first_ps) / tb_bit_ps;
    if (tb_lock_bits > $itor(limit_bits)) begin
      $display("ERROR: %s: lock after %0.1f bit times, limit %0d", what, tb_lock_bits, limit_bits);
      tb_fail("lock_late");
    end
    if (tb_lock_bits > tb_worst_lock) tb_worst_lock = tb_lock_bits;
  endtask

  // A restart pulse of one clock with the line running on: the scoreboard aligns afresh, and lock
  // must come within the limit of bit times from the clock after the restart.
  task automatic restart_and_lock(input integer limit_bits, input string what);
    @(negedge clk);
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    u_sb.sb_clear();
    u_sb.sb_arm(SETTLE_BITS);
    tb_first_ps = $realtime;
    wait_lock(limit_bits, what);
  endtask

  // Lets the line run for a number of generated bits.
  task automatic run_bits(input integer bits);
    integer target;
    target = exp_count + bits;
    // A loop on the clock, not a wait: every inlined wait is one more trigger that Verilator
    // evaluates at every step.
    while (exp_count < target && !tb_finished) @(posedge clk);
  endtask

  // Every check of the scoreboard since its last clear: aligned, no error, no slip, no loss of
  // lock while checking, the output not behind the line by more than the lag limit.
  task automatic check_clean(input string what);
    integer lag;
    @(posedge clk);
    lag = exp_count - (u_sb.sb_rx_count + u_sb.sb_offset);
    if (u_sb.sb_state != 4 || u_sb.sb_aligned == 0) begin
      $display("ERROR: %s: the output was never aligned to the line (scoreboard state %0d)", what,
               u_sb.sb_state);
      tb_fail("not_aligned");
    end
    if (u_sb.sb_errors != 0 || u_sb.sb_slips != 0 || u_sb.sb_lock_drops != 0) begin
      $display("ERROR: %s: %0d bit errors, %0d slips, %0d losses of lock in %0d bits", what,
               u_sb.sb_errors, u_sb.sb_slips, u_sb.sb_lock_drops, u_sb.sb_checked);
      tb_fail("bit_errors");
    end
    if (lag < 0 || lag > LAG_LIMIT) begin
      $display("ERROR: %s: the output is %0d bits behind the line (limit %0d)", what, lag,
               LAG_LIMIT);
      tb_fail("output_lag");
    end
    tb_total_checked = tb_total_checked + u_sb.sb_checked;
  endtask

  // The measured offset, stat_freq_offset / inc.
  function real freq_ratio(input integer dummy);
    freq_ratio = $itor($signed(stat_freq_offset)) / $itor(tb_inc);
  endfunction

  task automatic perf_line(input string what);
    $display(
        "PERF %s %s code=%0d clocks_per_bit=%0.2f offset=%0.3f%% jitter=%0.3f lock_bits=%0.1f (limit %0d) checked=%0d errors=%0d slips=%0d freq_term=%0.4f%% losses=%0d",
        tb_test, what, tb_code, tb_bit_ps / CLK_PS * (1.0 + tb_offset), tb_offset * 100.0,
        u_gen.gen_jitter, tb_lock_bits, LOCK_LIMIT, u_sb.sb_checked, u_sb.sb_errors, u_sb.sb_slips,
        freq_ratio(0) * 100.0, stat_lock_losses);
  endtask

  // One case from reset: lock within the limit, then the given number of bits checked.
  task automatic lock_and_check(input integer cfg_code, input reg [31:0] inc,
                                input integer line_code, input real offset, input real jitter,
                                input integer glitch_pct, input integer bits, input string what);
    case_begin(cfg_code, inc, line_code, offset, jitter, glitch_pct);
    wait_lock(LOCK_LIMIT, what);
    run_bits(bits);
    check_clean(what);
    perf_line(what);
  endtask

  // ---------------------------------------------------------------- tests
  // The timed monitor's lag and window for a line code ("Outputs and timing", "Decoding"): the bit
  // of a cell is due one bit time after the cell's start plus about 5 clocks, two bit times for
  // Bi-phase-M and -S, which decide bit n at the end of cell n+1. The window is 1/4 bit for
  // Bi-phase, half the distance to a decode half a bit off, and 1/2 bit for the NRZ codes and
  // RNRZ-L, which have no half-bit decode and whose strobes in lock at 8 clocks a bit can lie more
  // than 1/4 bit from their due time (the settings of bs_settled_lock and bs_kp_steps).
  task automatic timed_set(input integer code);
    tm_lag_bits    = (code == CODE_BIPHM || code == CODE_BIPHS) ? 2 : 1;
    tm_window_bits = (is_biphase(code) != 0) ? 0.25 : 0.5;
    tm_worst       = 0.0;
  endtask

  // One bs_codes case from reset: lock, then the bits checked twice: by the scoreboard, which takes
  // its alignment from the output, and by the timed monitor, which matches every strobe in lock to
  // the generated bit due at its time, so that an output a cell early or late shows as wrong bits. Every
  // cell gives one strobe, so the bits sent after lock give that many strobes in lock, less at most
  // one at each end.
  task automatic codes_case(input integer cfg_code, input reg [31:0] inc, input integer line_code,
                            input integer bits, input string what);
    integer checked_before;
    integer wrong_before;
    integer off_before;
    integer skips_before;
    integer checked;
    integer wrong;
    integer off;
    integer skips;
    tm_on = 1'b0;
    timed_set(line_code);
    case_begin(cfg_code, inc, line_code, 0.0, 0.0, 0);
    checked_before = tm_checked;
    wrong_before   = tm_wrong;
    off_before     = tm_off;
    skips_before   = tm_skips;
    tm_on          = 1'b1;
    wait_lock(LOCK_LIMIT, what);
    run_bits(bits);
    tm_on   = 1'b0;
    checked = tm_checked - checked_before;
    wrong   = tm_wrong - wrong_before;
    off     = tm_off - off_before;
    skips   = tm_skips - skips_before;
    check_clean(what);
    perf_line(what);
    $display(
        "PERF bs_codes timed code=%0d %s clocks_per_bit=%0.2f lag_bits=%0d strobes_checked_in_lock=%0d (at least %0d) wrong_in_lock=%0d no_bit_due=%0d repeated_or_skipped=%0d worst_strobe_distance=%0.2f_clocks (window %0.2f)",
        cfg_code, what, tb_bit_ps / CLK_PS, tm_lag_bits, checked, bits - 2, wrong, off, skips,
        tm_worst, tb_bit_ps / CLK_PS * tm_window_bits);
    if (checked < bits - 2) begin
      $display("ERROR: %s: %0d strobes in lock checked by their time, %0d bits sent", what,
               checked, bits);
      tb_fail("strobes_unchecked");
    end
    if (wrong != 0 || skips != 0) begin
      $display("ERROR: %s: %0d wrong and %0d repeated or skipped bits in lock by their time", what,
               wrong, skips);
      tb_fail("wrong_bits_in_lock");
    end
  endtask

  // All seven codes (and code 7, read as NRZ-L) at 8 (NRZ) or 16 (Bi-phase), 20 and 37.5 clocks
  // per bit, random data at the programmed rate; every strobe in lock also checked by its time.
  task automatic run_bs_codes();
    integer code;
    integer line_code;
    integer step;
    integer bits;
    real    clocks;
    bits = (LONG_RUN != 0) ? 2000 : 400;
    if (LONG_RUN == 0)
      $display(
          "INFO: Icarus checks %0d bits a case after lock, of the 2000 of the Verilator run; the rest left out for time",
          bits
      );
    for (code = 0; code < 8; code = code + 1) begin
      for (step = 0; step < 3; step = step + 1) begin
        clocks    = (step == 0) ? fastest_clocks(code % 7) : ((step == 1) ? 20.0 : 37.5);
        line_code = (code == 7) ? CODE_NRZL : code;
        codes_case(code, inc_of_clocks(clocks), line_code, bits, code_name(code));
      end
    end
    // Back to the bench's settings, so that nothing after the test reads with this test's.
    tm_lag_bits    = 1;
    tm_window_bits = 0.25;
  endtask

  // Every code at 1 kbps (Verilator only), 100 kbps, 1 Mbps and its fastest rate, +1 % offset.
  task automatic run_bs_rates();
    integer code;
    integer step;
    real    rate;
    if (LONG_RUN == 0)
      $display(
          "INFO: Icarus leaves out the 1 kbps step (50,000 clocks a bit) and runs no slower step in its place, and at 100 kbps checks 80 bits a case after lock, of the 300 of the Verilator run; left out for time"
      );
    for (code = 0; code < 7; code = code + 1) begin
      for (step = (LONG_RUN != 0) ? 0 : 1; step < 4; step = step + 1) begin
        case (step)
          0:       rate = 1.0e3;
          1:       rate = 1.0e5;
          2:       rate = 1.0e6;
          default: rate = F_CLK / fastest_clocks(code);
        endcase
        // At 1 kbps (and 100 kbps in Icarus) 80 bits after lock: the settle bits, the 32-bit
        // alignment window and 32 more checked one by one.
        lock_and_check(code, inc_of_rate(rate), code, 0.01, 0.0, 0,
                       (step == 0 || (step == 1 && LONG_RUN == 0)) ? 80 : 300, code_name(code));
      end
    end
  endtask

  // -1 %, then the rate stepped to +1 % while locked; the frequency term after 512 bits of lock.
  task automatic run_bs_offset();
    integer code;
    integer step;
    real    clocks;
    real    ratio;
    for (code = 0; code < 7; code = code + 1) begin
      for (step = 0; step < 2; step = step + 1) begin
        clocks = (step == 0) ? fastest_clocks(code) : 20.0;
        case_begin(code, inc_of_clocks(clocks), code, -0.01, 0.0, 0);
        wait_lock(LOCK_LIMIT, "offset -1%");
        run_bits(512);
        ratio = freq_ratio(0);
        perf_line("-1%");
        if (ratio < -0.0125 || ratio > -0.0075) begin
          $display("ERROR: %s at -1 %%: frequency term %0.4f %% of inc, not within 0.25 %%",
                   code_name(code), ratio * 100.0);
          tb_fail("freq_term");
        end
        // The step: the next cell on the line comes at +1 %.
        line_set(code, 0.01, 0.0, 0);
        run_bits(512);
        ratio = freq_ratio(0);
        check_clean("offset step -1% to +1%");
        perf_line("step_to_+1%");
        if (ratio < 0.0075 || ratio > 0.0125) begin
          $display("ERROR: %s after the step to +1 %%: frequency term %0.4f %% of inc", code_name(
                   code), ratio * 100.0);
          tb_fail("freq_term");
        end
        if (stat_lock_losses != 16'd0) tb_fail("lock_lost_in_step");
      end
    end
  endtask

  // Acquisitions from random phase and random offset within +-1 %: worst and mean lock time.
  task automatic run_bs_acquire();
    integer code;
    integer step;
    integer round;
    integer rounds;
    real    clocks;
    real    total;
    real    worst;
    rounds = (LONG_RUN != 0) ? 100 : 4;
    if (LONG_RUN == 0)
      $display(
          "INFO: Icarus runs %0d of the 100 acquisitions a code and rate of the Verilator run; the rest left out for time",
          rounds
      );
    for (code = 0; code < 7; code = code + 1) begin
      for (step = 0; step < 2; step = step + 1) begin
        clocks = (step == 0) ? fastest_clocks(code) : 50.0;
        total  = 0.0;
        worst  = 0.0;
        case_begin(code, inc_of_clocks(clocks), code, 0.0, 0.0, 0);
        for (round = 0; round < rounds; round = round + 1) begin
          u_sb.sb_stop();
          line_stop();
          // A fresh acquisition: the block restarted, the line from a random phase.
          @(negedge clk);
          restart = 1'b1;
          @(negedge clk);
          restart = 1'b0;
          line_set(code, (2.0 * tb_uniform(0) - 1.0) * 0.01, 0.0, 0);
          u_sb.sb_clear();
          u_sb.sb_arm(SETTLE_BITS);
          repeat (tb_below(64)) @(negedge clk);
          line_start();
          wait_lock(LOCK_LIMIT, "acquire");
          run_bits(SETTLE_BITS + 32 + 32);
          check_clean("acquire");
          total = total + tb_lock_bits;
          if (tb_lock_bits > worst) worst = tb_lock_bits;
        end
        $display(
            "PERF bs_acquire code=%0d %s clocks_per_bit=%0.1f acquisitions=%0d worst_lock_bits=%0.1f mean_lock_bits=%0.1f (limit %0d)",
            code, code_name(code), clocks, rounds, worst, total / $itor(rounds), LOCK_LIMIT);
      end
    end
  endtask

  // +-1/8 bit uniform edge jitter at the fastest rate (no offset) and at 50 clocks per bit (+1 %
  // or -1 % by code).
  task automatic run_bs_jitter();
    integer code;
    integer step;
    integer bits;
    bits = (LONG_RUN != 0) ? 100000 : 3000;
    if (LONG_RUN == 0)
      $display(
          "INFO: Icarus checks %0d bits a case after lock at the fastest rate and 500 at 50 clocks a bit, of the 100000 of the Verilator run; the rest left out for time",
          bits
      );
    for (code = 0; code < 7; code = code + 1) begin
      for (step = 0; step < 2; step = step + 1) begin
        if (step == 0)
          lock_and_check(code, inc_of_clocks(fastest_clocks(code)), code, 0.0, 0.125, 0, bits,
                         "jitter_fastest");
        else
          lock_and_check(code, inc_of_clocks(50.0), code, (code % 2 == 0) ? 0.01 : -0.01, 0.125, 0,
                         (LONG_RUN != 0) ? bits : 500, "jitter_50");
      end
    end
  endtask

  // One-clock glitches in 10 % of the cells: NRZ codes and RNRZ-L at 16 and 50 clocks per bit,
  // Bi-phase at 32.
  task automatic run_bs_glitch();
    integer code;
    integer step;
    integer bits;
    bits = (LONG_RUN != 0) ? 20000 : 800;
    if (LONG_RUN == 0)
      $display(
          "INFO: Icarus checks %0d bits a case after lock, of the 20000 of the Verilator run; the rest left out for time",
          bits
      );
    for (code = 0; code < 7; code = code + 1) begin
      for (step = 0; step < 2; step = step + 1) begin
        if (is_biphase(code) == 0 || step == 0) begin
          lock_and_check(code, inc_of_clocks(
                         (is_biphase(code) != 0) ? 32.0 : ((step == 0) ? 16.0 : 50.0)), code, 0.0,
                         0.0, 10, bits, "glitch");
          if (stat_lock_losses != 16'd0) tb_fail("lock_lost_with_glitches");
          $display("INFO: %s: %0d glitches on the line", code_name(code), u_gen.gen_glitches);
        end
      end
    end
  endtask

  // Runs of 64 cells without a transition at -1 % and +1 %, no jitter, at 8 and 50 clocks per
  // bit: one right after the first checks of lock, the others after 256 bits of lock.
  task automatic long_run(input integer level, input string what);
    u_gen.gen_run_level = level;
    u_gen.gen_run_left  = 64;
    while (u_gen.gen_run_left > 0 && !tb_finished) @(posedge clk);
    run_bits(64);
    check_clean(what);
  endtask

  task automatic run_bs_long_run();
    integer code;
    integer step;
    integer sign;
    integer codes[0:3];
    integer pick;
    codes[0] = CODE_NRZL;
    codes[1] = CODE_NRZM;
    codes[2] = CODE_NRZS;
    codes[3] = CODE_RNRZL;
    for (pick = 0; pick < 4; pick = pick + 1) begin
      code = codes[pick];
      for (step = 0; step < 2; step = step + 1) begin
        for (sign = -1; sign <= 1; sign = sign + 2) begin
          case_begin(code, inc_of_clocks((step == 0) ? 8.0 : 50.0), code, 0.01 * sign, 0.0, 0);
          wait_lock(LOCK_LIMIT, "long run");
          // The first run as soon as the alignment is made.
          while (u_sb.sb_state != 4 && !tb_finished) @(posedge clk);
          long_run(1, "run of ones right after lock");
          run_bits(256);
          long_run(1, "run of ones");
          run_bits(100);
          long_run(0, "run of zeros");
          run_bits(100);
          perf_line("runs_of_64");
          if (u_gen.gen_run_cells != 192) tb_fail("run_not_sent");
        end
      end
    end
  endtask

  // Still lines against "Lock detection" (Dropout), timed from the line itself: its last
  // transition can come bits before the generator's still span (equal bits) or after the request
  // (the cell in progress is finished), and equal bits after the span lengthen it too.
  // The loss, in bit times from the line's last transition to the edge at which the bench first
  // reads stat_lock low (one edge after the dropout's edge at most). NRZ codes and RNRZ-L: D - 1
  // bit times are never a dropout and D always are; with the capture edge up to a clock after a
  // line change and the count cleared at E+5, the loss comes after D - 1 bit times and 5 clocks
  // and by D bit times and 6 clocks. Bi-phase: found D - 1/2 to D + 1/2 bit times after the last
  // transition.
  function real dropout_loss_min(input integer code, input integer dropout, input real clocks);
    if (is_biphase(code) != 0) dropout_loss_min = $itor(dropout) - 0.5;
    else dropout_loss_min = $itor(dropout - 1) + 5.0 / clocks;
  endfunction

  function real dropout_loss_max(input integer code, input integer dropout, input real clocks);
    if (is_biphase(code) != 0) dropout_loss_max = $itor(dropout) + 0.5 + 1.0 / clocks;
    else dropout_loss_max = $itor(dropout) + 6.0 / clocks;
  endfunction

  // The longest still time that is never a dropout: D - 1 bit times for the NRZ codes and RNRZ-L,
  // below D - 1/2 for Bi-phase.
  function real dropout_still_max(input integer code, input integer dropout);
    if (is_biphase(code) != 0) dropout_still_max = $itor(dropout) - 0.5;
    else dropout_still_max = $itor(dropout - 1);
  endfunction

  // The line's still time across a span the generator was asked for (gen_hold_left or
  // gen_run_left set), from its last transition before the span to its first after, in bit times;
  // waits for that first transition once the generator has no span cells left, for at most
  // give_up_bits bit times (-1.0 when none came). Read at every clock: without glitches and at 16
  // clocks a bit or more, no two line changes fall within one clock.
  task automatic line_still_bits(input real give_up_bits, output real still_bits);
    real seen_ps;
    real until_ps;
    reg  span_done;
    seen_ps    = lc_last_ps;
    until_ps   = $realtime + give_up_bits * tb_bit_ps;
    still_bits = -1.0;
    span_done  = 1'b0;
    while (!span_done && !tb_finished && $realtime < until_ps) begin
      @(posedge clk);
      if (lc_last_ps != seen_ps) begin
        // The span's cells carry no change, so a change seen with none left comes after it.
        span_done  = u_gen.gen_hold_left == 0 && u_gen.gen_run_left == 0;
        still_bits = (lc_last_ps - seen_ps) / tb_bit_ps;
        seen_ps    = lc_last_ps;
      end
    end
    if (!span_done) still_bits = -1.0;
  endtask

  // The line held for 200 bit times (dropout 128): lock lost and counted, within the dropout's
  // bound of the line's last transition, found again within 256 bit times of the line's restart.
  // Then a still line short of the dropout keeps lock: a run of 100 cells (NRZ codes) or 100 held
  // cell times (Bi-phase), its still time the line's (equal bits either side lengthen a run).
  task automatic run_bs_dropout();
    integer code;
    real    restart_ps;
    real    clocks;
    real    loss_bits;
    real    loss_min;
    real    loss_max;
    real    still_bits;
    real    still_max;
    real    loss_worst_min;
    real    loss_worst_max;
    real    still_worst;
    loss_worst_min = 1.0e9;
    loss_worst_max = -1.0e9;
    still_worst    = -1.0;
    for (code = 0; code < 7; code = code + 1) begin
      lock_and_check(code, inc_of_clocks(20.0), code, 0.005, 0.0, 0, 200, "before dropout");
      u_sb.sb_stop();
      u_gen.gen_hold_shift = tb_uniform(0);
      u_gen.gen_hold_left  = 200;
      loss_bits            = -1.0;
      while (u_gen.gen_hold_left > 0 && !tb_finished) begin
        @(posedge clk);
        // The line is still from before the hold's first cell, so its last change is the
        // reference.
        if (!stat_lock && loss_bits < 0.0) loss_bits = ($realtime - lc_last_ps) / tb_bit_ps;
      end
      clocks   = tb_bit_ps / CLK_PS;
      loss_min = dropout_loss_min(code, DROPOUT_DEFAULT, clocks);
      loss_max = dropout_loss_max(code, DROPOUT_DEFAULT, clocks);
      $display(
          "PERF bs_dropout code=%0d %s still_line_loss_bits=%0.2f (from the line's last transition, dropout %0d: %0.2f to %0.2f)",
          code, code_name(code), loss_bits, DROPOUT_DEFAULT, loss_min, loss_max);
      if (stat_lock || stat_lock_losses != 16'd1) begin
        $display("ERROR: %s: after 200 bit times of a still line lock is %b, losses %0d",
                 code_name(code), stat_lock, stat_lock_losses);
        tb_fail("dropout_not_seen");
      end
      if (loss_bits < loss_min || loss_bits > loss_max) begin
        $display(
            "ERROR: %s: lock lost %0.2f bit times after the line's last transition, not %0.2f to %0.2f",
            code_name(code), loss_bits, loss_min, loss_max);
        tb_fail("dropout_time");
      end
      if (loss_bits < loss_worst_min) loss_worst_min = loss_bits;
      if (loss_bits > loss_worst_max) loss_worst_max = loss_bits;
      restart_ps = u_gen.gen_next_ps;
      u_sb.sb_clear();
      u_sb.sb_arm(SETTLE_BITS);
      tb_first_ps = restart_ps;
      wait_lock(LOCK_LIMIT, "after dropout");
      run_bits(200);
      check_clean("after dropout");
      perf_line("after_dropout");
      // Shorter than the dropout: a run (NRZ codes) or a still line (Bi-phase) of 100 cells.
      if (is_biphase(code) == 0) begin
        u_gen.gen_run_level = -1;
        u_gen.gen_run_left  = 100;
        line_still_bits(2.0 * DROPOUT_DEFAULT, still_bits);
        run_bits(64);
        check_clean("run of 100 bits");
      end else begin
        u_sb.sb_stop();
        u_gen.gen_hold_shift = 0.0;
        u_gen.gen_hold_left  = 100;
        line_still_bits(2.0 * DROPOUT_DEFAULT, still_bits);
        u_sb.sb_clear();
        u_sb.sb_arm(SETTLE_BITS);
        run_bits(200);
        check_clean("after a still line of 100 bits");
      end
      still_max = dropout_still_max(code, DROPOUT_DEFAULT);
      $display(
          "PERF bs_dropout code=%0d %s still_100_cells still_bits=%0.2f (never a dropout up to %0.1f) lock=%b losses=%0d",
          code, code_name(code), still_bits, still_max, stat_lock, stat_lock_losses);
      if (still_bits < 0.0) tb_fail("no_transition_after_still_line");
      // The case is a still line short of the dropout; one that is not cannot show it.
      if (still_bits > still_max) tb_fail("still_line_not_short_of_dropout");
      if (!stat_lock || stat_lock_losses != 16'd1) begin
        $display("ERROR: %s: a still line of %0.2f bit times changed lock (%b, losses %0d)",
                 code_name(code), still_bits, stat_lock, stat_lock_losses);
        tb_fail("short_gap_lost_lock");
      end
      if (still_bits > still_worst) still_worst = still_bits;
    end
    $display(
        "PERF bs_dropout dropout=%0d still_line_loss_bits=%0.2f..%0.2f longest_still_kept_bits=%0.2f",
        DROPOUT_DEFAULT, loss_worst_min, loss_worst_max, still_worst);
  endtask

  // Bi-phase started at each quarter bit of phase against the NCO, with the densest and the
  // sparsest 64-cell runs while locked; then from an ambiguous prefix into random data.
  task automatic run_bs_ambiguity();
    integer code;
    integer quarter;
    integer seen;
    for (code = CODE_BIPHL; code <= CODE_BIPHS; code = code + 1) begin
      for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
        u_sb.sb_stop();
        line_stop();
        rst_n = 1'b0;
        set_defaults();
        cfg_line_code = code[2:0];
        tb_inc        = inc_of_clocks(16.0);
        cfg_nco_inc   = tb_inc;
        tb_cases      = tb_cases + 1;
        u_gen.gen_reset(tb_seed * 7919 + tb_cases, 15'h7fff);
        line_set(code, 0.0, 0.0, 0);
        u_sb.sb_clear();
        repeat (3) @(negedge clk);
        // The NCO phase is 0 at the release; the line's first cell starts a set quarter later.
        rst_n = 1'b1;
        u_sb.sb_arm(SETTLE_BITS);
        u_gen.gen_next_ps = $realtime + tb_bit_ps * (4.0 + 0.25 * quarter);
        tb_first_ps       = u_gen.gen_next_ps;
        u_gen.gen_on      = 1'b1;
        wait_lock(LOCK_LIMIT, "ambiguity");
        run_bits(300);
        check_clean("quarter phase");
        u_gen.gen_run_dense = 1'b1;
        long_run(-1, "dense run");
        u_gen.gen_run_dense = 1'b0;
        long_run(-1, "sparse run");
        perf_line("quarter_phase");
      end
    end
    // 200 bits that give both halves alike (Bi-phase-L and -M ones, -S zeros), then random data:
    // no lock during the prefix, lock within 256 bit times of the random data, every bit after.
    for (code = CODE_BIPHL; code <= CODE_BIPHS; code = code + 1) begin
      tb_prefix = 1'b1;
      case_begin(code, inc_of_clocks(16.0), code, 0.0, 0.0, 0);
      tb_prefix = 1'b0;
      u_sb.sb_stop();
      seen = 0;
      while (u_gen.gen_run_left > 0 && !tb_finished) begin
        @(posedge clk);
        if (stat_lock) seen = seen + 1;
      end
      u_gen.gen_run_dense = 1'b0;
      tb_first_ps         = u_gen.gen_next_ps;
      // The prefix's last cells are still in the block for a few clocks.
      repeat (4) @(posedge clk);
      if (stat_lock) seen = seen + 1;
      $display("INFO: %s: %0d clocks of lock during the ambiguous prefix", code_name(code), seen);
      if (seen != 0) tb_fail("lock_in_ambiguous_prefix");
      tb_lock_falls = 0;
      u_sb.sb_clear();
      u_sb.sb_arm(SETTLE_BITS);
      wait_lock(LOCK_LIMIT, "after the ambiguous prefix");
      run_bits(400);
      check_clean("after the ambiguous prefix");
      perf_line("after_ambiguous_prefix");
      if (tb_lock_falls != 0) tb_fail("lock_lost_after_prefix");
    end
  endtask

  // The regenerated clock at the fastest rate of each code, +1 % and 1/8 bit of jitter.
  task automatic run_bs_outclk();
    integer code;
    integer bits;
    bits = (LONG_RUN != 0) ? 20000 : 1500;
    if (LONG_RUN == 0)
      $display(
          "INFO: Icarus watches %0d bits a code in lock, of the 20000 of the Verilator run; the rest left out for time",
          bits
      );
    for (code = 0; code < 7; code = code + 1) begin
      case_begin(code, inc_of_clocks(fastest_clocks(code)), code, 0.01, 0.125, 0);
      wait_lock(LOCK_LIMIT, "outclk");
      while (u_sb.sb_state != 4 && !tb_finished) @(posedge clk);
      oc_min_high  = 1000000;
      oc_min_low   = 1000000;
      oc_min_setup = 1000000;
      oc_min_hold  = 1000000;
      oc_rises     = 0;
      oc_strobes   = 0;
      oc_bad_bits  = 0;
      @(posedge out_strobe);
      @(negedge clk);
      oc_strobe_bit = out_bit;
      oc_on         = 1'b1;
      run_bits(bits);
      @(negedge clk);
      oc_on = 1'b0;
      check_clean("outclk");
      $display(
          "PERF bs_outclk code=%0d %s min_high=%0d min_low=%0d min_setup=%0d min_hold=%0d rises=%0d strobes=%0d wrong_bits=%0d (limits 3 clocks)",
          code, code_name(code), oc_min_high, oc_min_low, oc_min_setup, oc_min_hold, oc_rises,
          oc_strobes, oc_bad_bits);
      if (oc_min_high < 3 || oc_min_low < 3 || oc_min_setup < 3 || oc_min_hold < 3)
        tb_fail("outclk_timing");
      if (oc_rises - oc_strobes > 1 || oc_strobes - oc_rises > 1) tb_fail("outclk_rises");
      if (oc_bad_bits != 0) tb_fail("outclk_bits");
    end
  endtask

  // A restart next to a half-bit flip request: Bi-phase-L acquisitions at 16 to 32 clocks a bit
  // (the line within +-1 %, no jitter), each from a restart with the line started at a random
  // phase, until one asks for a flip (the top level's lk_flip; an acquisition that locks without
  // one is followed by another). restart is then high for the edge at which the NCO takes the
  // request, or for the first, second or third edge after it (in turn), with NRZ-L at inc 2^29 (8
  // clocks a bit) on the ports. An acquisition restart drops a flip not yet applied ("NCO and bit
  // timing"): from the restart's edge on, every out_clk phase at least 2 clocks and none that a
  // flip makes (2 clocks or less, closed at an event from the restart's edge on; at f_clk/8 a
  // phase without a flip is at least 3, "Outputs and timing"). The Bi-phase-L cell in progress
  // ends, then an NRZ-L line at 8 clocks a bit (+-1 %) locks within 256 bit times of its first
  // bit and every bit is checked. Flips and short phases are counted over every case first.
  localparam integer RESTART_FLIP_DELAYS = 4;

  task automatic restart_next_to_flip();
    integer cases;
    integer index;
    integer delay;
    integer attempts;
    integer unrequested;
    integer flipped_cases;
    integer short_cases;
    integer flips_before;
    integer min_before;
    integer requested;
    integer by_delay      [0:RESTART_FLIP_DELAYS-1];
    real    clocks;
    real    deadline_ps;
    real    lock_worst;
    cases         = (LONG_RUN != 0) ? 800 : 120;
    attempts      = 0;
    unrequested   = 0;
    flipped_cases = 0;
    short_cases   = 0;
    lock_worst    = 0.0;
    rp_phases     = 0;
    rp_min_phase  = 1000000;
    rp_flips      = 0;
    rp_print_left = 16;
    for (delay = 0; delay < RESTART_FLIP_DELAYS; delay = delay + 1) by_delay[delay] = 0;
    if (LONG_RUN == 0)
      $display(
          "INFO: Icarus runs 120 restarts next to a flip request, Verilator 800; the rest left out for time"
      );
    for (index = 0; index < cases && !tb_finished; index = index + 1) begin
      delay     = index % RESTART_FLIP_DELAYS;
      clocks    = 16.0 + 16.0 * tb_uniform(0);
      requested = 0;
      while (requested == 0 && !tb_finished) begin
        u_sb.sb_stop();
        line_stop();
        @(negedge clk);
        cfg_line_code = CODE_BIPHL;
        tb_inc        = inc_of_clocks(clocks);
        cfg_nco_inc   = tb_inc;
        restart       = 1'b1;
        @(negedge clk);
        restart = 1'b0;
        line_set(CODE_BIPHL, (2.0 * tb_uniform(0) - 1.0) * 0.01, 0.0, 0);
        repeat (tb_below($rtoi(clocks))) @(negedge clk);
        line_start();
        attempts    = attempts + 1;
        deadline_ps = tb_first_ps + $itor(LOCK_LIMIT + 1) * tb_bit_ps;
        // lk_flip is seen here between the edge that sets it and the edge at which the NCO
        // takes it.
        while (u_dut.lk_flip !== 1'b1 && !stat_lock && $realtime < deadline_ps && !tb_finished)
        @(negedge clk);
        if (u_dut.lk_flip === 1'b1) begin
          requested = 1;
        end else if (stat_lock) begin
          unrequested = unrequested + 1;
        end else begin
          $display(
              "ERROR: Bi-phase-L at %0.2f clocks per bit: no lock and no flip request within %0d bit times",
              clocks, LOCK_LIMIT);
          tb_fail("no_lock");
        end
      end
      repeat (delay) @(negedge clk);
      cfg_line_code   = CODE_NRZL;
      cfg_nco_inc     = 32'h2000_0000;
      flips_before    = rp_flips;
      min_before      = rp_min_phase;
      rp_min_phase    = 1000000;
      rp_restart_edge = rp_edge + 1;
      rp_on           = 1'b1;
      restart         = 1'b1;
      @(negedge clk);
      restart = 1'b0;
      line_stop();
      tb_inc = 32'h2000_0000;
      line_set(CODE_NRZL, (2.0 * tb_uniform(0) - 1.0) * 0.01, 0.0, 0);
      u_sb.sb_clear();
      u_sb.sb_arm(SETTLE_BITS);
      line_start();
      wait_lock(LOCK_LIMIT, "NRZ-L at 2^29 after a restart next to a flip request");
      run_bits(SETTLE_BITS + 32 + 32);
      check_clean("NRZ-L at 2^29 after a restart next to a flip request");
      rp_on = 1'b0;
      if (rp_flips != flips_before) begin
        flipped_cases   = flipped_cases + 1;
        by_delay[delay] = by_delay[delay] + 1;
      end
      if (rp_min_phase < 2) short_cases = short_cases + 1;
      if (rp_min_phase > min_before) rp_min_phase = min_before;
      if (tb_lock_bits > lock_worst) lock_worst = tb_lock_bits;
    end
    $display(
        "PERF bs_restart next_to_flip cases=%0d acquisitions=%0d without_request=%0d cases_with_a_flip_after_restart=%0d (delay 0: %0d, 1: %0d, 2: %0d, 3: %0d) cases_with_a_phase_below_2=%0d flip_phases=%0d phases=%0d min_phase=%0d (limit 2) worst_lock_bits=%0.1f (limit %0d)",
        cases, attempts, unrequested, flipped_cases, by_delay[0], by_delay[1], by_delay[2],
        by_delay[3], short_cases, rp_flips, rp_phases, rp_min_phase, lock_worst, LOCK_LIMIT);
    if (flipped_cases != 0 || short_cases != 0) tb_fail("flip_after_restart");
  endtask

  // Restart in lock and while acquiring: lock drops at once, no loss counted, the new
  // configuration taken; restart held: no lock; a restart next to a half-bit flip request.
  task automatic run_bs_restart();
    integer i;
    lock_and_check(CODE_NRZL, inc_of_clocks(10.0), CODE_NRZL, 0.0, 0.0, 0, 200, "before restart");
    // The line changes code; the block follows only at the restart.
    cfg_line_code = CODE_NRZM;
    line_set(CODE_NRZM, 0.0, 0.0, 0);
    u_sb.sb_stop();
    @(negedge clk);
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    @(posedge clk);
    if (stat_lock) tb_fail("lock_after_restart");
    if (stat_lock_losses != 16'd0) tb_fail("restart_counted_as_loss");
    u_sb.sb_clear();
    u_sb.sb_arm(SETTLE_BITS);
    tb_first_ps = $realtime;
    wait_lock(LOCK_LIMIT, "after restart");
    run_bits(200);
    check_clean("after restart");
    perf_line("after_restart_in_lock");
    // Restart while acquiring, with a new code: the later configuration counts.
    case_begin(CODE_NRZL, inc_of_clocks(12.0), CODE_NRZS, 0.0, 0.0, 0);
    u_sb.sb_stop();
    run_bits(20);
    cfg_line_code = CODE_NRZS;
    restart_and_lock(LOCK_LIMIT, "restart while acquiring");
    run_bits(200);
    check_clean("restart while acquiring");
    if (stat_lock_losses != 16'd0) tb_fail("restart_counted_as_loss");
    // Held: no lock for 400 bit times.
    u_sb.sb_stop();
    @(negedge clk);
    restart = 1'b1;
    @(posedge clk);
    for (i = 0; i < 400 * 12; i = i + 1) begin
      @(posedge clk);
      #1;
      if (stat_lock) tb_fail("lock_while_restart_held");
    end
    @(negedge clk);
    restart = 1'b0;
    u_sb.sb_clear();
    u_sb.sb_arm(SETTLE_BITS);
    tb_first_ps = $realtime;
    wait_lock(LOCK_LIMIT, "after restart held");
    run_bits(200);
    check_clean("after restart held");
    restart_next_to_flip();
  endtask

  // Asynchronous reset while locked and mid-cell: outputs 0 at once, acquisition again after.
  task automatic run_bs_reset();
    integer round;
    integer code;
    for (round = 0; round < 6; round = round + 1) begin
      code = tb_below(7);
      lock_and_check(code, inc_of_clocks(fastest_clocks(code) + $itor(tb_below(20))), code,
                     0.01 * (2.0 * tb_uniform(0) - 1.0), 0.0, 0, 200, "before reset");
      // Somewhere inside a cell, off the clock edges.
      repeat (tb_below(40)) @(posedge clk);
      #(CLK_PS * (0.1 + 0.8 * tb_uniform(0)));
      rst_n = 1'b0;
      #1;
      if (out_strobe || out_bit || out_clk || out_data || stat_lock || stat_lock_losses != 16'd0 ||
          stat_freq_offset != 32'd0) begin
        $display("ERROR: outputs not 0 in reset: strobe %b bit %b clk %b data %b lock %b %0d %0d",
                 out_strobe, out_bit, out_clk, out_data, stat_lock, stat_lock_losses,
                 stat_freq_offset);
        tb_fail("outputs_in_reset");
      end
      repeat (2 + tb_below(5)) @(negedge clk);
      rst_n = 1'b1;
      u_sb.sb_clear();
      u_sb.sb_arm(SETTLE_BITS);
      tb_first_ps = $realtime;
      wait_lock(LOCK_LIMIT, "after reset");
      run_bits(200);
      check_clean("after reset");
      perf_line("after_reset");
    end
  endtask

  // Configuration: changes while locked do nothing until a sampling edge; a loss of lock samples
  // it; the increment's clamps; lock and unlock counts at their edges; every window size.
  task automatic run_bs_config();
    integer window;
    integer edges;
    integer pull_in;
    integer start_count;
    integer last_strobe;
    integer interval;
    // The pull-in span ("Lock detection"): the first 32 transitions after an acquisition restart.
    pull_in = 32;
    // Every field changed while locked: no effect.
    lock_and_check(CODE_BIPHM, inc_of_clocks(20.0), CODE_BIPHM, 0.0, 0.0, 0, 200, "before change");
    cfg_line_code    = CODE_NRZS;
    cfg_nco_inc      = inc_of_clocks(31.0);
    cfg_kp_shift     = 4'd15;
    cfg_ki_shift     = 4'd0;
    cfg_lock_window  = 2'd3;
    cfg_lock_count   = 8'd255;
    cfg_unlock_count = 8'd200;
    cfg_dropout_bits = 8'd1;
    run_bits(400);
    check_clean("configuration changed while locked");
    if (!stat_lock) tb_fail("change_took_effect");
    // A loss of lock samples the configuration: the line moves 10 % off and the new increment
    // matches it.
    set_defaults();
    cfg_line_code = CODE_BIPHM;
    tb_inc        = inc_of_clocks(18.0);
    cfg_nco_inc   = tb_inc;
    u_sb.sb_stop();
    line_set(CODE_BIPHM, 0.0, 0.0, 0);
    tb_first_ps = $realtime;
    while (stat_lock_losses == 16'd0 && $realtime < tb_first_ps + 2000.0 * tb_bit_ps)
      @(posedge clk);
    if (stat_lock_losses != 16'd1) tb_fail("no_loss_at_rate_change");
    u_sb.sb_clear();
    u_sb.sb_arm(SETTLE_BITS);
    tb_first_ps = $realtime;
    wait_lock(LOCK_LIMIT, "after the loss");
    run_bits(300);
    check_clean("new increment taken at the loss");
    perf_line("config_at_loss");
    // Increment above the code's maximum: clamped to f_clk/8 (NRZ) and f_clk/16 (Bi-phase), the
    // line at those rates.
    tb_inc_line = 32'h2000_0000;
    lock_and_check(CODE_NRZL, 32'h8000_0000, CODE_NRZL, 0.0, 0.0, 0, 300, "clamped to 2^29");
    tb_inc_line = 32'h1000_0000;
    lock_and_check(CODE_BIPHS, 32'h2000_0000, CODE_BIPHS, 0.0, 0.0, 0, 300, "clamped to 2^28");
    tb_inc_line = 32'd0;
    // Below the minimum: 2^13, a strobe every 2^19 clocks with a still line (a million clocks:
    // the Verilator build only).
    if (LONG_RUN != 0) begin
      u_sb.sb_stop();
      line_stop();
      rst_n = 1'b0;
      set_defaults();
      cfg_line_code = CODE_NRZL;
      cfg_nco_inc   = 32'd1;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      @(posedge out_strobe);
      last_strobe = tb_cycle;
      @(posedge clk);
      @(posedge out_strobe);
      interval = tb_cycle - last_strobe;
      $display("PERF bs_config low_clamp strobe_interval=%0d (2^32 / 2^13 = 524288)", interval);
      if (interval < 524287 || interval > 524289) tb_fail("low_clamp");
    end else begin
      $display("INFO: the increment's low clamp (2^19 clocks a bit) runs in Verilator only");
    end
    // Lock count above W: never locks; 0: lock at the first window end.
    for (window = 0; window < 4; window = window + 1) begin
      case_begin(CODE_NRZL, inc_of_clocks(8.0), CODE_NRZL, 0.0, 0.0, 0);
      u_sb.sb_stop();
      line_stop();
      rst_n           = 1'b0;
      cfg_lock_window = window[1:0];
      cfg_lock_count  = (8'd16 << window) + 8'd1;
      repeat (3) @(negedge clk);
      rst_n         = 1'b1;
      tb_lock_rises = 0;
      line_start();
      run_bits(1000);
      if (stat_lock || tb_lock_rises != 0) begin
        $display("ERROR: W = %0d: lock with a lock count above W", 16 << window);
        tb_fail("lock_above_w");
      end
      // Lock count W * 13/16: lock only at a window's end and past the pull-in span ("Lock
      // detection"): after a multiple of W transitions, more than 32 since the restart (the reset
      // release). At 8 clocks a bit without jitter every change of the line is one transition of
      // the filtered line, the restart's edge comes before the first, and the next change comes at
      // least a bit time after the W-th, later than the lock 6 clocks after its capture; so the
      // changes counted before the lock are the transitions counted when the lock was judged.
      line_stop();
      rst_n          = 1'b0;
      cfg_lock_count = 8'd13 << window;
      u_gen.gen_reset(tb_seed + window, 15'h7fff);
      repeat (3) @(negedge clk);
      rst_n         = 1'b1;
      tb_lock_rises = 0;
      u_sb.sb_clear();
      u_sb.sb_arm(SETTLE_BITS);
      line_start();
      edges = 0;
      while (!stat_lock && !tb_finished && exp_count < 2000) begin
        @(line or stat_lock);
        if (!stat_lock) edges = edges + 1;
      end
      $display(
          "PERF bs_config window=%0d lock_after_line_transitions=%0d (bound: a multiple of W above %0d, the first %0d)",
          16 << window, edges, pull_in, (pull_in / (16 << window) + 1) * (16 << window));
      if (!stat_lock) tb_fail("no_lock_at_window");
      if (edges <= pull_in || edges % (16 << window) != 0) begin
        $display(
            "ERROR: W = %0d: lock after %0d transitions, not at a window end past the pull-in span",
            16 << window, edges);
        tb_fail("lock_before_window");
      end
      run_bits(200);
      check_clean("window size");
    end
    // Lock count 0 and unlock count above W: lock at each first window end, lost at the next.
    case_begin(CODE_NRZL, inc_of_clocks(8.0), CODE_NRZL, 0.0, 0.0, 0);
    u_sb.sb_stop();
    line_stop();
    rst_n            = 1'b0;
    cfg_lock_window  = 2'd0;
    cfg_lock_count   = 8'd0;
    cfg_unlock_count = 8'd17;
    repeat (3) @(negedge clk);
    rst_n         = 1'b1;
    tb_lock_rises = 0;
    line_start();
    run_bits(800);
    $display("PERF bs_config lock0_unlock17 locks=%0d losses=%0d in 800 bits", tb_lock_rises,
             stat_lock_losses);
    if (tb_lock_rises < 4 || stat_lock_losses < 4) tb_fail("unlock_above_w");
    // Unlock count 0: never lost by a window, even with the line 5 % off.
    case_begin(CODE_NRZL, inc_of_clocks(8.0), CODE_NRZL, 0.0, 0.0, 0);
    u_sb.sb_stop();
    cfg_unlock_count = 8'd0;
    @(negedge clk);
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    wait_lock(LOCK_LIMIT + 64, "unlock count 0");
    line_set(CODE_NRZL, 0.05, 0.0, 0);
    start_count = stat_lock_losses;
    run_bits(600);
    if (stat_lock_losses != start_count || !stat_lock) tb_fail("unlock0_lost");
    perf_line("unlock_count_0");
  endtask

  // Losses counted one by one and saturating at 65,535 (the saturation in Verilator only).
  task automatic run_bs_counters();
    integer target;
    case_begin(CODE_BIPHL, inc_of_clocks(16.0), CODE_BIPHL, 0.0, 0.0, 0);
    u_sb.sb_stop();
    line_stop();
    rst_n            = 1'b0;
    cfg_lock_window  = 2'd0;
    cfg_lock_count   = 8'd0;
    cfg_unlock_count = 8'd17;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // Random Bi-phase-L: lock at each first window end, lost at the next.
    line_start();
    target = (LONG_RUN != 0) ? 65535 : 40;
    if (LONG_RUN == 0) $display("INFO: the saturation at 65,535 runs in the Verilator build only");
    tb_loss_prev  = 0;
    tb_loss_bad   = 0;
    tb_loss_watch = 1'b1;
    while (stat_lock_losses < target && !tb_finished) @(posedge clk);
    if (LONG_RUN != 0) begin
      repeat (20000) begin
        @(posedge clk);
        if (stat_lock_losses != 16'd65535) tb_fail("losses_not_saturated");
      end
    end
    tb_loss_watch = 1'b0;
    $display("PERF bs_counters losses=%0d steps_not_0_or_1=%0d", stat_lock_losses, tb_loss_bad);
    if (tb_loss_bad != 0) tb_fail("loss_count");
  endtask

  // Lock count and unlock count both at W, on a clean NRZ-L line: once the loop settles, a window
  // of W transitions all in phase gives lock (in-phase >= lock count) and keeps it (not fewer than
  // the unlock count); out_bit and out_data change only with out_strobe. W = 16 at 8 clocks per
  // bit, W = 32 at 20.
  task automatic run_bs_lock_edges();
    integer window;
    sm_on  = 1'b1;
    sm_bad = 0;
    for (window = 0; window < 2; window = window + 1) begin
      case_begin(CODE_NRZL, inc_of_clocks((window == 0) ? 8.0 : 20.0), CODE_NRZL, 0.0, 0.0, 0);
      u_sb.sb_stop();
      cfg_lock_window  = window[1:0];
      cfg_lock_count   = 8'd16 << window;
      cfg_unlock_count = 8'd16 << window;
      @(negedge clk);
      restart = 1'b1;
      @(negedge clk);
      restart = 1'b0;
      u_sb.sb_clear();
      u_sb.sb_arm(SETTLE_BITS);
      // The bench's own allowance for a window that must be all in phase: twice the default
      // settings' lock target.
      wait_lock(2 * LOCK_LIMIT, "lock count W");
      run_bits(400);
      check_clean("lock and unlock count W");
      $display(
          "PERF bs_lock_edges window=%0d clocks_per_bit=%0.2f lock_bits=%0.1f (limit %0d) checked=%0d errors=%0d slips=%0d losses=%0d",
          16 << window, tb_bit_ps / CLK_PS, tb_lock_bits, 2 * LOCK_LIMIT, u_sb.sb_checked,
          u_sb.sb_errors, u_sb.sb_slips, stat_lock_losses);
      if (stat_lock_losses != 16'd0) tb_fail("lost_at_unlock_count_w");
    end
    sm_on = 1'b0;
    $display("PERF bs_lock_edges output_changes_without_strobe=%0d", sm_bad);
    if (sm_bad != 0) tb_fail("output_change_without_strobe");
  endtask

  // The line 2 % faster and 2 % slower than programmed, beyond the capture range (+-inc/64,
  // 1.5625 %), NRZ-L at 20 and Bi-phase-L at 32 clocks per bit: the frequency term is driven to
  // its clamp, reaches it and never passes it; out_bit and out_data change only with out_strobe.
  task automatic run_bs_freq_clamp();
    integer sign;
    integer pick;
    integer code;
    sm_on  = 1'b1;
    sm_bad = 0;
    for (pick = 0; pick < 2; pick = pick + 1) begin
      code = (pick == 0) ? CODE_NRZL : CODE_BIPHL;
      for (sign = -1; sign <= 1; sign = sign + 2) begin
        case_begin(code, inc_of_clocks((pick == 0) ? 20.0 : 32.0), code, 0.02 * sign, 0.0, 0);
        u_sb.sb_stop();
        fc_limit  = tb_inc >> 6;
        fc_beyond = 0;
        fc_max    = 0;
        fc_min    = 0;
        fc_on     = 1'b1;
        run_bits(1000);
        fc_on = 1'b0;
        $display(
            "PERF bs_freq_clamp code=%0d %s offset=%0d%% limit=%0d min=%0d max=%0d clocks_beyond=%0d",
            code, code_name(code), 2 * sign, fc_limit, fc_min, fc_max, fc_beyond);
        if (fc_beyond != 0) tb_fail("freq_term_beyond_clamp");
        if ((sign > 0 && fc_max != fc_limit) || (sign < 0 && fc_min != -fc_limit))
          tb_fail("freq_term_not_at_clamp");
      end
    end
    sm_on = 1'b0;
    if (sm_bad != 0) tb_fail("output_change_without_strobe");
  endtask

  // Increment below the minimum (2^12 programmed): read as 2^13. From reset with a still line the
  // phase reaches the middle of the first cell after 2^31 / 2^13 = 2^18 clocks of phase steps,
  // and out_clk rises two edges after that mid event. Behind the reset release that is the
  // reset synchronizer's two edges and the NCO's register stages: the first rise must come no
  // sooner than 2^18 clocks after the release and at most 8 later (2^12 unclamped: 2^19).
  task automatic run_bs_low_clamp();
    integer start;
    integer rise;
    u_sb.sb_stop();
    line_stop();
    rst_n = 1'b0;
    set_defaults();
    cfg_line_code = CODE_NRZL;
    cfg_nco_inc   = 32'h0000_1000;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    start = tb_cycle;
    while (!out_clk && tb_cycle - start <= (1 << 18) + 8 && !tb_finished) @(posedge clk);
    rise = tb_cycle - start;
    $display("PERF bs_low_clamp first_out_clk_rise=%0d clocks after the reset release (2^18 = %0d)",
             rise, 1 << 18);
    if (!out_clk) tb_fail("low_clamp_late");
    if (rise < (1 << 18)) tb_fail("low_clamp_early");
  endtask

  // A still line for more than twice the dropout: lock is lost at the first dropout (counted
  // once), then the block sees a dropout while acquiring, which restarts acquisition without a
  // loss and samples the configuration. A code and a rate set on the ports during the still line,
  // after the loss, must be the ones that lock when the line comes back: the new rate is 20 % or
  // more off the old, far beyond the capture range (+-1.5625 %), so only the new configuration
  // locks it. NRZ-L at 20 clocks per bit to Bi-phase-M at 16; Bi-phase-L at 16 to RNRZ-L at 11.
  task automatic run_bs_dropout_idle();
    integer round;
    integer old_code;
    integer new_code;
    real    old_clocks;
    real    new_clocks;
    integer stop_cycle;
    integer loss_cycle;
    real    loss_bits;
    real    stop_bits;
    for (round = 0; round < 2; round = round + 1) begin
      old_code   = (round == 0) ? CODE_NRZL : CODE_BIPHL;
      old_clocks = (round == 0) ? 20.0 : 16.0;
      new_code   = (round == 0) ? CODE_BIPHM : CODE_RNRZL;
      new_clocks = (round == 0) ? 16.0 : 11.0;
      lock_and_check(old_code, inc_of_clocks(old_clocks), old_code, 0.0, 0.0, 0, 200,
                     "before the still line");
      u_sb.sb_stop();
      stop_cycle = tb_cycle;
      line_stop();
      // The dropout is due D bit times after the line's last transition ("Lock detection"). That
      // transition can come bits before the stop request (a run of equal bits) or after it (the
      // cell in progress is finished), so the loss is timed from the line's last change. The wait
      // gives up D + 64 bit times after that change, and no later than D + 64 bit times after the
      // stop request.
      while (stat_lock && !tb_finished &&
             $realtime - lc_last_ps < (DROPOUT_DEFAULT + 64) * tb_bit_ps &&
             tb_cycle - stop_cycle < (DROPOUT_DEFAULT + 64) * old_clocks)
      @(posedge clk);
      loss_cycle = tb_cycle;
      loss_bits  = ($realtime - lc_last_ps) / tb_bit_ps;
      stop_bits  = (loss_cycle - stop_cycle) / old_clocks;
      $display(
          "INFO: %s: lock lost %0.1f bit times after the line's last transition, %0.1f after the stop request (dropout 128)",
          code_name(old_code), loss_bits, stop_bits);
      if (stat_lock || stat_lock_losses != 16'd1) begin
        $display("ERROR: %s: still line: lock %b, losses %0d", code_name(old_code), stat_lock,
                 stat_lock_losses);
        tb_fail("no_loss_at_dropout");
      end
      if (loss_bits < DROPOUT_DEFAULT - 2.0) tb_fail("dropout_early");
      // The new settings, made while the line is idle and after the loss's sampling edge.
      repeat ($rtoi(10.0 * old_clocks)) @(posedge clk);
      cfg_line_code = new_code[2:0];
      tb_inc        = inc_of_clocks(new_clocks);
      cfg_nco_inc   = tb_inc;
      // Still for a dropout more at the old rate (the loss cleared the dropout timer), and a
      // margin: no lock and no further loss counted.
      while (!tb_finished && tb_cycle - loss_cycle < (DROPOUT_DEFAULT + 24) * old_clocks) begin
        @(posedge clk);
        if (stat_lock || stat_lock_losses != 16'd1) begin
          $display("ERROR: %s: still line after the loss: lock %b, losses %0d", code_name(old_code
                   ), stat_lock, stat_lock_losses);
          tb_fail("dropout_while_acquiring_counted");
        end
      end
      $display("INFO: still line of %0.1f bit times at the old rate; the line restarts as %s",
               ($realtime - lc_last_ps) / tb_bit_ps, code_name(new_code));
      line_set(new_code, 0.0, 0.0, 0);
      u_sb.sb_clear();
      u_sb.sb_arm(SETTLE_BITS);
      line_start();
      wait_lock(LOCK_LIMIT, "new configuration after the dropout while acquiring");
      run_bits(200);
      check_clean("new configuration after the dropout while acquiring");
      perf_line("after_dropout_while_acquiring");
      if (stat_lock_losses != 16'd1) tb_fail("dropout_while_acquiring_counted");
    end
  endtask

  // One run from reset on a line that is the same in every call, clock for clock (the generator
  // reseeded, the line started a set time after the release): NRZ-L at 10 clocks per bit, +0.4 %,
  // 1/8 bit of jitter, kp as given. Returns the output signature over 4,000 clocks.
  task automatic kp_replay(input reg [3:0] kp, output reg [31:0] signature);
    u_sb.sb_stop();
    line_stop();
    rst_n = 1'b0;
    set_defaults();
    cfg_kp_shift  = kp;
    cfg_line_code = CODE_NRZL;
    tb_inc        = inc_of_clocks(10.0);
    cfg_nco_inc   = tb_inc;
    tb_cases      = tb_cases + 1;
    u_gen.gen_reset(tb_seed * 7919 + 4099, 15'h7fff);
    line_set(CODE_NRZL, 0.004, 0.125, 0);
    u_sb.sb_clear();
    repeat (3) @(negedge clk);
    rst_n     = 1'b1;
    sg_start  = tb_cycle;
    sg_cycles = 4000;
    sg_hash   = 32'h9e37_79b9;
    sg_on     = 1'b1;
    u_sb.sb_arm(SETTLE_BITS);
    u_gen.gen_next_ps = $realtime + 3.5 * CLK_PS;
    tb_first_ps       = u_gen.gen_next_ps;
    tb_lock_ps        = -1.0;
    u_gen.gen_on      = 1'b1;
    wait_lock(LOCK_LIMIT, "kp replay");
    run_bits(SETTLE_BITS + 32 + 64);
    check_clean("kp replay");
    perf_line("kp_replay");
    while (tb_cycle - sg_start <= sg_cycles && !tb_finished) @(posedge clk);
    sg_on     = 1'b0;
    signature = sg_hash;
  endtask

  // The configuration's edges. kp 0 is read as 1: from reset on one and the same line, kp 0 and
  // kp 1 give the same outputs clock for clock, kp 2 others. Dropout 0 is 256 counted events (for
  // Bi-phase-L wraps): a still line of 240 cells (its still time the line's) keeps lock, one of 272
  // loses it, within the Bi-phase bound of "Lock detection" (Dropout) from the line's last
  // transition: 255.5 to 256.5 bit times, and a clock for the bench to read the fall.
  // ki 15 at an increment below 2^15 (ki + L = 32, capped at 31; Verilator only, 131,076 clocks a
  // bit): the loop locks, checks every bit, and the frequency term tracks a line 0.5 % slow,
  // moving at most one unit per transition.
  localparam integer DROPOUT_ZERO_READ = 256;

  task automatic run_bs_config_edges();
    reg     [31:0] kp0_signature;
    reg     [31:0] kp1_signature;
    reg     [31:0] kp2_signature;
    integer        request_cycle;
    real           loss_bits;
    real           loss_min;
    real           loss_max;
    real           request_bits;
    real           still_bits;
    real           ratio;
    // kp 0 read as 1.
    kp_replay(4'd0, kp0_signature);
    kp_replay(4'd1, kp1_signature);
    kp_replay(4'd2, kp2_signature);
    $display("PERF bs_config_edges kp0_signature=%h kp1_signature=%h kp2_signature=%h",
             kp0_signature, kp1_signature, kp2_signature);
    if (kp0_signature != kp1_signature) tb_fail("kp0_not_read_as_1");
    if (kp1_signature == kp2_signature) tb_fail("kp_without_effect");
    // Dropout 0 read as 256: Bi-phase-L (a transition in every cell) at 16 clocks per bit, the
    // line held still with no phase shift.
    case_begin(CODE_BIPHL, inc_of_clocks(16.0), CODE_BIPHL, 0.0, 0.0, 0);
    u_sb.sb_stop();
    cfg_dropout_bits = 8'd0;
    @(negedge clk);
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    u_sb.sb_clear();
    u_sb.sb_arm(SETTLE_BITS);
    wait_lock(LOCK_LIMIT, "dropout 0");
    run_bits(100);
    check_clean("dropout 0");
    u_sb.sb_stop();
    tb_lock_falls        = 0;
    u_gen.gen_hold_shift = 0.0;
    u_gen.gen_hold_left  = 240;
    line_still_bits(2.0 * DROPOUT_ZERO_READ, still_bits);
    u_sb.sb_clear();
    u_sb.sb_arm(SETTLE_BITS);
    run_bits(150);
    check_clean("after a still line of 240 cells, dropout 0");
    $display(
        "PERF bs_config_edges dropout0 still_240_cells still_bits=%0.2f (never a dropout up to %0.1f) lock=%b lock_falls=%0d losses=%0d",
        still_bits, dropout_still_max(CODE_BIPHL, DROPOUT_ZERO_READ), stat_lock, tb_lock_falls,
        stat_lock_losses);
    if (still_bits < 0.0) tb_fail("no_transition_after_still_line");
    // The case is a still line short of the dropout; one that is not cannot show it.
    if (still_bits > dropout_still_max(CODE_BIPHL, DROPOUT_ZERO_READ))
      tb_fail("still_line_not_short_of_dropout");
    if (!stat_lock || tb_lock_falls != 0 || stat_lock_losses != 16'd0)
      tb_fail("dropout0_lost_at_240");
    u_sb.sb_stop();
    // Timed from the line's last transition, which comes in the cell in progress, after the hold
    // request (the request's time is printed beside it).
    request_cycle        = tb_cycle;
    u_gen.gen_hold_shift = 0.0;
    u_gen.gen_hold_left  = 272;
    while (stat_lock && u_gen.gen_hold_left > 0 && !tb_finished) @(posedge clk);
    loss_bits    = ($realtime - lc_last_ps) / tb_bit_ps;
    request_bits = (tb_cycle - request_cycle) * CLK_PS / tb_bit_ps;
    loss_min     = dropout_loss_min(CODE_BIPHL, DROPOUT_ZERO_READ, tb_bit_ps / CLK_PS);
    loss_max     = dropout_loss_max(CODE_BIPHL, DROPOUT_ZERO_READ, tb_bit_ps / CLK_PS);
    $display(
        "PERF bs_config_edges dropout0 still_272_cells lock=%b losses=%0d loss_after_bits=%0.2f (from the line's last transition, %0.2f to %0.2f) after_request_bits=%0.2f",
        stat_lock, stat_lock_losses, loss_bits, loss_min, loss_max, request_bits);
    if (stat_lock || stat_lock_losses != 16'd1) tb_fail("dropout0_kept_at_272");
    if (loss_bits < loss_min || loss_bits > loss_max) tb_fail("dropout0_not_256");
    while (u_gen.gen_hold_left > 0 && !tb_finished) @(posedge clk);
    u_sb.sb_clear();
    u_sb.sb_arm(SETTLE_BITS);
    tb_first_ps = u_gen.gen_next_ps;
    wait_lock(LOCK_LIMIT, "after the dropout of 256");
    run_bits(100);
    check_clean("after the dropout of 256");
    // ki 15 below 2^15: ki + L = 32, the effective shift capped at 31. With |e| < 2^31 the step
    // -(e >>> 31), taken as ~e >>> 31, is -1 for e >= 0 and 0 below ("Loop filter"): one unit per
    // transition at most, and only downwards, so the line runs 0.5 % slow for the term to follow.
    // A shift that wrapped to 0 would step by up to the clamp.
    if (LONG_RUN != 0) begin
      case_begin(CODE_BIPHL, 32'd32767, CODE_BIPHL, -0.005, 0.0, 0);
      u_sb.sb_stop();
      cfg_ki_shift = 4'd15;
      @(negedge clk);
      restart = 1'b1;
      @(negedge clk);
      restart     = 1'b0;
      fs_prev     = $signed(stat_freq_offset);
      fs_max_step = 0;
      fs_updates  = 0;
      fs_on       = 1'b1;
      u_sb.sb_clear();
      u_sb.sb_arm(SETTLE_BITS);
      wait_lock(LOCK_LIMIT, "ki 15 at inc 32767");
      run_bits(SETTLE_BITS + 32 + 48);
      fs_on = 1'b0;
      check_clean("ki 15 at inc 32767");
      perf_line("ki15_inc32767");
      ratio = freq_ratio(0);
      $display(
          "PERF bs_config_edges ki15_inc32767 freq_term=%0d units (%0.3f%% of inc, line -0.5%%) largest_step=%0d updates=%0d",
          $signed(stat_freq_offset), ratio * 100.0, fs_max_step, fs_updates);
      if (fs_max_step > 1) tb_fail("ki_shift_not_capped");
      if (ratio < -0.0075 || ratio > -0.0025) tb_fail("ki15_freq_term");
      if (stat_lock_losses != 16'd0) tb_fail("ki15_lock_lost");
    end else begin
      $display("INFO: ki 15 at inc 32,767 (131,076 clocks a bit) runs in the Verilator build only");
    end
  endtask

  // Runs between two transitions with dropout 65, NRZ-L and RNRZ-L at 16 clocks per bit, the line
  // +1 % fast, no jitter ("Lock detection": a run of R bit times holds R mid events, so D - 1 bit
  // times are never a dropout and D bit times always are). Runs of 64 bit times, the opening
  // transition 1/16 to 1/8 bit early (its cell end then falls inside the run), the closing one on
  // time: no loss, every bit. Then runs of 65, the opening transition on time or 1/16 to 1/8 bit
  // late: each a loss, 64 to 65 bit times after the opening transition (the 65th mid event is half
  // a bit before the closing one), and lock again within 256 bit times of the data after the run.
  // Then dropout 2 on random Bi-phase data with jitter (dropout_margin_biphase): no loss, every bit.
  localparam integer MARGIN_DROPOUT = 65;
  localparam integer MARGIN_SHORT_RUNS = 72;
  localparam integer MARGIN_LONG_RUNS = 8;

  // Asks for one framed run and waits until the generator has taken it (its opening transition
  // time is then known).
  task automatic framed_run_begin(input integer cells, input real shift_bits);
    u_gen.gen_frame_shift = shift_bits;
    u_gen.gen_frame_cells = cells;
    while (u_gen.gen_frame_cells != 0 && !tb_finished) @(posedge clk);
  endtask

  // Waits for the closing transition of the framed run in progress, and a number of clocks more.
  task automatic framed_run_end(input integer frames_before, input integer clocks_after);
    while (u_gen.gen_frames == frames_before && !tb_finished) @(posedge clk);
    while ($realtime < u_gen.gen_frame_close_ps && !tb_finished) @(posedge clk);
    repeat (clocks_after) @(posedge clk);
  endtask

  // Dropout 2 on random Bi-phase data: Bi-phase-L, -M and -S at 16 clocks a bit (+1 %) and at 32
  // (-1 %), +-1/8 bit of edge jitter. In lock a run between transitions is at most one bit and
  // holds one counted event, the one half a bit from the code's transitions (the wrap for
  // Bi-phase-L, whose transitions sit on every mid-cell; the mid event for -M and -S): no loss of
  // lock, every bit, over the given bit times after lock ("Lock detection"). A loss restarts the
  // scoreboard at the next lock, so that every figure is measured to the end; the verdict is the
  // caller's.
  localparam integer MARGIN_BIPHASE_DROPOUT = 2;

  task automatic dropout_margin_biphase(input integer bits, output integer failed);
    integer code;
    integer step;
    integer target;
    integer losses_before;
    integer checked;
    integer errors;
    integer slips;
    integer drops;
    integer align_fails;
    integer rearms;
    integer lag;
    integer bad;
    real    clocks;
    real    offset;
    failed = 0;
    for (code = CODE_BIPHL; code <= CODE_BIPHS; code = code + 1) begin
      for (step = 0; step < 2; step = step + 1) begin
        clocks = (step == 0) ? 16.0 : 32.0;
        offset = (step == 0) ? 0.01 : -0.01;
        case_begin(code, inc_of_clocks(clocks), code, offset, 0.125, 0);
        u_sb.sb_stop();
        cfg_dropout_bits = MARGIN_BIPHASE_DROPOUT[7:0];
        restart_and_lock(LOCK_LIMIT, "dropout 2, Bi-phase");
        losses_before = stat_lock_losses;
        checked       = 0;
        errors        = 0;
        slips         = 0;
        drops         = 0;
        align_fails   = 0;
        rearms        = 0;
        target        = exp_count + bits;
        while (exp_count < target && !tb_finished) begin
          run_bits((target - exp_count < 1000) ? target - exp_count : 1000);
          if (u_sb.sb_lock_drops != 0 || u_sb.sb_state == 0) begin
            checked     = checked + u_sb.sb_checked;
            errors      = errors + u_sb.sb_errors;
            slips       = slips + u_sb.sb_slips;
            drops       = drops + u_sb.sb_lock_drops;
            align_fails = align_fails + u_sb.sb_align_fails;
            rearms      = rearms + 1;
            u_sb.sb_clear();
            u_sb.sb_arm(SETTLE_BITS);
          end
        end
        @(posedge clk);
        lag = exp_count - (u_sb.sb_rx_count + u_sb.sb_offset);
        checked = checked + u_sb.sb_checked;
        errors = errors + u_sb.sb_errors;
        slips = slips + u_sb.sb_slips;
        drops = drops + u_sb.sb_lock_drops;
        align_fails = align_fails + u_sb.sb_align_fails;
        bad = (stat_lock_losses != losses_before || !stat_lock || errors != 0 || slips != 0 ||
               drops != 0 || align_fails != 0 || u_sb.sb_state != 4 || lag < 0 ||
               lag > LAG_LIMIT) ? 1 : 0;
        tb_total_checked = tb_total_checked + checked;
        $display(
            "PERF bs_dropout_margin code=%0d %s clocks_per_bit=%0.2f offset=%0.1f%% jitter=0.125 dropout=%0d lock_bits=%0.1f (limit %0d) bit_times_after_lock=%0d losses=%0d checked=%0d errors=%0d slips=%0d lock_drops=%0d align_fails=%0d scoreboard_restarts=%0d failed=%0d",
            code, code_name(code), clocks, offset * 100.0, MARGIN_BIPHASE_DROPOUT, tb_lock_bits,
            LOCK_LIMIT, bits, stat_lock_losses - losses_before, checked, errors, slips, drops,
            align_fails, rearms, bad);
        failed = failed + bad;
      end
    end
  endtask

  task automatic run_bs_dropout_margin();
    integer pick;
    integer code;
    integer run;
    integer losses_before;
    integer falls_before;
    integer frames_before;
    integer lost_runs;
    integer errors;
    integer slips;
    integer align_fails;
    integer long_bad;
    integer losses_start;
    integer falls_start;
    integer short_failed;
    integer long_failed;
    integer biphase_failed;
    real    shift;
    real    shift_min;
    real    shift_max;
    real    fall_bits;
    real    fall_min;
    real    fall_max;
    real    lock_worst;
    real    lock_total;
    short_failed = 0;
    long_failed  = 0;
    for (pick = 0; pick < 2; pick = pick + 1) begin
      code = (pick == 0) ? CODE_NRZL : CODE_RNRZL;
      case_begin(code, 32'h1000_0000, code, 0.01, 0.0, 0);
      u_sb.sb_stop();
      cfg_dropout_bits = MARGIN_DROPOUT[7:0];
      restart_and_lock(LOCK_LIMIT, "dropout 65");
      run_bits(300);
      check_clean("300 bits of random data before the runs");
      perf_line("before_runs");
      // Runs one bit time shorter than the dropout.
      lost_runs     = 0;
      errors        = 0;
      slips         = 0;
      align_fails   = 0;
      shift_min     = 1.0;
      shift_max     = -1.0;
      losses_before = stat_lock_losses;
      tb_lock_falls = 0;
      for (run = 0; run < MARGIN_SHORT_RUNS && !tb_finished; run = run + 1) begin
        falls_before = tb_lock_falls;
        shift        = -(0.0625 + 0.0625 * tb_uniform(0));
        if (shift < shift_min) shift_min = shift;
        if (shift > shift_max) shift_max = shift;
        frames_before = u_gen.gen_frames;
        framed_run_begin(64, shift);
        // A bit time after the closing transition: a loss by the run has come by then.
        framed_run_end(frames_before, $rtoi(tb_bit_ps / CLK_PS));
        if (tb_lock_falls != falls_before) begin
          // Counted, then the scoreboard starts afresh at the next lock, so that the remaining
          // runs are still measured (the frequency term restarts from 0 at a loss, so the
          // output may come back a bit off its old alignment).
          lost_runs = lost_runs + 1;
          $display("INFO: %s: run %0d of 64 bit times (opening %0.3f bit early): lock lost",
                   code_name(code), run, -shift);
          errors      = errors + u_sb.sb_errors;
          slips       = slips + u_sb.sb_slips;
          align_fails = align_fails + u_sb.sb_align_fails;
          u_sb.sb_clear();
          u_sb.sb_arm(SETTLE_BITS);
          tb_first_ps = u_gen.gen_frame_close_ps;
          wait_lock(LOCK_LIMIT, "after a run of 64 bit times that lost lock");
          run_bits(SETTLE_BITS + 32);
        end
        run_bits(100 + tb_below(41));
      end
      if (lost_runs == 0) begin
        // One scoreboard alignment held through the whole series.
        errors      = u_sb.sb_errors;
        slips       = u_sb.sb_slips;
        align_fails = u_sb.sb_align_fails;
      end else begin
        errors      = errors + u_sb.sb_errors;
        slips       = slips + u_sb.sb_slips;
        align_fails = align_fails + u_sb.sb_align_fails;
      end
      $display(
          "PERF bs_dropout_margin code=%0d %s clocks_per_bit=%0.2f dropout=%0d runs_of_64=%0d opening_early=%0.3f..%0.3f_bit runs_that_lost_lock=%0d lock_falls=%0d losses=%0d checked=%0d errors=%0d slips=%0d align_fails=%0d",
          code, code_name(code), tb_bit_ps / CLK_PS, MARGIN_DROPOUT, u_gen.gen_frames, -shift_max,
          -shift_min, lost_runs, tb_lock_falls, stat_lock_losses - losses_before, u_sb.sb_checked,
          errors, slips, align_fails);
      // A loss is counted and the test goes on to the other code and the long runs, so that every
      // figure is printed; the verdict comes at the end.
      if (lost_runs != 0 || tb_lock_falls != 0 || stat_lock_losses != losses_before)
        short_failed = short_failed + 1;
      if (u_gen.gen_frames != MARGIN_SHORT_RUNS) tb_fail("run_not_sent");
      if (errors != 0 || slips != 0 || align_fails != 0) tb_fail("bit_errors");
      check_clean("runs of 64 bit times");
      // Runs as long as the dropout.
      long_bad     = 0;
      losses_start = stat_lock_losses;
      falls_start  = tb_lock_falls;
      fall_min     = 1.0e9;
      fall_max     = -1.0e9;
      lock_worst   = 0.0;
      lock_total   = 0.0;
      for (run = 0; run < MARGIN_LONG_RUNS && !tb_finished; run = run + 1) begin
        losses_before = stat_lock_losses;
        falls_before  = tb_lock_falls;
        shift         = (run % 2 == 0) ? 0.0 : 0.0625 + 0.0625 * tb_uniform(0);
        frames_before = u_gen.gen_frames;
        framed_run_begin(65, shift);
        // The bits up to 63 bit times into the run, checked before the loss, then the scoreboard
        // stopped (it counts a lock fall while checking as an error) until the next lock.
        while ($realtime < u_gen.gen_frame_open_ps + 63.0 * tb_bit_ps && !tb_finished)
        @(posedge clk);
        if (u_sb.sb_errors != 0 || u_sb.sb_slips != 0 || u_sb.sb_lock_drops != 0) begin
          $display("ERROR: %s: %0d bit errors, %0d slips, %0d lock drops before run %0d's loss",
                   code_name(code), u_sb.sb_errors, u_sb.sb_slips, u_sb.sb_lock_drops, run);
          tb_fail("bit_errors");
        end
        tb_total_checked = tb_total_checked + u_sb.sb_checked;
        u_sb.sb_stop();
        // A bit time after the closing transition: the loss has come, or will not.
        framed_run_end(frames_before, $rtoi(tb_bit_ps / CLK_PS));
        fall_bits = (tb_fall_ps - u_gen.gen_frame_open_ps) / tb_bit_ps;
        if (tb_lock_falls != falls_before + 1 || stat_lock_losses != losses_before + 1 ||
            stat_lock || fall_bits < 64.0 || fall_bits > 65.0) begin
          long_bad = long_bad + 1;
          $display(
              "ERROR: %s: run %0d of 65 bit times (opening %0.3f bit late): %0d lock falls, %0d losses, lock %b, last fall %0.2f bit times after the opening transition (64 to 65)",
              code_name(code), run, shift, tb_lock_falls - falls_before,
              stat_lock_losses - losses_before, stat_lock, fall_bits);
        end
        if (fall_bits < fall_min) fall_min = fall_bits;
        if (fall_bits > fall_max) fall_max = fall_bits;
        u_sb.sb_clear();
        u_sb.sb_arm(SETTLE_BITS);
        tb_first_ps = u_gen.gen_frame_close_ps;
        wait_lock(LOCK_LIMIT, "after a run of 65 bit times");
        lock_total = lock_total + tb_lock_bits;
        if (tb_lock_bits > lock_worst) lock_worst = tb_lock_bits;
        run_bits(SETTLE_BITS + 32 + 60 + tb_below(41));
        check_clean("after a run of 65 bit times");
      end
      $display(
          "PERF bs_dropout_margin code=%0d %s runs_of_65=%0d losses=%0d lock_falls=%0d fall_after=%0.2f..%0.2f_bit_times (64 to 65) worst_lock_bits=%0.1f mean_lock_bits=%0.1f (limit %0d) runs_failed=%0d",
          code, code_name(code), u_gen.gen_frames - MARGIN_SHORT_RUNS,
          stat_lock_losses - losses_start, tb_lock_falls - falls_start, fall_min, fall_max,
          lock_worst, lock_total / $itor(MARGIN_LONG_RUNS), LOCK_LIMIT, long_bad);
      long_failed = long_failed + long_bad;
    end
    if (LONG_RUN == 0)
      $display(
          "INFO: Icarus runs 5,000 bit times after lock per Bi-phase code and rate at dropout 2, Verilator 20,000; the rest left out for time"
      );
    dropout_margin_biphase((LONG_RUN != 0) ? 20000 : 5000, biphase_failed);
    if (short_failed != 0) tb_fail("lock_lost_in_run_of_dropout_less_one");
    if (long_failed != 0) tb_fail("run_of_dropout_not_lost");
    if (biphase_failed != 0) tb_fail("biphase_lock_lost_at_dropout_2");
  endtask

  // Bi-phase-L, -M and -S after a restart: one stray transition within the first bit time, then
  // 0.3 to 1.3 bit times later the code's ambiguous pattern (-L all ones or all zeros, -M all
  // ones, -S all zeros) at a random phase for 300 bits, then random data; 16, 32 and 64 clocks
  // per bit in turn, the line within +-0.5 %. Three sets: no jitter at the defaults (W = 32);
  // +-1/8 bit of edge jitter at W = 16 (lock count 13, unlock count 8); the same jitter at the
  // defaults. The stray moves the lead by one, far short of the half-bit margin, and a flip needs
  // a window with the in-phase count for lock, so that transitions classed at the quarter-bit
  // border while the loop pulls in cannot make one ("Bi-phase half-bit ambiguity"): no lock and no
  // flip from the restart to the end of the pattern (through 4 clocks after the first cell of
  // random data starts, while the pattern's last transitions pass the block), lock within 256 bit
  // times of the random data, no wrong out_bit while stat_lock is 1 (the timed bit monitor, from
  // the restart on), and every bit checked by the scoreboard after lock. Failures are counted over
  // every acquisition of every set first.
  localparam integer STRAY_PATTERN_BITS = 300;
  localparam integer STRAY_SETS = 3;

  // Acquisitions per code of each set (Icarus: a tenth; both a multiple of the three rates).
  function integer stray_rounds(input integer set);
    if (LONG_RUN != 0) stray_rounds = (set == 2) ? 150 : 300;
    else stray_rounds = (set == 2) ? 15 : 30;
  endfunction

  task automatic run_bs_ambiguity_stray();
    integer code;
    integer round;
    integer rounds;
    integer rate;
    integer set;
    integer acquisitions  [0:2];
    integer pattern_locks [0:2];
    integer pattern_flips [0:2];
    integer late_locks    [0:2];
    integer wrong_pattern [0:2];
    integer wrong_data    [0:2];
    integer scoreboard_bad[0:2];
    real    lock_worst    [0:2];
    real    lock_total    [0:2];
    integer locks         [0:2];
    real    worst_distance[0:2];
    integer wrong_before;
    integer cells_before;
    integer failures;
    integer skips_before;
    integer checks_before;
    real    gap_bits;
    real    deadline_ps;
    real    jitter;
    failures = 0;
    if (LONG_RUN == 0)
      $display(
          "INFO: Icarus runs 30, 30 and 15 acquisitions per code in the three sets (a third per rate), Verilator 300, 300 and 150; the rest left out for time"
      );
    for (set = 0; set < STRAY_SETS; set = set + 1) begin
      rounds = stray_rounds(set);
      jitter = (set == 0) ? 0.0 : 0.125;
      for (code = CODE_BIPHL; code <= CODE_BIPHS; code = code + 1) begin
        // From reset; each acquisition then starts with a restart that samples its rate.
        u_sb.sb_stop();
        line_stop();
        tm_on = 1'b0;
        rst_n = 1'b0;
        set_defaults();
        if (set == 1) begin
          cfg_lock_window  = 2'd0;
          cfg_lock_count   = 8'd13;
          cfg_unlock_count = 8'd8;
        end
        cfg_line_code = code[2:0];
        tb_inc        = inc_of_clocks(16.0);
        cfg_nco_inc   = tb_inc;
        tb_cases      = tb_cases + 1;
        u_gen.gen_reset(tb_seed * 7919 + tb_cases, 15'h7fff);
        line_set(code, 0.0, jitter, 0);
        u_sb.sb_clear();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        repeat (4) @(negedge clk);
        tm_lag_bits   = (code == CODE_BIPHL) ? 1 : 2;
        skips_before  = tm_skips;
        checks_before = tm_checked;
        for (rate = 0; rate < 3; rate = rate + 1) begin
          acquisitions[rate]   = 0;
          pattern_locks[rate]  = 0;
          pattern_flips[rate]  = 0;
          late_locks[rate]     = 0;
          wrong_pattern[rate]  = 0;
          wrong_data[rate]     = 0;
          scoreboard_bad[rate] = 0;
          lock_worst[rate]     = 0.0;
          lock_total[rate]     = 0.0;
          locks[rate]          = 0;
          worst_distance[rate] = 0.0;
        end
        for (round = 0; round < rounds && !tb_finished; round = round + 1) begin
          rate = round % 3;
          u_sb.sb_stop();
          tm_on = 1'b0;
          line_stop();
          tb_inc      = inc_of_clocks($itor(16 << rate));
          cfg_nco_inc = tb_inc;
          line_set(code, (2.0 * tb_uniform(0) - 1.0) * 0.005, jitter, 0);
          repeat (tb_below(16)) @(negedge clk);
          fl_lock_clocks = 0;
          fl_flips       = 0;
          @(negedge clk);
          restart = 1'b1;
          @(negedge clk);
          // From the clock after the restart's edge on.
          restart      = 1'b0;
          fl_on        = 1'b1;
          tm_on        = 1'b1;
          tm_worst     = 0.0;
          wrong_before = tm_wrong;
          // The stray transition, within the first bit time after the restart's edge.
          #(tb_uniform(0) * (tb_bit_ps - CLK_PS));
          u_gen.gen_toggle();
          gap_bits            = 0.3 + tb_uniform(0);
          u_gen.gen_run_dense = 1'b1;
          u_gen.gen_run_level = (code == CODE_BIPHL) ? tb_below(2) : -1;
          cells_before        = u_gen.gen_run_cells;
          u_gen.gen_run_left  = STRAY_PATTERN_BITS;
          u_gen.gen_next_ps   = $realtime + gap_bits * tb_bit_ps;
          u_gen.gen_on        = 1'b1;
          while (u_gen.gen_run_left > 0 && !tb_finished) @(posedge clk);
          u_gen.gen_run_dense = 1'b0;
          u_gen.gen_run_level = -1;
          // The first cell of random data.
          tb_first_ps         = u_gen.gen_next_ps;
          while ($realtime < tb_first_ps + 4.0 * CLK_PS && !tb_finished) @(posedge clk);
          fl_on = 1'b0;
          if (u_gen.gen_run_cells - cells_before != STRAY_PATTERN_BITS) tb_fail("pattern_not_sent");
          acquisitions[rate]  = acquisitions[rate] + 1;
          wrong_pattern[rate] = wrong_pattern[rate] + tm_wrong - wrong_before;
          if (fl_lock_clocks != 0) pattern_locks[rate] = pattern_locks[rate] + 1;
          if (fl_flips != 0) pattern_flips[rate] = pattern_flips[rate] + 1;
          if (fl_lock_clocks != 0 || fl_flips != 0) begin
            $display("INFO: %s at %0d clocks per bit, W = %0d, jitter %0.3f, acquisition %0d:",
                     code_name(code), 16 << rate, (set == 1) ? 16 : 32, jitter, round);
            $display(
                "INFO: %0d clocks of lock, %0d flips in the pattern (stray %0.2f bit before it)",
                fl_lock_clocks, fl_flips, gap_bits);
          end
          // Random data: lock, then the scoreboard's checks from its alignment at lock.
          wrong_before = tm_wrong;
          u_sb.sb_clear();
          u_sb.sb_arm(SETTLE_BITS);
          deadline_ps = tb_first_ps + $itor(LOCK_LIMIT + 1) * tb_bit_ps;
          while (!stat_lock && $realtime < deadline_ps && !tb_finished) @(posedge clk);
          tb_lock_bits = ($realtime - tb_first_ps) / tb_bit_ps;
          if (!stat_lock || tb_lock_bits > $itor(LOCK_LIMIT)) begin
            late_locks[rate] = late_locks[rate] + 1;
            $display(
                "INFO: %s at %0d clocks per bit, W = %0d, jitter %0.3f, acquisition %0d: no lock within %0d bit times",
                code_name(code), 16 << rate, (set == 1) ? 16 : 32, jitter, round, LOCK_LIMIT);
          end else begin
            locks[rate]      = locks[rate] + 1;
            lock_total[rate] = lock_total[rate] + tb_lock_bits;
            if (tb_lock_bits > lock_worst[rate]) lock_worst[rate] = tb_lock_bits;
            if (tb_lock_bits > tb_worst_lock) tb_worst_lock = tb_lock_bits;
            run_bits(SETTLE_BITS + 32 + 48);
            @(posedge clk);
            if (u_sb.sb_state != 4 || u_sb.sb_errors != 0 || u_sb.sb_slips != 0 ||
                u_sb.sb_lock_drops != 0) begin
              scoreboard_bad[rate] = scoreboard_bad[rate] + 1;
              $display(
                  "INFO: %s at %0d clocks per bit, W = %0d, jitter %0.3f, acquisition %0d: scoreboard state %0d, %0d errors, %0d slips, %0d lock drops in %0d bits",
                  code_name(code), 16 << rate, (set == 1) ? 16 : 32, jitter, round, u_sb.sb_state,
                  u_sb.sb_errors, u_sb.sb_slips, u_sb.sb_lock_drops, u_sb.sb_checked);
            end
            tb_total_checked = tb_total_checked + u_sb.sb_checked;
          end
          wrong_data[rate] = wrong_data[rate] + tm_wrong - wrong_before;
          if (tm_worst > worst_distance[rate]) worst_distance[rate] = tm_worst;
        end
        tm_on = 1'b0;
        for (rate = 0; rate < 3; rate = rate + 1) begin
          $display(
              "PERF bs_ambiguity_stray code=%0d %s window=%0d jitter=%0.3f clocks_per_bit=%0d acquisitions=%0d locked_in_pattern=%0d flipped_in_pattern=%0d late_locks=%0d worst_lock_bits=%0.1f mean_lock_bits=%0.1f (limit %0d) wrong_in_lock_pattern=%0d wrong_in_lock_data=%0d scoreboard_failed=%0d worst_strobe_distance=%0.1f_clocks (limit %0.1f)",
              code, code_name(code), (set == 1) ? 16 : 32, jitter, 16 << rate, acquisitions[rate],
              pattern_locks[rate], pattern_flips[rate], late_locks[rate], lock_worst[rate],
              (locks[rate] > 0) ? lock_total[rate] / $itor(locks[rate]) : 0.0, LOCK_LIMIT,
              wrong_pattern[rate], wrong_data[rate], scoreboard_bad[rate], worst_distance[rate],
              $itor(16 << rate) / 4.0);
          failures = failures + pattern_locks[rate] + pattern_flips[rate] + late_locks[rate] +
              wrong_pattern[rate] + wrong_data[rate] + scoreboard_bad[rate];
        end
        $display(
            "PERF bs_ambiguity_stray code=%0d %s window=%0d jitter=%0.3f strobes_checked_in_lock=%0d skips=%0d",
            code, code_name(code), (set == 1) ? 16 : 32, jitter, tm_checked - checks_before,
            tm_skips - skips_before);
        failures = failures + tm_skips - skips_before;
      end
    end
    if (failures != 0) tb_fail("ambiguous_pattern_after_stray");
  endtask

  // The half-bit flip next to each cell event, and restarts that change the rate next to a wrap.
  `include "bs_timing_tests.svh"
  // Lock declared only from a settled loop, checked at every strobe in lock (bs_settled_lock).
  `include "bs_lock_tests.svh"
  // Bi-phase decisions next to edges displaced by the rated jitter (bs_biphase_margin).
  `include "bs_margin_tests.svh"
  // Acquisitions at the kp steps of the mean limit, every strobe in lock checked (bs_kp_steps).
  `include "bs_kp_tests.svh"
  // Acquisitions at windows of 64 and 128 transitions, every strobe in lock checked (bs_wide_window).
  `include "bs_window_tests.svh"
  // Long runs in lock at every recommended kp and ki with the rated jitter (bs_gain_jitter and its
  // kp-2 runs bs_gain_jitter_ki5, _ki6, _ki7).
  `include "bs_gain_tests.svh"

  // ---------------------------------------------------------------- main
  initial begin : main
    integer limit;
    tb_finished      = 1'b0;
    tb_cycle         = 0;
    tb_cycle_limit   = 1000000;
    rst_n            = 1'b0;
    cfg_line_code    = 3'd0;
    cfg_nco_inc      = 32'h2000_0000;
    tb_inc           = 32'h2000_0000;
    tb_code          = 0;
    tb_offset        = 0.0;
    tb_bit_ps        = 8.0 * CLK_PS;
    tb_first_ps      = 0.0;
    tb_lock_ps       = -1.0;
    tb_lock_bits     = 0.0;
    tb_lock_rises    = 0;
    tb_lock_falls    = 0;
    tb_lock_prev     = 1'b0;
    tb_cases         = 0;
    tb_inc_line      = 32'd0;
    tb_loss_watch    = 1'b0;
    tb_loss_prev     = 0;
    tb_loss_bad      = 0;
    tb_prefix        = 1'b0;
    tb_total_checked = 0;
    tb_worst_lock    = 0.0;
    oc_on            = 1'b0;
    sm_on            = 1'b0;
    sm_bad           = 0;
    sm_bit_prev      = 1'b0;
    sm_data_prev     = 1'b0;
    fc_on            = 1'b0;
    fc_limit         = 0;
    fc_beyond        = 0;
    fc_max           = 0;
    fc_min           = 0;
    sg_on            = 1'b0;
    sg_start         = 0;
    sg_cycles        = 0;
    sg_hash          = 32'd0;
    fs_on            = 1'b0;
    fs_prev          = 0;
    fs_max_step      = 0;
    fs_updates       = 0;
    tb_fall_ps       = 0.0;
    tm_on            = 1'b0;
    tm_lag_bits      = 1;
    tm_checked       = 0;
    tm_wrong         = 0;
    tm_off           = 0;
    tm_skips         = 0;
    tm_last          = -1;
    tm_worst         = 0.0;
    tm_window_bits   = 0.25;
    fl_on            = 1'b0;
    fl_lock_clocks   = 0;
    fl_flips         = 0;
    rp_on            = 1'b0;
    rp_edge          = 0;
    rp_restart_edge  = 0;
    rp_change_edge   = -1;
    rp_clk_prev      = 1'b0;
    rp_phases        = 0;
    rp_min_phase     = 1000000;
    rp_flips         = 0;
    rp_print_left    = 0;
    set_defaults();
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    tb_seed = 71;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d", tb_test, tb_seed);
    tb_rng = tb_next(tb_seed ^ 32'h1357_9bdf);
    // Cycle watchdogs, well above each test's own length (if chains: Icarus does not compare
    // strings in a case statement).
    limit  = 0;
    if (tb_test == "bs_codes" || tb_test == "bs_xinit") limit = 2000000;
    else if (tb_test == "bs_rates") limit = (LONG_RUN != 0) ? 200000000 : 30000000;
    else if (tb_test == "bs_offset") limit = 2000000;
    else if (tb_test == "bs_acquire") limit = 40000000;
    else if (tb_test == "bs_jitter") limit = 100000000;
    else if (tb_test == "bs_glitch") limit = 10000000;
    else if (tb_test == "bs_long_run") limit = 2000000;
    else if (tb_test == "bs_dropout") limit = 2000000;
    else if (tb_test == "bs_ambiguity") limit = 2000000;
    else if (tb_test == "bs_outclk") limit = 3000000;
    else if (tb_test == "bs_restart") limit = (LONG_RUN != 0) ? 12000000 : 3000000;
    else if (tb_test == "bs_reset") limit = 2000000;
    else if (tb_test == "bs_config") limit = 4000000;
    else if (tb_test == "bs_counters") limit = 60000000;
    else if (tb_test == "bs_lock_edges") limit = 400000;
    else if (tb_test == "bs_freq_clamp") limit = 1000000;
    else if (tb_test == "bs_low_clamp") limit = 400000;
    else if (tb_test == "bs_dropout_idle") limit = 600000;
    else if (tb_test == "bs_config_edges") limit = (LONG_RUN != 0) ? 60000000 : 400000;
    else if (tb_test == "bs_dropout_margin") limit = 20000000;
    else if (tb_test == "bs_ambiguity_stray") limit = (LONG_RUN != 0) ? 80000000 : 8000000;
    else if (tb_test == "bs_flip_edges") limit = (LONG_RUN != 0) ? 60000000 : 6000000;
    else if (tb_test == "bs_rate_restart") limit = 20000000;
    else if (tb_test == "bs_settled_lock") limit = SETTLED_LOCK_CYCLES;
    else if (tb_test == "bs_biphase_margin") limit = BIPHASE_MARGIN_CYCLES;
    else if (tb_test == "bs_kp_steps") limit = KP_STEPS_CYCLES;
    else if (tb_test == "bs_wide_window") limit = WIDE_WINDOW_CYCLES;
    else if (tb_test == "bs_gain_jitter_ki5" || tb_test == "bs_gain_jitter_ki6" ||
             tb_test == "bs_gain_jitter_ki7")
      limit = GAIN_KP2_CYCLES;
    else if (tb_test == "bs_gain_jitter") limit = GAIN_PAIRS_CYCLES;
    if (limit == 0) begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    tb_cycle_limit = limit;
    repeat (2) @(negedge clk);
    if (tb_test == "bs_codes" || tb_test == "bs_xinit") run_bs_codes();
    else if (tb_test == "bs_rates") run_bs_rates();
    else if (tb_test == "bs_offset") run_bs_offset();
    else if (tb_test == "bs_acquire") run_bs_acquire();
    else if (tb_test == "bs_jitter") run_bs_jitter();
    else if (tb_test == "bs_glitch") run_bs_glitch();
    else if (tb_test == "bs_long_run") run_bs_long_run();
    else if (tb_test == "bs_dropout") run_bs_dropout();
    else if (tb_test == "bs_ambiguity") run_bs_ambiguity();
    else if (tb_test == "bs_outclk") run_bs_outclk();
    else if (tb_test == "bs_restart") run_bs_restart();
    else if (tb_test == "bs_reset") run_bs_reset();
    else if (tb_test == "bs_config") run_bs_config();
    else if (tb_test == "bs_counters") run_bs_counters();
    else if (tb_test == "bs_lock_edges") run_bs_lock_edges();
    else if (tb_test == "bs_freq_clamp") run_bs_freq_clamp();
    else if (tb_test == "bs_low_clamp") run_bs_low_clamp();
    else if (tb_test == "bs_dropout_idle") run_bs_dropout_idle();
    else if (tb_test == "bs_config_edges") run_bs_config_edges();
    else if (tb_test == "bs_dropout_margin") run_bs_dropout_margin();
    else if (tb_test == "bs_ambiguity_stray") run_bs_ambiguity_stray();
    else if (tb_test == "bs_flip_edges") run_bs_flip_edges();
    else if (tb_test == "bs_rate_restart") run_bs_rate_restart();
    else if (tb_test == "bs_settled_lock") run_bs_settled_lock();
    else if (tb_test == "bs_biphase_margin") run_bs_biphase_margin();
    else if (tb_test == "bs_kp_steps") run_bs_kp_steps();
    else if (tb_test == "bs_wide_window") run_bs_wide_window();
    else if (tb_test == "bs_gain_jitter_ki5") run_bs_gain_jitter(0, 0);
    else if (tb_test == "bs_gain_jitter_ki6") run_bs_gain_jitter(1, 1);
    else if (tb_test == "bs_gain_jitter_ki7") run_bs_gain_jitter(2, 2);
    else if (tb_test == "bs_gain_jitter") run_bs_gain_jitter(GJ_LONG_PAIRS, GJ_PAIRS - 1);
    if (!tb_finished) begin
      $display("INFO: %0d cases, %0d output bits checked, worst lock %0.1f bit times", tb_cases,
               tb_total_checked, tb_worst_lock);
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
