// tb_fast_expander.sv: self-checking top-level testbench of fast_expander.
// +test=fx_exhaustive|fx_corners|fx_round_trip|fx_stream|fx_reserved_stream|fx_reset|fx_xinit|
// fx_perf, +seed=<n>. Expected counts come from the table model fx_table_pkg, the round trip
// from the compressor's reference model fc_ref_pkg; the scoreboard takes every handshake from
// the ports at the edge where it happens and names no signal inside the design.
module tb_fast_expander;
  import fx_table_pkg::*;
  import fc_ref_pkg::*;

  parameter integer TAG_W = 8;

  localparam integer OFFER_DEPTH = 1024;
  localparam integer EXP_DEPTH = 16;
  localparam integer MODEL_ENTRIES = 2048;
  // rst_n rises between edges; the synchronizer releases at the 2nd edge after it and
  // code_ready's flop rises at the 3rd, so this monitor, which reads the values from before each
  // edge's update, first sees code_ready high at the 4th edge.
  localparam integer READY_EDGE = 4;
  // The output register and the two entries of the stage-1 skid buffer.
  localparam integer MAX_INSIDE = 3;
  // Longest time without a handshake while beats are pending; stalls are at most 300 cycles.
  localparam integer STALL_LIMIT = 2000;
  // Specification targets: latency at most 3 clocks, a run of N beats at most N + 3 clocks.
  localparam integer PERF_BEATS = 1000;
  localparam integer PERF_LATENCY_LIMIT = 3;
  localparam integer PERF_RUN_SLACK = 3;
  // Beats of the round trip: the legal ranges of 14->8, 16->8 and 12->8, each under two rules.
  localparam integer RT_WORDS = 16384 + 65536 + 32768;
  localparam integer STEPS = 11;

  // ---------------------------------------------------------------- ports
  reg              clk;
  reg              rst_n;
  reg              code_valid;
  wire             code_ready;
  reg  [      7:0] code_byte;
  reg  [      1:0] code_mode;
  reg              code_last;
  reg  [TAG_W-1:0] code_tag;
  reg              rule_mid;
  wire             count_valid;
  reg              count_ready;
  wire [     15:0] count_value;
  wire [      3:0] count_step;
  wire             count_error;
  wire             count_last;
  wire [TAG_W-1:0] count_tag;

  fast_expander #(
      .TAG_W(TAG_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_valid (code_valid),
      .code_ready (code_ready),
      .code_byte  (code_byte),
      .code_mode  (code_mode),
      .code_last  (code_last),
      .code_tag   (code_tag),
      .rule_mid   (rule_mid),
      .count_valid(count_valid),
      .count_ready(count_ready),
      .count_value(count_value),
      .count_step (count_step),
      .count_error(count_error),
      .count_last (count_last),
      .count_tag  (count_tag)
  );

  // ---------------------------------------------------------------- testbench state
  string              tb_test;
  integer             tb_seed;
  integer             tb_cycle_limit;
  reg                 tb_finished;
  integer             tb_cycle;
  integer             tb_stall;
  // One generator per process, so that both simulators draw the same numbers whatever order
  // they run the processes of one edge in.
  reg     [     31:0] tb_gen_rng;
  reg     [     31:0] tb_drv_rng;
  reg     [     31:0] tb_bp_rng;

  // Table model, cached: index {mode, code, rule_mid}.
  reg     [     15:0] tb_tm_value          [0:MODEL_ENTRIES-1];
  reg     [      3:0] tb_tm_step           [0:MODEL_ENTRIES-1];
  reg                 tb_tm_error          [0:MODEL_ENTRIES-1];

  // Beats waiting to be offered, oldest first. Kind: 0 plain, 1 a code of the round trip.
  reg     [      7:0] tb_of_byte           [  0:OFFER_DEPTH-1];
  reg     [      1:0] tb_of_mode           [  0:OFFER_DEPTH-1];
  reg                 tb_of_last           [  0:OFFER_DEPTH-1];
  reg     [TAG_W-1:0] tb_of_tag            [  0:OFFER_DEPTH-1];
  reg                 tb_of_rule           [  0:OFFER_DEPTH-1];
  integer             tb_of_gap            [  0:OFFER_DEPTH-1];
  integer             tb_of_kind           [  0:OFFER_DEPTH-1];
  integer             tb_of_head;
  integer             tb_of_count;

  // Sender: the beat on the port, and its knobs (percentages).
  integer             tb_cur_kind;
  integer             tb_drv_idle;
  integer             tb_drv_reset_seen;
  integer             tb_kn_rule_noise;
  integer             tb_kn_rude;
  integer             tb_withdrawn;
  integer             tb_rude_events;
  // Consumer: percentage of cycles ready, and long stalls (per mille of cycles, length range).
  integer             tb_kn_ready_pct;
  integer             tb_kn_stall_pm;
  integer             tb_kn_stall_min;
  integer             tb_kn_stall_max;
  integer             tb_bp_stall_left;

  // Accepted beats, oldest first, until delivered.
  reg     [     15:0] tb_ex_value          [    0:EXP_DEPTH-1];
  reg     [      3:0] tb_ex_step           [    0:EXP_DEPTH-1];
  reg                 tb_ex_error          [    0:EXP_DEPTH-1];
  reg                 tb_ex_last           [    0:EXP_DEPTH-1];
  reg     [TAG_W-1:0] tb_ex_tag            [    0:EXP_DEPTH-1];
  reg     [      7:0] tb_ex_byte           [    0:EXP_DEPTH-1];
  reg     [      1:0] tb_ex_mode           [    0:EXP_DEPTH-1];
  reg                 tb_ex_rule           [    0:EXP_DEPTH-1];
  integer             tb_ex_kind           [    0:EXP_DEPTH-1];
  integer             tb_ex_accept         [    0:EXP_DEPTH-1];
  integer             tb_ex_seen           [    0:EXP_DEPTH-1];
  integer             tb_ex_head;
  integer             tb_inside;

  // Monitor state.
  integer             tb_reset_events;
  integer             tb_mon_reset_seen;
  integer             tb_release_edges;
  reg                 tb_acc_prev;
  reg                 tb_hold_prev;
  reg     [     15:0] tb_hold_value;
  reg     [      3:0] tb_hold_step;
  reg                 tb_hold_error;
  reg                 tb_hold_last;
  reg     [TAG_W-1:0] tb_hold_tag;
  reg                 tb_xfer_prev;
  reg                 tb_valid_prev;
  reg                 tb_any_accepted;
  reg     [      1:0] tb_prev_mode;
  reg                 tb_prev_rule;
  integer             tb_accepted;
  integer             tb_checked;
  integer             tb_dropped;
  integer             tb_mode_checked      [              0:3];
  // The block's expansion of each code of the round trip, index {mode, code, rule_mid}.
  reg     [     15:0] tb_rt_value          [0:MODEL_ENTRIES-1];
  reg     [      3:0] tb_rt_step           [0:MODEL_ENTRIES-1];
  reg                 tb_rt_seen           [0:MODEL_ENTRIES-1];
  reg                 tb_perf_on;
  integer             tb_perf_first_accept;
  integer             tb_perf_last_accept;
  integer             tb_perf_last_deliver;
  integer             tb_perf_lat_min;
  integer             tb_perf_lat_max;
  integer             tb_perf_beats;

  // Cover counters of the test plan's cover points, as the ports show them.
  reg                 tb_cov_code          [0:MODEL_ENTRIES-1];
  integer             tb_cov_step          [        0:STEPS-1];
  integer             tb_cov_step0_mid;
  integer             tb_cov_illegal_codes;
  integer             tb_cov_rsvd;
  integer             tb_cov_rsvd_pair;
  integer             tb_cov_rsvd_after    [              0:2];
  integer             tb_cov_rsvd_before   [              0:2];
  integer             tb_cov_mode_change;
  integer             tb_cov_rule_change;
  integer             tb_cov_last;
  integer             tb_cov_tag_zero;
  integer             tb_cov_tag_ones;
  integer             tb_cov_gap;
  integer             tb_cov_in_held;
  integer             tb_cov_out_held;
  integer             tb_cov_full;
  integer             tb_cov_both;
  integer             tb_cov_rst_inside    [              0:3];
  integer             tb_cov_rst_held;
  integer             tb_cov_rst_short;

  // Scratch of the monitor.
  integer             tb_mon_index;
  integer             tb_mon_slot;
  integer             tb_mon_latency;
  reg                 tb_mon_accept;
  reg                 tb_mon_deliver;
  reg                 tb_mon_exp_valid;
  reg                 tb_mon_exp_ready;
  reg     [      8:0] tb_mon_code;

  // ---------------------------------------------------------------- functions
  function [31:0] tb_next(input [31:0] state);
    reg [31:0] value;
    value   = state;
    value   = value ^ (value << 13);
    value   = value ^ (value >> 17);
    value   = value ^ (value << 5);
    tb_next = value;
  endfunction

  // Uniform value in 0 .. limit-1 from the generator of the test process (0 below a limit of 1).
  function integer tb_below(input integer limit);
    tb_gen_rng = tb_next(tb_gen_rng);
    if (limit < 1) tb_below = 0;
    else tb_below = {1'b0, tb_gen_rng[30:0]} % limit;
  endfunction

  function integer tb_drv_below(input integer limit);
    tb_drv_rng = tb_next(tb_drv_rng);
    if (limit < 1) tb_drv_below = 0;
    else tb_drv_below = {1'b0, tb_drv_rng[30:0]} % limit;
  endfunction

  function integer tb_bp_below(input integer limit);
    tb_bp_rng = tb_next(tb_bp_rng);
    if (limit < 1) tb_bp_below = 0;
    else tb_bp_below = {1'b0, tb_bp_rng[30:0]} % limit;
  endfunction

  function integer tb_model_index(input [1:0] mode, input [7:0] code, input rule);
    tb_model_index = {21'd0, mode, code, rule};
  endfunction

  function string tb_mode_name(input [1:0] mode);
    case (mode)
      TM_MODE_14TO8: tb_mode_name = "14to8";
      TM_MODE_16TO8: tb_mode_name = "16to8";
      TM_MODE_12TO8: tb_mode_name = "12to8";
      default:       tb_mode_name = "reserved";
    endcase
  endfunction

  function integer tb_int2(input [1:0] value);
    tb_int2 = {30'd0, value};
  endfunction

  function integer tb_int8(input [7:0] value);
    tb_int8 = {24'd0, value};
  endfunction

  function integer tb_int16(input [15:0] value);
    tb_int16 = {16'd0, value};
  endfunction

  // A tag with all-zero and all-ones often; TAG_W is at most 32 (checked at the start).
  function [TAG_W-1:0] tb_rand_tag();
    integer        pick;
    reg     [31:0] bits;
    pick       = tb_below(8);
    tb_gen_rng = tb_next(tb_gen_rng);
    bits       = tb_gen_rng;
    if (pick == 0) tb_rand_tag = {TAG_W{1'b0}};
    else if (pick == 1) tb_rand_tag = {TAG_W{1'b1}};
    else tb_rand_tag = bits[TAG_W-1:0];
  endfunction

  function [7:0] tb_rand_byte();
    tb_gen_rng   = tb_next(tb_gen_rng);
    tb_rand_byte = tb_gen_rng[7:0];
  endfunction

  function tb_rand_bit(input integer one_in);
    tb_rand_bit = (tb_below(one_in) == 0);
  endfunction

  // Mode 0 to limit-1.
  function [1:0] tb_rand_mode(input integer limit);
    integer value;
    value        = tb_below(limit);
    tb_rand_mode = value[1:0];
  endfunction

  function [31:0] tb_drv_bits();
    tb_drv_rng  = tb_next(tb_drv_rng);
    tb_drv_bits = tb_drv_rng;
  endfunction

  function [TAG_W-1:0] tb_drv_tag();
    reg [31:0] bits;
    bits       = tb_drv_bits();
    tb_drv_tag = bits[TAG_W-1:0];
  endfunction

  task automatic tb_fail(input string reason);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: FAIL %s %s", tb_test, reason);
      $fatal(1);
    end
  endtask

  // Builds the cached table: every code of every mode under both rules, from the row search.
  task automatic tb_build_model();
    reg     [21:0] expansion;
    integer        mode;
    integer        code;
    integer        rule;
    integer        index;
    for (mode = 0; mode < 4; mode = mode + 1) begin
      for (code = 0; code < 256; code = code + 1) begin
        for (rule = 0; rule < 2; rule = rule + 1) begin
          expansion = tm_expand(mode[1:0], code[7:0], rule[0]);
          if (expansion[21]) begin
            $display("ERROR: table model: mode %s code %h has no run of 2^s legal words",
                     tb_mode_name(mode[1:0]), code[7:0]);
            tb_fail("table_model");
          end
          index              = tb_model_index(mode[1:0], code[7:0], rule[0]);
          tb_tm_error[index] = expansion[20];
          tb_tm_step[index]  = expansion[19:16];
          tb_tm_value[index] = expansion[15:0];
        end
      end
    end
  endtask

  // ---------------------------------------------------------------- clock and reset events
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Classifies where each reset lands, for the reset cover points; the counts are those after
  // the last edge.
  always @(negedge rst_n) begin
    tb_reset_events = tb_reset_events + 1;
    if (tb_cycle > 0 && tb_inside >= 0 && tb_inside <= 3)
      tb_cov_rst_inside[tb_inside] = tb_cov_rst_inside[tb_inside] + 1;
    if (tb_cycle > 0 && count_valid === 1'b1 && count_ready === 1'b0)
      tb_cov_rst_held = tb_cov_rst_held + 1;
  end

  // ---------------------------------------------------------------- sender
  // Offers the queued beats in order; a beat and its payload hold while valid and not ready,
  // except where the test asks for a rude sender; the payload carries noise while valid is low.
  always @(posedge clk) begin : sender
    reg        offering;
    reg [31:0] drv_bits;
    offering = code_valid;
    if (tb_drv_reset_seen != tb_reset_events) begin
      tb_drv_reset_seen = tb_reset_events;
      // The sender is reset with the block: it withdraws its offer or offers it again.
      if (offering && tb_drv_below(2) == 0) begin
        tb_of_head   = (tb_of_head + 1) % OFFER_DEPTH;
        tb_of_count  = tb_of_count - 1;
        tb_withdrawn = tb_withdrawn + 1;
        offering     = 1'b0;
        tb_drv_idle  = 0;
      end
    end
    if (offering && code_ready) begin
      tb_of_head  = (tb_of_head + 1) % OFFER_DEPTH;
      tb_of_count = tb_of_count - 1;
      offering    = 1'b0;
      tb_drv_idle = 0;
    end
    if (offering) begin
      if (tb_kn_rude > 0 && tb_drv_below(100) < tb_kn_rude) begin
        tb_rude_events = tb_rude_events + 1;
        if (tb_drv_below(2) == 0) begin
          // Withdrawn before ready: offered again after its gap.
          offering    = 1'b0;
          tb_drv_idle = 0;
          code_valid <= 1'b0;
        end else begin
          // Changed while not ready: the block takes what is on the port at its edge.
          drv_bits               = tb_drv_bits();
          tb_of_byte[tb_of_head] = drv_bits[7:0];
          tb_of_mode[tb_of_head] = (drv_bits[9:8] == 2'd3) ? 2'd0 : drv_bits[9:8];
          tb_of_last[tb_of_head] = drv_bits[10];
          tb_of_tag[tb_of_head]  = tb_drv_tag();
          tb_of_kind[tb_of_head] = 0;
          code_byte   <= tb_of_byte[tb_of_head];
          code_mode   <= tb_of_mode[tb_of_head];
          code_last   <= tb_of_last[tb_of_head];
          code_tag    <= tb_of_tag[tb_of_head];
          tb_cur_kind <= 0;
        end
      end
      // rule_mid is no payload: it may change while a beat waits.
      if (tb_kn_rule_noise > 0 && tb_drv_below(100) < tb_kn_rule_noise) begin
        drv_bits = tb_drv_bits();
        rule_mid <= drv_bits[0];
      end
    end
    if (!offering) begin
      if (tb_of_count > 0 && tb_drv_idle >= tb_of_gap[tb_of_head]) begin
        code_valid  <= 1'b1;
        code_byte   <= tb_of_byte[tb_of_head];
        code_mode   <= tb_of_mode[tb_of_head];
        code_last   <= tb_of_last[tb_of_head];
        code_tag    <= tb_of_tag[tb_of_head];
        rule_mid    <= tb_of_rule[tb_of_head];
        tb_cur_kind <= tb_of_kind[tb_of_head];
      end else begin
        tb_drv_idle = tb_drv_idle + 1;
        drv_bits    = tb_drv_bits();
        code_valid <= 1'b0;
        code_byte  <= drv_bits[7:0];
        code_mode  <= drv_bits[9:8];
        code_last  <= drv_bits[10];
        code_tag   <= tb_drv_tag();
        if (tb_kn_rule_noise > 0 && tb_drv_below(100) < tb_kn_rule_noise) rule_mid <= drv_bits[11];
      end
    end
  end

  // ---------------------------------------------------------------- consumer
  always @(posedge clk) begin
    if (tb_bp_stall_left > 0) begin
      tb_bp_stall_left = tb_bp_stall_left - 1;
      count_ready <= 1'b0;
    end else if (tb_kn_stall_pm > 0 && tb_bp_below(1000) < tb_kn_stall_pm) begin
      tb_bp_stall_left = tb_kn_stall_min + tb_bp_below(tb_kn_stall_max - tb_kn_stall_min + 1) - 1;
      count_ready <= 1'b0;
    end else begin
      count_ready <= (tb_bp_below(100) < tb_kn_ready_pct);
    end
  end

  // ---------------------------------------------------------------- monitor and scoreboard
  task automatic tb_check_delivery();
    integer slot;
    slot = tb_ex_head;
    if (count_value !== tb_ex_value[slot] || count_step !== tb_ex_step[slot] ||
        count_error !== tb_ex_error[slot] || count_last !== tb_ex_last[slot] ||
        count_tag !== tb_ex_tag[slot]) begin
      $display("ERROR: cycle %0d: mode %s code %h rule_mid %b tag %h accepted at %0d", tb_cycle,
               tb_mode_name(tb_ex_mode[slot]), tb_ex_byte[slot], tb_ex_rule[slot], tb_ex_tag[slot],
               tb_ex_accept[slot]);
      $display("ERROR: got value %0d step %0d error %b last %b tag %h", count_value, count_step,
               count_error, count_last, count_tag);
      $display("ERROR: expected value %0d step %0d error %b last %b tag %h", tb_ex_value[slot],
               tb_ex_step[slot], tb_ex_error[slot], tb_ex_last[slot], tb_ex_tag[slot]);
      tb_fail("count_mismatch");
    end
    // A code of the round trip: compressed back, and its expansion kept for the word loop.
    if (tb_ex_kind[slot] == 1) begin
      tb_mon_index = tb_model_index(tb_ex_mode[slot], tb_ex_byte[slot], tb_ex_rule[slot]);
      tb_mon_code  = fc_ref_code(tb_ex_mode[slot], count_value);
      if (tb_mon_code !== {1'b0, tb_ex_byte[slot]}) begin
        $display("ERROR: mode %s code %h rule_mid %b: value %0d compresses to %h, illegal %b",
                 tb_mode_name(tb_ex_mode[slot]), tb_ex_byte[slot], tb_ex_rule[slot], count_value,
                 tb_mon_code[7:0], tb_mon_code[8]);
        tb_fail("round_trip_code");
      end
      tb_rt_value[tb_mon_index] = count_value;
      tb_rt_step[tb_mon_index]  = count_step;
      tb_rt_seen[tb_mon_index]  = 1'b1;
    end
    if ({28'd0, count_step} < STEPS) tb_cov_step[count_step] = tb_cov_step[count_step] + 1;
    if (count_step == 4'd0 && tb_ex_rule[slot] && !count_error)
      tb_cov_step0_mid = tb_cov_step0_mid + 1;
    if (count_last) tb_cov_last = tb_cov_last + 1;
    if (count_tag == {TAG_W{1'b0}}) tb_cov_tag_zero = tb_cov_tag_zero + 1;
    if (count_tag == {TAG_W{1'b1}}) tb_cov_tag_ones = tb_cov_tag_ones + 1;
    tb_mode_checked[tb_ex_mode[slot]] = tb_mode_checked[tb_ex_mode[slot]] + 1;
    if (tb_perf_on) begin
      tb_mon_latency = tb_ex_seen[slot] - tb_ex_accept[slot];
      if (tb_perf_lat_min < 0 || tb_mon_latency < tb_perf_lat_min) tb_perf_lat_min = tb_mon_latency;
      if (tb_mon_latency > tb_perf_lat_max) tb_perf_lat_max = tb_mon_latency;
      tb_perf_last_deliver = tb_cycle;
    end
    tb_checked = tb_checked + 1;
  endtask

  task automatic tb_record_accept();
    integer slot;
    integer index;
    if (tb_inside >= EXP_DEPTH) tb_fail("tb_expect_overflow");
    slot               = (tb_ex_head + tb_inside) % EXP_DEPTH;
    index              = tb_model_index(code_mode, code_byte, rule_mid);
    tb_ex_value[slot]  = tb_tm_value[index];
    tb_ex_step[slot]   = tb_tm_step[index];
    tb_ex_error[slot]  = tb_tm_error[index];
    tb_ex_last[slot]   = code_last;
    tb_ex_tag[slot]    = code_tag;
    tb_ex_byte[slot]   = code_byte;
    tb_ex_mode[slot]   = code_mode;
    tb_ex_rule[slot]   = rule_mid;
    tb_ex_kind[slot]   = tb_cur_kind;
    tb_ex_accept[slot] = tb_cycle;
    tb_ex_seen[slot]   = -1;
    tb_cov_code[index] = 1'b1;
    tb_accepted        = tb_accepted + 1;
    if (code_mode == TM_MODE_14TO8 && code_byte[7:6] == 2'b10)
      tb_cov_illegal_codes = tb_cov_illegal_codes + 1;
    if (tb_any_accepted) begin
      if (code_mode != tb_prev_mode) tb_cov_mode_change = tb_cov_mode_change + 1;
      if (rule_mid != tb_prev_rule) tb_cov_rule_change = tb_cov_rule_change + 1;
      if (code_mode == TM_MODE_RSVD && tb_prev_mode == TM_MODE_RSVD)
        tb_cov_rsvd_pair = tb_cov_rsvd_pair + 1;
      if (code_mode == TM_MODE_RSVD && tb_prev_mode != TM_MODE_RSVD)
        tb_cov_rsvd_after[tb_prev_mode] = tb_cov_rsvd_after[tb_prev_mode] + 1;
      if (code_mode != TM_MODE_RSVD && tb_prev_mode == TM_MODE_RSVD)
        tb_cov_rsvd_before[code_mode] = tb_cov_rsvd_before[code_mode] + 1;
      if (!tb_valid_prev) tb_cov_gap = tb_cov_gap + 1;
    end
    if (code_mode == TM_MODE_RSVD) tb_cov_rsvd = tb_cov_rsvd + 1;
    tb_any_accepted = 1'b1;
    tb_prev_mode    = code_mode;
    tb_prev_rule    = rule_mid;
    if (tb_perf_on) begin
      if (tb_perf_first_accept < 0) tb_perf_first_accept = tb_cycle;
      tb_perf_last_accept = tb_cycle;
      tb_perf_beats       = tb_perf_beats + 1;
    end
  endtask

  // Clocks are counted as rising edges; every signal is read as it was just before the edge.
  always @(posedge clk) begin
    tb_cycle       = tb_cycle + 1;
    tb_mon_accept  = 1'b0;
    tb_mon_deliver = 1'b0;
    if (tb_reset_events != tb_mon_reset_seen) begin
      // Everything inside is dropped; nothing accepted before the reset may come out after it.
      tb_mon_reset_seen = tb_reset_events;
      tb_dropped        = tb_dropped + tb_inside;
      tb_inside         = 0;
      tb_release_edges  = 0;
      tb_acc_prev       = 1'b0;
      tb_hold_prev      = 1'b0;
      tb_xfer_prev      = 1'b0;
      tb_any_accepted   = 1'b0;
    end
    if (!rst_n) begin
      tb_release_edges = 0;
      if (tb_cycle > 1 && ({code_ready, count_valid, count_value, count_step, count_error,
                            count_last} !== 24'd0 || count_tag !== {TAG_W{1'b0}})) begin
        $display("ERROR: cycle %0d: an output is not at its reset value while rst_n is low",
                 tb_cycle);
        tb_fail("reset_value");
      end
    end else begin
      if (tb_release_edges < READY_EDGE) tb_release_edges = tb_release_edges + 1;
      // code_ready: low until the 4th edge after the release, then high exactly while fewer
      // than three beats are inside.
      tb_mon_exp_ready = (tb_release_edges >= READY_EDGE) && (tb_inside < MAX_INSIDE);
      if (code_ready !== tb_mon_exp_ready) begin
        $display("ERROR: cycle %0d: code_ready %b with %0d beats inside, edge %0d after release",
                 tb_cycle, code_ready, tb_inside, tb_release_edges);
        tb_fail("code_ready");
      end
      // count_valid: high exactly when a beat is inside that was not accepted at the edge before.
      tb_mon_exp_valid = (tb_inside >= 2) || (tb_inside == 1 && !tb_acc_prev);
      if (count_valid !== tb_mon_exp_valid) begin
        $display("ERROR: cycle %0d: count_valid %b with %0d beats inside, accepted at last edge %b",
                 tb_cycle, count_valid, tb_inside, tb_acc_prev);
        if (tb_inside == 0) tb_fail("output_without_input");
        else tb_fail("count_valid_timing");
      end
      // The output beat holds while not taken.
      if (tb_hold_prev && ({count_value, count_step, count_error, count_last} !==
                           {tb_hold_value, tb_hold_step, tb_hold_error, tb_hold_last} ||
                           count_tag !== tb_hold_tag)) begin
        $display("ERROR: cycle %0d: output beat changed while count_ready was low", tb_cycle);
        tb_fail("output_not_held");
      end
      if (count_valid === 1'b1 && tb_inside > 0 && tb_ex_seen[tb_ex_head] < 0)
        tb_ex_seen[tb_ex_head] = tb_cycle;
      if (count_valid === 1'b1 && count_ready === 1'b1) begin
        tb_mon_deliver = 1'b1;
        tb_check_delivery();
      end
      if (code_valid === 1'b1 && code_ready === 1'b1) begin
        tb_mon_accept = 1'b1;
        tb_record_accept();
      end
      if (tb_mon_deliver) begin
        tb_ex_head = (tb_ex_head + 1) % EXP_DEPTH;
        tb_inside  = tb_inside - 1;
      end
      if (tb_mon_accept) tb_inside = tb_inside + 1;
      // Cover counters of the flow control.
      if (code_valid === 1'b1 && code_ready === 1'b0 && tb_release_edges >= READY_EDGE)
        tb_cov_in_held = tb_cov_in_held + 1;
      if (count_valid === 1'b1 && count_ready === 1'b0) tb_cov_out_held = tb_cov_out_held + 1;
      if (tb_inside == MAX_INSIDE) tb_cov_full = tb_cov_full + 1;
      if (tb_mon_accept && tb_mon_deliver && tb_xfer_prev) tb_cov_both = tb_cov_both + 1;
      tb_xfer_prev  = tb_mon_accept && tb_mon_deliver;
      tb_valid_prev = (code_valid === 1'b1);
      tb_acc_prev   = tb_mon_accept;
      tb_hold_prev  = (count_valid === 1'b1 && count_ready === 1'b0);
      tb_hold_value = count_value;
      tb_hold_step  = count_step;
      tb_hold_error = count_error;
      tb_hold_last  = count_last;
      tb_hold_tag   = count_tag;
      // Cycle watchdog: no handshake for STALL_LIMIT cycles while beats are pending.
      if (tb_mon_accept || tb_mon_deliver || (tb_inside == 0 && tb_of_count == 0)) tb_stall = 0;
      else tb_stall = tb_stall + 1;
      if (tb_stall > STALL_LIMIT) begin
        $display("ERROR: cycle %0d: no handshake for %0d cycles, %0d beats inside, %0d to offer",
                 tb_cycle, STALL_LIMIT, tb_inside, tb_of_count);
        tb_fail("watchdog");
      end
    end
    if (tb_cycle > tb_cycle_limit) begin
      $display("ERROR: cycle %0d: test cycle limit %0d reached", tb_cycle, tb_cycle_limit);
      tb_fail("watchdog");
    end
  end

  // ---------------------------------------------------------------- test tasks
  // The test process works between edges (at falling edges), where no other process runs.
  task automatic tb_push(input [7:0] code, input [1:0] mode, input last, input [TAG_W-1:0] tag,
                         input rule, input integer gap, input integer kind);
    integer slot;
    while (tb_of_count >= OFFER_DEPTH) @(negedge clk);
    slot             = (tb_of_head + tb_of_count) % OFFER_DEPTH;
    tb_of_byte[slot] = code;
    tb_of_mode[slot] = mode;
    tb_of_last[slot] = last;
    tb_of_tag[slot]  = tag;
    tb_of_rule[slot] = rule;
    tb_of_gap[slot]  = gap;
    tb_of_kind[slot] = kind;
    tb_of_count      = tb_of_count + 1;
  endtask

  // A random beat; reserved_pct of them in mode 3, and now and then a run of reserved beats.
  task automatic tb_push_random(input integer reserved_pct, input integer gap_pct,
                                input integer gap_max);
    integer       run;
    integer       index;
    reg     [1:0] mode;
    run = 1;
    if (reserved_pct > 0 && tb_below(100) < reserved_pct / 4) run = 2 + tb_below(4);
    for (index = 0; index < run; index = index + 1) begin
      if (run > 1 || tb_below(100) < reserved_pct) mode = TM_MODE_RSVD;
      else mode = tb_rand_mode(3);
      tb_push(tb_rand_byte(), mode, tb_rand_bit(6), tb_rand_tag(), tb_rand_bit(2), (tb_below(100
              ) < gap_pct) ? 1 + tb_below(gap_max) : 0, 0);
    end
  endtask

  task automatic tb_set_knobs(input integer ready_pct, input integer stall_pm,
                              input integer stall_min, input integer stall_max,
                              input integer rule_noise, input integer rude);
    tb_kn_ready_pct  = ready_pct;
    tb_kn_stall_pm   = stall_pm;
    tb_kn_stall_min  = stall_min;
    tb_kn_stall_max  = stall_max;
    tb_kn_rule_noise = rule_noise;
    tb_kn_rude       = rude;
  endtask

  task automatic tb_wait_cycles(input integer cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Wait until every queued beat is offered and taken and every accepted beat delivered.
  task automatic tb_wait_idle();
    @(negedge clk);
    while (tb_of_count != 0 || tb_inside != 0 || code_valid) @(negedge clk);
    tb_wait_cycles(4);
  endtask

  // Asserted between edges, 2 to 8 time units after a rising edge of the 10-unit clock, and
  // released off an edge too; about a third of the pulses end before the next rising edge.
  task automatic tb_reset_pulse();
    integer offset;
    integer length;
    @(posedge clk);
    offset = 2 + tb_below(7);
    repeat (offset) #1;
    rst_n = 1'b0;
    if (tb_below(3) == 0) begin
      length           = 1 + tb_below(9 - offset);
      tb_cov_rst_short = tb_cov_rst_short + 1;
    end else begin
      length = 10 * tb_below(4) + 1 + tb_below(9);
      if ((offset + length) % 10 == 0) length = length + 1;
    end
    repeat (length) #1;
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic tb_require(input integer count, input string name);
    if (count < 1) begin
      $display("ERROR: cover point not hit: %s", name);
      tb_fail("cover_missed");
    end else begin
      $display("COVER %s %0d", name, count);
    end
  endtask

  task automatic tb_require_steps(input integer first);
    integer step;
    for (step = first; step < STEPS; step = step + 1)
      tb_require(tb_cov_step[step], $sformatf("count_step_%0d", step));
  endtask

  // End of every test: nothing outstanding; the block idle with code_ready high.
  task automatic tb_end_check();
    tb_wait_idle();
    tb_wait_cycles(20);
    if (tb_inside != 0 || tb_of_count != 0) begin
      $display("ERROR: end: %0d beats inside, %0d still to offer", tb_inside, tb_of_count);
      tb_fail("outstanding_at_end");
    end
    if (code_ready !== 1'b1 || count_valid !== 1'b0) begin
      $display("ERROR: end: code_ready %b count_valid %b", code_ready, count_valid);
      tb_fail("not_idle_at_end");
    end
    if (tb_accepted != tb_checked + tb_dropped) begin
      $display("ERROR: end: %0d accepted, %0d delivered, %0d dropped by reset", tb_accepted,
               tb_checked, tb_dropped);
      tb_fail("beat_count");
    end
    $display("INFO: %0d cycles, %0d beats checked (14to8 %0d, 16to8 %0d, 12to8 %0d, reserved %0d)",
             tb_cycle, tb_checked, tb_mode_checked[0], tb_mode_checked[1], tb_mode_checked[2],
             tb_mode_checked[3]);
    $display("INFO: %0d dropped by reset, %0d withdrawn at reset, %0d rude sender events",
             tb_dropped, tb_withdrawn, tb_rude_events);
  endtask

  // ---------------------------------------------------------------- tests
  task automatic run_fx_exhaustive();
    integer mode;
    integer rule;
    integer code;
    integer index;
    integer hit;
    tb_set_knobs(100, 0, 0, 0, 0, 0);
    for (mode = 0; mode < 4; mode = mode + 1)
      for (rule = 0; rule < 2; rule = rule + 1)
        for (code = 0; code < 256; code = code + 1)
          tb_push(code[7:0], mode[1:0], tb_rand_bit(4), tb_rand_tag(), rule[0], 0, 0);
    tb_end_check();
    hit = 0;
    for (index = 0; index < MODEL_ENTRIES; index = index + 1) if (tb_cov_code[index]) hit = hit + 1;
    if (tb_checked != MODEL_ENTRIES || hit != MODEL_ENTRIES) begin
      $display("ERROR: %0d beats checked, %0d distinct mode, code and rule, expected %0d",
               tb_checked, hit, MODEL_ENTRIES);
      tb_fail("not_exhaustive");
    end
    for (mode = 0; mode < 4; mode = mode + 1) begin
      if (tb_mode_checked[mode] != 512) begin
        $display("ERROR: mode %s: %0d beats checked, expected 512", tb_mode_name(mode[1:0]),
                 tb_mode_checked[mode]);
        tb_fail("not_exhaustive");
      end
    end
    $display("INFO: every code of every mode under both rules: %0d beats", hit);
    tb_require_steps(0);
  endtask

  // Rows of the decode tables of the specification ("Decode of every code"): mode, first and
  // last code, step and the floor of the first code. The model must agree on every code.
  task automatic tb_check_spec_rows(output integer rows);
    integer spec_mode    [ 0:33];
    integer spec_first   [ 0:33];
    integer spec_last    [ 0:33];
    integer spec_step    [ 0:33];
    integer spec_floor   [ 0:33];
    integer tiles        [0:767];
    integer row;
    integer code;
    integer index;
    integer expect_floor;
    // verilog_format: off  // one table row per line
    rows = 0;
    // 14->8
    spec_mode[rows] = 0; spec_first[rows] = 'hC0; spec_last[rows] = 'hFF; spec_step[rows] = 7;  spec_floor[rows] = 8192;  rows++;
    spec_mode[rows] = 0; spec_first[rows] = 'hA0; spec_last[rows] = 'hBF; spec_step[rows] = 7;  spec_floor[rows] = 4096;  rows++;
    spec_mode[rows] = 0; spec_first[rows] = 'h80; spec_last[rows] = 'h9F; spec_step[rows] = 6;  spec_floor[rows] = 2048;  rows++;
    spec_mode[rows] = 0; spec_first[rows] = 'h60; spec_last[rows] = 'h7F; spec_step[rows] = 5;  spec_floor[rows] = 1024;  rows++;
    spec_mode[rows] = 0; spec_first[rows] = 'h50; spec_last[rows] = 'h5F; spec_step[rows] = 5;  spec_floor[rows] = 512;   rows++;
    spec_mode[rows] = 0; spec_first[rows] = 'h40; spec_last[rows] = 'h4F; spec_step[rows] = 4;  spec_floor[rows] = 256;   rows++;
    spec_mode[rows] = 0; spec_first[rows] = 'h30; spec_last[rows] = 'h3F; spec_step[rows] = 3;  spec_floor[rows] = 128;   rows++;
    spec_mode[rows] = 0; spec_first[rows] = 'h20; spec_last[rows] = 'h2F; spec_step[rows] = 2;  spec_floor[rows] = 64;    rows++;
    spec_mode[rows] = 0; spec_first[rows] = 'h18; spec_last[rows] = 'h1F; spec_step[rows] = 2;  spec_floor[rows] = 32;    rows++;
    spec_mode[rows] = 0; spec_first[rows] = 'h10; spec_last[rows] = 'h17; spec_step[rows] = 1;  spec_floor[rows] = 16;    rows++;
    spec_mode[rows] = 0; spec_first[rows] = 'h08; spec_last[rows] = 'h0F; spec_step[rows] = 0;  spec_floor[rows] = 8;     rows++;
    spec_mode[rows] = 0; spec_first[rows] = 'h00; spec_last[rows] = 'h07; spec_step[rows] = 0;  spec_floor[rows] = 0;     rows++;
    // 16->8
    spec_mode[rows] = 1; spec_first[rows] = 'hE0; spec_last[rows] = 'hFF; spec_step[rows] = 10; spec_floor[rows] = 32768; rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'hC0; spec_last[rows] = 'hDF; spec_step[rows] = 9;  spec_floor[rows] = 16384; rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'hA0; spec_last[rows] = 'hBF; spec_step[rows] = 8;  spec_floor[rows] = 8192;  rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'h80; spec_last[rows] = 'h9F; spec_step[rows] = 7;  spec_floor[rows] = 4096;  rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'h70; spec_last[rows] = 'h7F; spec_step[rows] = 7;  spec_floor[rows] = 2048;  rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'h60; spec_last[rows] = 'h6F; spec_step[rows] = 6;  spec_floor[rows] = 1024;  rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'h50; spec_last[rows] = 'h5F; spec_step[rows] = 5;  spec_floor[rows] = 512;   rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'h40; spec_last[rows] = 'h4F; spec_step[rows] = 4;  spec_floor[rows] = 256;   rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'h30; spec_last[rows] = 'h3F; spec_step[rows] = 3;  spec_floor[rows] = 128;   rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'h20; spec_last[rows] = 'h2F; spec_step[rows] = 2;  spec_floor[rows] = 64;    rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'h18; spec_last[rows] = 'h1F; spec_step[rows] = 2;  spec_floor[rows] = 32;    rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'h10; spec_last[rows] = 'h17; spec_step[rows] = 1;  spec_floor[rows] = 16;    rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'h08; spec_last[rows] = 'h0F; spec_step[rows] = 0;  spec_floor[rows] = 8;     rows++;
    spec_mode[rows] = 1; spec_first[rows] = 'h00; spec_last[rows] = 'h07; spec_step[rows] = 0;  spec_floor[rows] = 0;     rows++;
    // 12->8 (BBF)
    spec_mode[rows] = 2; spec_first[rows] = 'hE0; spec_last[rows] = 'hFF; spec_step[rows] = 9;  spec_floor[rows] = 16384; rows++;
    spec_mode[rows] = 2; spec_first[rows] = 'hC0; spec_last[rows] = 'hDF; spec_step[rows] = 8;  spec_floor[rows] = 8192;  rows++;
    spec_mode[rows] = 2; spec_first[rows] = 'hA0; spec_last[rows] = 'hBF; spec_step[rows] = 7;  spec_floor[rows] = 4096;  rows++;
    spec_mode[rows] = 2; spec_first[rows] = 'h80; spec_last[rows] = 'h9F; spec_step[rows] = 6;  spec_floor[rows] = 2048;  rows++;
    spec_mode[rows] = 2; spec_first[rows] = 'h60; spec_last[rows] = 'h7F; spec_step[rows] = 5;  spec_floor[rows] = 1024;  rows++;
    spec_mode[rows] = 2; spec_first[rows] = 'h40; spec_last[rows] = 'h5F; spec_step[rows] = 4;  spec_floor[rows] = 512;   rows++;
    spec_mode[rows] = 2; spec_first[rows] = 'h20; spec_last[rows] = 'h3F; spec_step[rows] = 3;  spec_floor[rows] = 256;   rows++;
    spec_mode[rows] = 2; spec_first[rows] = 'h00; spec_last[rows] = 'h1F; spec_step[rows] = 3;  spec_floor[rows] = 0;     rows++;
    // verilog_format: on
    for (index = 0; index < 768; index = index + 1) tiles[index] = 0;
    for (row = 0; row < rows; row = row + 1) begin
      for (code = spec_first[row]; code <= spec_last[row]; code = code + 1) begin
        tiles[256*spec_mode[row]+code] = tiles[256*spec_mode[row]+code] + 1;
        expect_floor = spec_floor[row] + ((code - spec_first[row]) << spec_step[row]);
        index = tb_model_index(spec_mode[row][1:0], code[7:0], 1'b0);
        if (tb_int16(
                tb_tm_value[index]
            ) != expect_floor || {28'd0, tb_tm_step[index]} != spec_step[row] ||
                tb_tm_error[index]) begin
          $display("ERROR: mode %s code %h: model floor %0d step %0d, decode table %0d step %0d",
                   tb_mode_name(spec_mode[row][1:0]), code[7:0], tb_tm_value[index],
                   tb_tm_step[index], expect_floor, spec_step[row]);
          tb_fail("model_vs_decode_table");
        end
      end
    end
    for (index = 0; index < 768; index = index + 1) begin
      if (tiles[index] != 1) begin
        $display("ERROR: decode tables name mode %0d code %h %0d times", index / 256, index % 256,
                 tiles[index]);
        tb_fail("decode_table_tiling");
      end
    end
  endtask

  // Worked examples of the specification ("Reconstruction"): mode, code, floor, step, mid-step.
  task automatic tb_check_examples(output integer examples);
    integer ex_mode     [0:11];
    integer ex_code     [0:11];
    integer ex_floor    [0:11];
    integer ex_step     [0:11];
    integer ex_mid      [0:11];
    integer index;
    integer floor_index;
    integer mid_index;
    // verilog_format: off  // one example per line
    examples = 0;
    ex_mode[examples] = 0; ex_code[examples] = 'h9B; ex_floor[examples] = 3776;  ex_step[examples] = 6;  ex_mid[examples] = 3808;  examples++;
    ex_mode[examples] = 0; ex_code[examples] = 'h0D; ex_floor[examples] = 13;    ex_step[examples] = 0;  ex_mid[examples] = 13;    examples++;
    ex_mode[examples] = 0; ex_code[examples] = 'h05; ex_floor[examples] = 5;     ex_step[examples] = 0;  ex_mid[examples] = 5;     examples++;
    ex_mode[examples] = 0; ex_code[examples] = 'hB4; ex_floor[examples] = 6656;  ex_step[examples] = 7;  ex_mid[examples] = 6720;  examples++;
    ex_mode[examples] = 1; ex_code[examples] = 'h13; ex_floor[examples] = 22;    ex_step[examples] = 1;  ex_mid[examples] = 23;    examples++;
    ex_mode[examples] = 1; ex_code[examples] = 'hE5; ex_floor[examples] = 37888; ex_step[examples] = 10; ex_mid[examples] = 38400; examples++;
    ex_mode[examples] = 1; ex_code[examples] = 'hFF; ex_floor[examples] = 64512; ex_step[examples] = 10; ex_mid[examples] = 65024; examples++;
    ex_mode[examples] = 1; ex_code[examples] = 'h6A; ex_floor[examples] = 1664;  ex_step[examples] = 6;  ex_mid[examples] = 1696;  examples++;
    ex_mode[examples] = 2; ex_code[examples] = 'h00; ex_floor[examples] = 0;     ex_step[examples] = 3;  ex_mid[examples] = 4;     examples++;
    ex_mode[examples] = 2; ex_code[examples] = 'h25; ex_floor[examples] = 296;   ex_step[examples] = 3;  ex_mid[examples] = 300;   examples++;
    ex_mode[examples] = 2; ex_code[examples] = 'hE0; ex_floor[examples] = 16384; ex_step[examples] = 9;  ex_mid[examples] = 16640; examples++;
    ex_mode[examples] = 3; ex_code[examples] = 'h5A; ex_floor[examples] = 0;     ex_step[examples] = 0;  ex_mid[examples] = 0;     examples++;
    // verilog_format: on
    for (index = 0; index < examples; index = index + 1) begin
      floor_index = tb_model_index(ex_mode[index][1:0], ex_code[index][7:0], 1'b0);
      mid_index   = tb_model_index(ex_mode[index][1:0], ex_code[index][7:0], 1'b1);
      if (tb_int16(
              tb_tm_value[floor_index]
          ) != ex_floor[index] || tb_int16(
              tb_tm_value[mid_index]
          ) != ex_mid[index] || {28'd0, tb_tm_step[floor_index]} != ex_step[index] ||
              tb_tm_step[mid_index] != tb_tm_step[floor_index] ||
              tb_tm_error[floor_index] != (ex_mode[index] == 3)) begin
        $display(
            "ERROR: example mode %0d code %h: model %0d %0d step %0d, specification %0d %0d %0d",
            ex_mode[index], ex_code[index][7:0], tb_tm_value[floor_index], tb_tm_value[mid_index],
            tb_tm_step[floor_index], ex_floor[index], ex_mid[index], ex_step[index]);
        tb_fail("model_vs_example");
      end
    end
  endtask

  task automatic run_fx_corners();
    reg     [7:0] list_code    [0:511];
    reg     [1:0] list_mode    [0:511];
    reg     [8:0] illegal_code;
    integer       entries;
    integer       rows;
    integer       examples;
    integer       mode;
    integer       code;
    integer       index;
    integer       pass;
    integer       rule;
    integer       model_index;
    integer       code_before;
    integer       code_after;
    // The model against the specification's decode tables and worked examples.
    tb_check_spec_rows(rows);
    tb_check_examples(examples);
    // The specification's illegal-word example: 14->8 word 0x6400 (MSL 14) gives B4, flagged,
    // which expands as the MSL 12 row.
    illegal_code = fc_ref_code(TM_MODE_14TO8, 16'h6400);
    model_index  = tb_model_index(TM_MODE_14TO8, 8'hB4, 1'b0);
    if (illegal_code !== 9'h1B4 || tb_tm_value[model_index] != 16'd6656 ||
        tb_tm_value[model_index+1] != 16'd6720) begin
      $display("ERROR: 14to8 word 0x6400: code %h illegal %b, B4 expands to %0d and %0d",
               illegal_code[7:0], illegal_code[8], tb_tm_value[model_index],
               tb_tm_value[model_index+1]);
      tb_fail("illegal_word_example");
    end
    $display("INFO: model agrees with %0d decode table rows and %0d worked examples", rows,
             examples);
    // First and last code of every row of every mode (every code where a row of 4, 8, 16 or 32
    // codes may start or end, a superset), and codes 00 and FF of every mode.
    entries = 0;
    for (mode = 0; mode < 3; mode = mode + 1) begin
      for (code = 0; code < 256; code = code + 1) begin
        index       = tb_model_index(mode[1:0], code[7:0], 1'b0);
        code_before = code - 1;
        code_after  = code + 1;
        if (code == 0 || code == 255 || tb_tm_step[index] != tb_tm_step[tb_model_index(
                mode[1:0], code_before[7:0], 1'b0
            )] || tb_tm_step[index] != tb_tm_step[tb_model_index(
                mode[1:0], code_after[7:0], 1'b0
            )] || (code[4:0] == 5'h00) || (code[4:0] == 5'h1F) || (code[3:0] == 4'h0) ||
                (code[3:0] == 4'hF) || (code[2:0] == 3'h0 && code < 32) ||
                (code[2:0] == 3'h7 && code < 32)) begin
          list_code[entries] = code[7:0];
          list_mode[entries] = mode[1:0];
          entries            = entries + 1;
        end
      end
    end
    list_code[entries]   = 8'h00;
    list_mode[entries]   = TM_MODE_RSVD;
    list_code[entries+1] = 8'hFF;
    list_mode[entries+1] = TM_MODE_RSVD;
    entries              = entries + 2;
    // The codes of the illegal 14->8 rows, the 12->8 linear band, the step-0 codes.
    for (code = 'h80; code <= 'hBF; code = code + 1) begin
      list_code[entries] = code[7:0];
      list_mode[entries] = TM_MODE_14TO8;
      entries            = entries + 1;
    end
    for (code = 0; code < 32; code = code + 1) begin
      list_code[entries] = code[7:0];
      list_mode[entries] = TM_MODE_12TO8;
      entries            = entries + 1;
    end
    for (mode = 0; mode < 2; mode = mode + 1) begin
      for (code = 0; code < 16; code = code + 1) begin
        list_code[entries] = code[7:0];
        list_mode[entries] = mode[1:0];
        entries            = entries + 1;
      end
    end
    $display("INFO: %0d corner codes, each under both rules, twice", entries);
    // Each under both rules: first at full rate, then with gaps and backpressure.
    for (pass = 0; pass < 2; pass = pass + 1) begin
      if (pass == 0) tb_set_knobs(100, 0, 0, 0, 0, 0);
      else tb_set_knobs(60, 10, 2, 20, 0, 0);
      for (index = 0; index < entries; index = index + 1)
      for (rule = 0; rule < 2; rule = rule + 1)
      tb_push(list_code[index], list_mode[index], tb_rand_bit(4), tb_rand_tag(), rule[0],
              (pass == 1 && tb_below(4) == 0) ? 1 + tb_below(3) : 0, 0);
      tb_wait_idle();
    end
    tb_end_check();
    if (tb_checked != 4 * entries) begin
      $display("ERROR: %0d corner beats checked, expected %0d", tb_checked, 4 * entries);
      tb_fail("corners_incomplete");
    end
    tb_require_steps(0);
    tb_require(tb_cov_step0_mid, "step0_mid_step");
    tb_require(tb_cov_illegal_codes, "illegal_14to8_row_codes");
  endtask

  // Every code of modes 0 to 2 goes through the block under both rules and is compressed back;
  // then every word of each mode's legal range is compressed by the reference model and looked
  // up in those expansions, in one loop without the block (the words share 768 codes, so
  // streaming each word would repeat the same 1,536 beats about 150 times over).
  task automatic run_fx_round_trip();
    integer       mode;
    integer       word;
    integer       limit;
    integer       code;
    integer       rule;
    integer       legal_words;
    integer       floor_index;
    integer       floor_value;
    integer       mid_value;
    integer       width;
    integer       codes_back;
    reg     [8:0] compressed;
    tb_set_knobs(80, 0, 0, 0, 0, 0);
    for (mode = 0; mode < 3; mode = mode + 1)
      for (code = 0; code < 256; code = code + 1)
        for (rule = 0; rule < 2; rule = rule + 1)
          tb_push(code[7:0], mode[1:0], code == 255, tb_rand_tag(), rule[0], 0, 1);
    tb_end_check();
    codes_back = 0;
    for (code = 0; code < MODEL_ENTRIES; code = code + 1) if (tb_rt_seen[code]) codes_back++;
    if (codes_back != 3 * 512) begin
      $display("ERROR: round trip: %0d codes compressed back, expected %0d", codes_back, 3 * 512);
      tb_fail("round_trip_incomplete");
    end
    legal_words = 0;
    for (mode = 0; mode < 3; mode = mode + 1) begin
      limit = (mode == 0) ? 16384 : (mode == 1) ? 65536 : 32768;
      for (word = 0; word < limit; word = word + 1) begin
        compressed = fc_ref_code(mode[1:0], word[15:0]);
        if (compressed[8]) begin
          $display("ERROR: mode %s word %0d of the legal range flagged illegal", tb_mode_name(
                   mode[1:0]), word);
          tb_fail("legal_range");
        end
        // floor <= w < floor + 2^step; the mid-step value in the same run, with the same step.
        floor_index = tb_model_index(mode[1:0], compressed[7:0], 1'b0);
        floor_value = tb_int16(tb_rt_value[floor_index]);
        mid_value   = tb_int16(tb_rt_value[floor_index+1]);
        width       = 1 << tb_rt_step[floor_index];
        if (!(floor_value <= word && word < floor_value + width)) begin
          $display("ERROR: mode %s word %0d: code %h expands to floor %0d step %0d", tb_mode_name(
                   mode[1:0]), word, compressed[7:0], floor_value, tb_rt_step[floor_index]);
          tb_fail("round_trip_floor");
        end
        if (tb_rt_step[floor_index+1] != tb_rt_step[floor_index] ||
            !(floor_value <= mid_value && mid_value < floor_value + width)) begin
          $display("ERROR: mode %s word %0d: code %h mid-step %0d step %0d, floor %0d step %0d",
                   tb_mode_name(mode[1:0]), word, compressed[7:0], mid_value,
                   tb_rt_step[floor_index+1], floor_value, tb_rt_step[floor_index]);
          tb_fail("round_trip_mid");
        end
        legal_words = legal_words + 1;
      end
    end
    if (legal_words != RT_WORDS) begin
      $display("ERROR: round trip: %0d legal words checked, expected %0d", legal_words, RT_WORDS);
      tb_fail("round_trip_incomplete");
    end
    $display("INFO: round trip: %0d codes compressed back, %0d legal words under both rules",
             codes_back, legal_words);
  endtask

  // Phases of random beats under different flow-control knobs.
  task automatic tb_stream_phases(input integer reserved_pct, input integer beats);
    integer phase;
    integer index;
    integer gap_pct;
    integer gap_max;
    for (phase = 0; phase < 6; phase = phase + 1) begin
      case (phase)
        0: begin  // full rate both sides
          tb_set_knobs(100, 0, 0, 0, 0, 0);
          gap_pct = 0;
          gap_max = 1;
        end
        1: begin  // random gaps and random backpressure, rule_mid moving under held beats
          tb_set_knobs(70, 0, 0, 0, 30, 0);
          gap_pct = 30;
          gap_max = 4;
        end
        2: begin  // long stalls with a sender that always has a beat
          tb_set_knobs(95, 8, 20, 300, 30, 0);
          gap_pct = 0;
          gap_max = 1;
        end
        3: begin  // single clocks of backpressure
          tb_set_knobs(80, 0, 0, 0, 10, 0);
          gap_pct = 10;
          gap_max = 2;
        end
        4: begin  // a slow consumer and a sparse sender
          tb_set_knobs(20, 2, 5, 40, 50, 0);
          gap_pct = 50;
          gap_max = 8;
        end
        default: begin  // a rude sender: offers withdrawn or changed before ready
          tb_set_knobs(50, 4, 3, 30, 30, 20);
          gap_pct = 20;
          gap_max = 3;
        end
      endcase
      for (index = 0; index < beats; index = index + 1)
      tb_push_random(reserved_pct, gap_pct, gap_max);
      tb_wait_idle();
    end
  endtask

  task automatic run_fx_stream();
    tb_stream_phases(0, 3000);
    tb_end_check();
    tb_require(tb_cov_mode_change, "mode_change");
    tb_require(tb_cov_rule_change, "rule_change");
    tb_require(tb_cov_last, "count_last_high");
    tb_require(tb_cov_tag_zero, "tag_all_zero");
    tb_require(tb_cov_tag_ones, "tag_all_ones");
    tb_require(tb_cov_gap, "input_gap");
    tb_require(tb_cov_in_held, "input_held");
    tb_require(tb_cov_out_held, "output_held");
    tb_require(tb_cov_full, "block_full");
    tb_require(tb_cov_both, "back_to_back_both_ports");
    tb_require(tb_rude_events, "rude_sender");
  endtask

  task automatic run_fx_reserved_stream();
    integer mode;
    tb_stream_phases(25, 1500);
    tb_end_check();
    tb_require(tb_cov_rsvd, "reserved_beat");
    tb_require(tb_cov_rsvd_pair, "reserved_two_in_a_row");
    for (mode = 0; mode < 3; mode = mode + 1) begin
      tb_require(tb_cov_rsvd_after[mode], {"reserved_after_", tb_mode_name(mode[1:0])});
      tb_require(tb_cov_rsvd_before[mode], {"reserved_before_", tb_mode_name(mode[1:0])});
    end
    tb_require(tb_mode_checked[3], "reserved_checked");
  endtask

  task automatic run_fx_reset();
    integer round;
    integer beats;
    integer index;
    for (round = 0; round < 160; round = round + 1) begin
      case (tb_below(
          4
      ))
        0:       tb_set_knobs(100, 0, 0, 0, 0, 0);
        1:       tb_set_knobs(60, 0, 0, 0, 20, 0);
        2:       tb_set_knobs(0, 0, 0, 0, 20, 0);
        default: tb_set_knobs(90, 30, 5, 40, 20, 0);
      endcase
      beats = tb_below(12);
      for (index = 0; index < beats; index = index + 1) tb_push_random(10, 20, 3);
      tb_wait_cycles(tb_below(40));
      tb_reset_pulse();
    end
    // After the last reset: a stream that must be correct.
    tb_set_knobs(70, 0, 0, 0, 20, 0);
    for (index = 0; index < 300; index = index + 1) tb_push_random(10, 20, 3);
    tb_end_check();
    tb_require(tb_cov_rst_inside[0], "reset_0_inside");
    tb_require(tb_cov_rst_inside[1], "reset_1_inside");
    tb_require(tb_cov_rst_inside[2], "reset_2_inside");
    tb_require(tb_cov_rst_inside[3], "reset_3_inside");
    tb_require(tb_cov_rst_held, "reset_count_held");
    tb_require(tb_cov_rst_short, "reset_shorter_than_clock");
    tb_require(tb_dropped, "beats_dropped");
    tb_require(tb_withdrawn, "offer_withdrawn_at_reset");
  endtask

  task automatic run_fx_perf();
    integer index;
    integer run;
    reg     perf_failed;
    perf_failed = 1'b0;
    tb_set_knobs(100, 0, 0, 0, 0, 0);
    tb_wait_idle();
    tb_perf_on           = 1'b1;
    tb_perf_first_accept = -1;
    tb_perf_last_accept  = -1;
    tb_perf_last_deliver = -1;
    tb_perf_lat_min      = -1;
    tb_perf_lat_max      = -1;
    tb_perf_beats        = 0;
    for (index = 0; index < PERF_BEATS; index = index + 1)
      tb_push(tb_rand_byte(), tb_rand_mode(4), tb_rand_bit(6), tb_rand_tag(), tb_rand_bit(2), 0, 0);
    tb_wait_idle();
    tb_perf_on = 1'b0;
    run        = tb_perf_last_deliver - tb_perf_first_accept + 1;
    $display("PERF fx latency %0d clocks limit %0d", tb_perf_lat_max, PERF_LATENCY_LIMIT);
    $display("PERF fx run N=%0d %0d clocks limit %0d", PERF_BEATS, run,
             PERF_BEATS + PERF_RUN_SLACK);
    if (tb_perf_beats != PERF_BEATS || tb_perf_last_accept - tb_perf_first_accept + 1 != PERF_BEATS)
    begin
      $display("ERROR: %0d beats accepted over %0d clocks, expected %0d back to back",
               tb_perf_beats, tb_perf_last_accept - tb_perf_first_accept + 1, PERF_BEATS);
      perf_failed = 1'b1;
    end
    if (tb_perf_lat_max > PERF_LATENCY_LIMIT || tb_perf_lat_min != tb_perf_lat_max) begin
      $display("ERROR: latency from %0d to %0d clocks, limit %0d", tb_perf_lat_min,
               tb_perf_lat_max, PERF_LATENCY_LIMIT);
      perf_failed = 1'b1;
    end
    // One code per clock: the run is N plus the latency, and never above N + 3.
    if (run > PERF_BEATS + PERF_RUN_SLACK || run != PERF_BEATS + tb_perf_lat_max) begin
      $display("ERROR: run of %0d beats in %0d clocks, expected %0d + latency, at most %0d",
               PERF_BEATS, run, PERF_BEATS, PERF_BEATS + PERF_RUN_SLACK);
      perf_failed = 1'b1;
    end
    tb_end_check();
    tb_require(tb_cov_both, "back_to_back_both_ports");
    if (perf_failed) tb_fail("perf_target");
  endtask

  // ---------------------------------------------------------------- main
  integer tb_init_index;
  initial begin
    rst_n                = 1'b0;
    code_valid           = 1'b0;
    code_byte            = 8'h00;
    code_mode            = 2'd0;
    code_last            = 1'b0;
    code_tag             = {TAG_W{1'b0}};
    rule_mid             = 1'b0;
    count_ready          = 1'b0;
    tb_finished          = 1'b0;
    tb_cycle             = 0;
    tb_stall             = 0;
    tb_of_head           = 0;
    tb_of_count          = 0;
    tb_cur_kind          = 0;
    tb_drv_idle          = 0;
    tb_drv_reset_seen    = 0;
    tb_withdrawn         = 0;
    tb_rude_events       = 0;
    tb_bp_stall_left     = 0;
    tb_ex_head           = 0;
    tb_inside            = 0;
    tb_reset_events      = 0;
    tb_mon_reset_seen    = 0;
    tb_release_edges     = 0;
    tb_acc_prev          = 1'b0;
    tb_hold_prev         = 1'b0;
    tb_xfer_prev         = 1'b0;
    tb_valid_prev        = 1'b0;
    tb_any_accepted      = 1'b0;
    tb_prev_mode         = 2'd0;
    tb_prev_rule         = 1'b0;
    tb_accepted          = 0;
    tb_checked           = 0;
    tb_dropped           = 0;
    tb_perf_on           = 1'b0;
    tb_perf_first_accept = -1;
    tb_perf_last_accept  = -1;
    tb_perf_last_deliver = -1;
    tb_perf_lat_min      = -1;
    tb_perf_lat_max      = -1;
    tb_perf_beats        = 0;
    tb_cov_step0_mid     = 0;
    tb_cov_illegal_codes = 0;
    tb_cov_rsvd          = 0;
    tb_cov_rsvd_pair     = 0;
    tb_cov_mode_change   = 0;
    tb_cov_rule_change   = 0;
    tb_cov_last          = 0;
    tb_cov_tag_zero      = 0;
    tb_cov_tag_ones      = 0;
    tb_cov_gap           = 0;
    tb_cov_in_held       = 0;
    tb_cov_out_held      = 0;
    tb_cov_full          = 0;
    tb_cov_both          = 0;
    tb_cov_rst_held      = 0;
    tb_cov_rst_short     = 0;
    for (tb_init_index = 0; tb_init_index < 4; tb_init_index = tb_init_index + 1) begin
      tb_mode_checked[tb_init_index]   = 0;
      tb_cov_rst_inside[tb_init_index] = 0;
    end
    for (tb_init_index = 0; tb_init_index < 3; tb_init_index = tb_init_index + 1) begin
      tb_cov_rsvd_after[tb_init_index]  = 0;
      tb_cov_rsvd_before[tb_init_index] = 0;
    end
    for (tb_init_index = 0; tb_init_index < STEPS; tb_init_index = tb_init_index + 1)
    tb_cov_step[tb_init_index] = 0;
    for (tb_init_index = 0; tb_init_index < MODEL_ENTRIES; tb_init_index = tb_init_index + 1) begin
      tb_cov_code[tb_init_index] = 1'b0;
      tb_rt_seen[tb_init_index]  = 1'b0;
    end
    for (tb_init_index = 0; tb_init_index < EXP_DEPTH; tb_init_index = tb_init_index + 1)
    tb_ex_seen[tb_init_index] = -1;
    tb_set_knobs(100, 0, 0, 0, 0, 0);
    tb_cycle_limit = 100000;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    // Fixed default seed per test; fx_xinit repeats fx_stream's stimulus.
    if (tb_test == "fx_exhaustive") begin
      tb_seed        = 31;
      tb_cycle_limit = 20000;
    end else if (tb_test == "fx_corners") begin
      tb_seed        = 32;
      tb_cycle_limit = 20000;
    end else if (tb_test == "fx_round_trip") begin
      tb_seed        = 33;
      tb_cycle_limit = 20000;
    end else if (tb_test == "fx_stream" || tb_test == "fx_xinit") begin
      tb_seed        = 34;
      tb_cycle_limit = 300000;
    end else if (tb_test == "fx_reserved_stream") begin
      tb_seed        = 35;
      tb_cycle_limit = 200000;
    end else if (tb_test == "fx_reset") begin
      tb_seed        = 36;
      tb_cycle_limit = 100000;
    end else if (tb_test == "fx_perf") begin
      tb_seed        = 37;
      tb_cycle_limit = 10000;
    end else begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d TAG_W %0d", tb_test, tb_seed, TAG_W);
    if (TAG_W < 1 || TAG_W > 32) begin
      $display("ERROR: this bench draws tags of 1 to 32 bits, TAG_W is %0d", TAG_W);
      tb_fail("tag_width");
    end
    tb_gen_rng = tb_next(tb_seed ^ 32'h1234_5678);
    tb_drv_rng = tb_next(tb_seed ^ 32'h0bad_cafe);
    tb_bp_rng  = tb_next(tb_seed ^ 32'h5eed_0f0f);
    tb_build_model();

    // Power-on reset: low for five edges, released between edges.
    repeat (5) @(posedge clk);
    #3;
    rst_n             = 1'b1;
    tb_mon_reset_seen = tb_reset_events;
    tb_drv_reset_seen = tb_reset_events;
    @(negedge clk);

    if (tb_test == "fx_exhaustive") run_fx_exhaustive();
    else if (tb_test == "fx_corners") run_fx_corners();
    else if (tb_test == "fx_round_trip") run_fx_round_trip();
    else if (tb_test == "fx_stream" || tb_test == "fx_xinit") run_fx_stream();
    else if (tb_test == "fx_reserved_stream") run_fx_reserved_stream();
    else if (tb_test == "fx_reset") run_fx_reset();
    else if (tb_test == "fx_perf") run_fx_perf();
    else tb_fail("unknown_test");
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
