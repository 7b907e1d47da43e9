// tb_wp_stream_slice.sv: unit test of wp_stream_slice (test wp_slice_stream), written from the
// specification's "wp_stream_slice". A queue model predicts in_ready, out_valid and out_data of
// a 1-bit and a 19-bit slice in every cycle; inputs change on the falling edge in random stretches
// from a seeded xorshift generator, so Icarus and Verilator see the same stimulus.
module tb_wp_stream_slice;
  localparam integer SLICES = 2;
  localparam integer MAX_W = 19;
  localparam integer NARROW_W = 1;
  localparam integer WIDE_W = 19;
  localparam integer DEFAULT_SEED = 5;
  localparam integer ROUNDS = 4;
  localparam integer PHASES_PER_ROUND = 8;
  localparam integer PHASE_CYCLES = 320;
  // The model queue holds more than the slice's two entries, so an overfull slice is reported
  // as a mismatch rather than lost in the model.
  localparam integer MODEL_DEPTH = 8;
  // Both entries held this many clocks with out_ready low counts as a long hold for the tally.
  localparam integer LONG_HOLD = 200;

  // Phase profiles.
  localparam integer PH_ALL_READY = 0;
  localparam integer PH_ALL_HELD = 1;
  localparam integer PH_RANDOM = 2;
  localparam integer PH_SLOW_SINK = 3;
  localparam integer PH_SPARSE_SOURCE = 4;
  localparam integer PH_BUSY = 5;

  logic                clk;
  logic                rst_n;
  logic [  SLICES-1:0] in_valid;
  logic [   MAX_W-1:0] in_data         [SLICES];
  logic [  SLICES-1:0] out_ready;
  wire  [  SLICES-1:0] in_ready;
  wire  [  SLICES-1:0] out_valid;
  wire  [NARROW_W-1:0] narrow_out_data;
  wire  [  WIDE_W-1:0] wide_out_data;

  wp_stream_slice #(
      .WIDTH(NARROW_W)
  ) u_narrow_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid[0]),
      .in_ready (in_ready[0]),
      .in_data  (in_data[0][NARROW_W-1:0]),
      .out_valid(out_valid[0]),
      .out_ready(out_ready[0]),
      .out_data (narrow_out_data)
  );

  wp_stream_slice #(
      .WIDTH(WIDE_W)
  ) u_wide_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid[1]),
      .in_ready (in_ready[1]),
      .in_data  (in_data[1][WIDE_W-1:0]),
      .out_valid(out_valid[1]),
      .out_ready(out_ready[1]),
      .out_data (wide_out_data)
  );

  // Queue model of each slice: beats taken and not yet delivered, state after the last edge,
  // and its next value; armed is low from reset to the first edge after release.
  logic [ MAX_W-1:0] model_q           [SLICES] [MODEL_DEPTH];
  int                model_head        [SLICES];
  int                model_count       [SLICES];
  logic              model_armed       [SLICES];
  int                next_head         [SLICES];
  int                next_count        [SLICES];
  logic              next_armed        [SLICES];
  logic              push_due          [SLICES];
  logic [ MAX_W-1:0] push_data         [SLICES];
  // Hold rule checked against the previous cycle, apart from the model.
  logic              hold_due          [SLICES];
  logic [ MAX_W-1:0] held_data         [SLICES];
  logic              next_hold_due     [SLICES];
  logic [ MAX_W-1:0] next_held_data    [SLICES];
  // Handshakes of the cycle just checked, by the model.
  logic              cycle_take        [SLICES];
  logic              cycle_leave       [SLICES];

  // Source and sink: the beat on offer, and the current stretch of each handshake input.
  logic              offer_valid       [SLICES];
  logic [ MAX_W-1:0] offer_data        [SLICES];
  logic              offer_taken       [SLICES];
  logic              sink_ready        [SLICES];
  int                valid_left        [SLICES];
  logic              valid_level       [SLICES];
  int                ready_left        [SLICES];
  logic              ready_level       [SLICES];
  int                valid_percent;
  int                ready_percent;
  int                phase_kind;

  // The timing diagram's beats A to D, and after each edge E0..E6 in_ready, out_valid and the
  // beat on out_data, with the out_ready hold-off before each edge.
  logic [ MAX_W-1:0] beat              [     4];
  logic              exp_ready         [     7];
  logic              exp_valid         [     7];
  int                exp_beat          [     7];
  logic              hold_off          [     7];
  // Outputs before an input change between edges.
  logic [SLICES-1:0] ready_before;
  logic [SLICES-1:0] valid_before;
  logic [ MAX_W-1:0] data_before       [SLICES];

  // Throughput with out_ready high, measured in the all-ready phases.
  int                perf_clocks       [SLICES];
  int                perf_beats        [SLICES];

  // Cover tally, per slice: each scenario must occur, or the test fails.
  int                cover_takes       [SLICES];
  int                cover_leaves      [SLICES];
  int                cover_pass_through[SLICES];
  int                cover_skid_fills  [SLICES];
  int                cover_skid_moves  [SLICES];
  int                cover_blocked     [SLICES];
  int                cover_long_hold   [SLICES];
  int                full_hold_cycles  [SLICES];
  int                cover_reset_full  [SLICES];
  int                cover_reset_one   [SLICES];
  int                cover_short_pulse;
  int                cover_wiggles;

  // Clock, watchdog, generator, checks and RESULT line, shared with the other wrapper tests.
  `include "wp_unit_tb.svh"

  function automatic int width_of(input int idx);
    return (idx == 0) ? NARROW_W : WIDE_W;
  endfunction

  function automatic logic [MAX_W-1:0] width_mask(input int idx);
    return MAX_W'((33'd1 << width_of(idx)) - 33'd1);
  endfunction

  function automatic logic [MAX_W-1:0] out_data_of(input int idx);
    return (idx == 0) ? MAX_W'(narrow_out_data) : MAX_W'(wide_out_data);
  endfunction

  function automatic string port_name(input int idx, input string port);
    return $sformatf("WIDTH %0d %s", width_of(idx), port);
  endfunction

  // Checks of one slice's port; the message names the slice by its width and is built only
  // on a mismatch, which keeps the run short.
  task automatic expect_port_bit(input int idx, input string port, input logic got,
                                 input logic expected);
    checks = checks + 1;
    if (got !== expected)
      report_error($sformatf("%s: expected %b, got %b", port_name(idx, port), expected, got));
  endtask

  task automatic expect_port_bus(input int idx, input string port, input logic [31:0] got,
                                 input logic [31:0] expected);
    checks = checks + 1;
    if (got !== expected)
      report_error($sformatf("%s: expected %0h, got %0h", port_name(idx, port), expected, got));
  endtask

  // Reset values of the specification: output register and skid entry empty, out_data 0,
  // in_ready 0.
  task automatic check_reset_values(input string where);
    for (int idx = 0; idx < SLICES; idx++) begin
      expect_port_bit(idx, {where, " in_ready"}, in_ready[idx], 1'b0);
      expect_port_bit(idx, {where, " out_valid"}, out_valid[idx], 1'b0);
      expect_port_bus(idx, {where, " out_data"}, 32'(out_data_of(idx)), 32'd0);
    end
  endtask

  task automatic clear_model(input int idx);
    model_count[idx]   = 0;
    model_armed[idx]   = 1'b0;
    next_count[idx]    = 0;
    next_armed[idx]    = 1'b0;
    push_due[idx]      = 1'b0;
    hold_due[idx]      = 1'b0;
    next_hold_due[idx] = 1'b0;
    cycle_take[idx]    = 1'b0;
    cycle_leave[idx]   = 1'b0;
  endtask

  // Compares every output with the model for the inputs now applied, and works out the model's
  // state after the coming rising edge.
  task automatic check_cycle;
    logic             ready;
    logic [MAX_W-1:0] data_now;
    if (rst_n !== 1'b1) begin
      check_reset_values("in reset:");
      for (int idx = 0; idx < SLICES; idx++) clear_model(idx);
      return;
    end
    for (int idx = 0; idx < SLICES; idx++) begin
      data_now = out_data_of(idx);
      ready    = model_armed[idx] && (model_count[idx] < 2);
      expect_port_bit(idx, "in_ready", in_ready[idx], ready);
      if (model_count[idx] == 0) begin
        // Nothing taken since reset or all delivered: no beat may show, old or repeated.
        expect_port_bit(idx, "out_valid (nothing held)", out_valid[idx], 1'b0);
      end else begin
        expect_port_bit(idx, "out_valid", out_valid[idx], 1'b1);
        expect_port_bus(idx, "out_data (queue head)", 32'(data_now),
                        32'(model_q[idx][model_head[idx]]));
      end
      if (hold_due[idx]) begin
        expect_port_bit(idx, "out_valid held while not ready", out_valid[idx], 1'b1);
        expect_port_bus(idx, "out_data held while not ready", 32'(data_now), 32'(held_data[idx]));
      end
      next_hold_due[idx] = (out_valid[idx] === 1'b1) && (out_ready[idx] === 1'b0);
      next_held_data[idx] = data_now;
      cycle_take[idx] = (in_valid[idx] === 1'b1) && ready;
      cycle_leave[idx] = (out_ready[idx] === 1'b1) && (model_count[idx] > 0);
      next_armed[idx] = 1'b1;
      next_count[idx] = model_count[idx] + (cycle_take[idx] ? 1 : 0) - (cycle_leave[idx] ? 1 : 0);
      next_head[idx] = cycle_leave[idx] ? (model_head[idx] + 1) % MODEL_DEPTH : model_head[idx];
      push_due[idx] = cycle_take[idx];
      push_data[idx] = in_data[idx] & width_mask(idx);
      if (next_count[idx] > 2) begin
        report_error($sformatf(
                     "%s: model holds %0d beats, more than two entries",
                     port_name(
                         idx, "occupancy"
                     ),
                     next_count[idx]
                     ));
        next_count[idx] = 2;
      end
    end
  endtask

  // Cover tally and throughput for the clock just checked; called once per clock, out of reset.
  task automatic tally_cycle(input logic measure);
    for (int idx = 0; idx < SLICES; idx++) begin
      if (cycle_take[idx]) cover_takes[idx] = cover_takes[idx] + 1;
      if (cycle_leave[idx]) cover_leaves[idx] = cover_leaves[idx] + 1;
      if (cycle_take[idx] && cycle_leave[idx] && model_count[idx] == 1)
        cover_pass_through[idx] = cover_pass_through[idx] + 1;
      if (cycle_take[idx] && !cycle_leave[idx] && model_count[idx] == 1)
        cover_skid_fills[idx] = cover_skid_fills[idx] + 1;
      if (cycle_leave[idx] && model_count[idx] == 2)
        cover_skid_moves[idx] = cover_skid_moves[idx] + 1;
      if (in_valid[idx] && !cycle_take[idx] && model_armed[idx])
        cover_blocked[idx] = cover_blocked[idx] + 1;
      if (model_count[idx] == 2 && !out_ready[idx])
        full_hold_cycles[idx] = full_hold_cycles[idx] + 1;
      else full_hold_cycles[idx] = 0;
      if (full_hold_cycles[idx] == LONG_HOLD) cover_long_hold[idx] = cover_long_hold[idx] + 1;
      if (measure) begin
        perf_clocks[idx] = perf_clocks[idx] + 1;
        if (cycle_take[idx] && cycle_leave[idx]) perf_beats[idx] = perf_beats[idx] + 1;
      end
    end
  endtask

  task automatic commit_model;
    for (int idx = 0; idx < SLICES; idx++) begin
      if (push_due[idx])
        model_q[idx][(model_head[idx]+model_count[idx])%MODEL_DEPTH] = push_data[idx];
      push_due[idx]    = 1'b0;
      model_head[idx]  = next_head[idx];
      model_count[idx] = next_count[idx];
      model_armed[idx] = next_armed[idx];
      hold_due[idx]    = next_hold_due[idx];
      held_data[idx]   = next_held_data[idx];
    end
  endtask

  task automatic apply_inputs;
    for (int idx = 0; idx < SLICES; idx++) begin
      in_valid[idx]  = offer_valid[idx];
      in_data[idx]   = offer_data[idx] & width_mask(idx);
      out_ready[idx] = sink_ready[idx];
    end
  endtask

  // Outputs come straight from flops: wiggling every input between edges must not move them.
  task automatic wiggle_inputs;
    for (int idx = 0; idx < SLICES; idx++) begin
      ready_before[idx] = in_ready[idx];
      valid_before[idx] = out_valid[idx];
      data_before[idx]  = out_data_of(idx);
      in_valid[idx]     = ~in_valid[idx];
      in_data[idx]      = MAX_W'(rand32()) & width_mask(idx);
      out_ready[idx]    = ~out_ready[idx];
    end
    #(1);
    for (int idx = 0; idx < SLICES; idx++) begin
      expect_port_bit(idx, "in_ready after input change between edges", in_ready[idx],
                      ready_before[idx]);
      expect_port_bit(idx, "out_valid after input change between edges", out_valid[idx],
                      valid_before[idx]);
      expect_port_bus(idx, "out_data after input change between edges", 32'(out_data_of(idx)),
                      32'(data_before[idx]));
    end
    apply_inputs();
    cover_wiggles = cover_wiggles + 1;
  endtask

  // Asynchronous reset between edges: the outputs drop at once, before any clock edge.
  task automatic assert_reset_now;
    for (int idx = 0; idx < SLICES; idx++) begin
      if (model_count[idx] == 2) cover_reset_full[idx] = cover_reset_full[idx] + 1;
      if (model_count[idx] == 1) cover_reset_one[idx] = cover_reset_one[idx] + 1;
    end
    #(2);
    rst_n = 1'b0;
    #(1);
    check_reset_values("at reset assertion:");
    for (int idx = 0; idx < SLICES; idx++) begin
      clear_model(idx);
      offer_valid[idx] = 1'b0;
    end
  endtask

  // Ends the clock: past the rising edge to the next falling edge, where the model advances.
  task automatic end_cycle;
    @(negedge clk);
    edge_index = edge_index + 1;
    commit_model();
  endtask

  // One clock with the inputs on offer, checked; the inputs are applied at the falling edge.
  task automatic run_cycle(input logic measure);
    apply_inputs();
    #(1);
    check_cycle();
    if (rst_n === 1'b1) tally_cycle(measure);
    end_cycle();
  endtask

  // Source rule: a beat on offer and not taken stays on offer, unchanged; otherwise a new beat
  // or, with in_valid low, junk data that the slice must not take.
  task automatic next_offer(input int idx, input logic taken);
    if (offer_valid[idx] && !taken) return;
    offer_valid[idx] = valid_level[idx];
    offer_data[idx]  = MAX_W'(rand32()) & width_mask(idx);
  endtask

  task automatic choose_phase(input int kind);
    phase_kind = kind;
    case (kind)
      PH_ALL_READY: begin
        valid_percent = 100;
        ready_percent = 100;
        long_permille = 0;
      end
      PH_ALL_HELD: begin
        valid_percent = 100;
        ready_percent = 0;
        long_permille = 0;
      end
      PH_RANDOM: begin
        valid_percent = 50;
        ready_percent = 50;
        long_permille = 5;
      end
      PH_SLOW_SINK: begin
        valid_percent = 90;
        ready_percent = 20;
        long_permille = 30;
      end
      PH_SPARSE_SOURCE: begin
        valid_percent = 20;
        ready_percent = 90;
        long_permille = 10;
      end
      default: begin
        valid_percent = 80;
        ready_percent = 80;
        long_permille = 2;
      end
    endcase
    for (int idx = 0; idx < SLICES; idx++) begin
      valid_left[idx] = 0;
      ready_left[idx] = 0;
    end
  endtask

  // Release at the falling edge, clear of the rising one: in_ready must stay low until the first
  // rising edge after release and rise there.
  task automatic release_reset;
    rst_n = 1'b1;
    #(1);
    for (int idx = 0; idx < SLICES; idx++)
      expect_port_bit(idx, "in_ready before the first edge after release", in_ready[idx], 1'b0);
  endtask

  // The specification's timing diagram: A taken at E0 and out at E1; B held through the hold-off
  // at E2 and E3; C parks in the skid entry at E2; B leaves at E4; D taken at E5.
  task automatic run_diagram;
    beat[0]   = 19'h5_A5A5;
    beat[1]   = 19'h2_3C3C;
    beat[2]   = 19'h7_0F0F;
    beat[3]   = 19'h1_F00F;
    exp_ready = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1};
    exp_valid = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0};
    exp_beat  = '{0, 1, 1, 1, 2, 3, 3};
    hold_off  = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0};
    // Before E0: in_ready high since the edge after release, nothing on the output.
    for (int idx = 0; idx < SLICES; idx++) begin
      expect_port_bit(idx, "diagram in_ready before E0", in_ready[idx], 1'b1);
      expect_port_bit(idx, "diagram out_valid before E0", out_valid[idx], 1'b0);
    end
    for (int step = 0; step < 7; step++) begin
      for (int idx = 0; idx < SLICES; idx++) begin
        // A before E0, B before E1, C before E2, D from before E3 until taken at E5.
        offer_valid[idx] = (step <= 5);
        offer_data[idx]  = beat[(step<3)?step : 3];
        sink_ready[idx]  = !hold_off[step];
      end
      run_cycle(1'b0);
      #(1);
      for (int idx = 0; idx < SLICES; idx++) begin
        expect_port_bit(idx, $sformatf("diagram in_ready after E%0d", step), in_ready[idx],
                        exp_ready[step]);
        expect_port_bit(idx, $sformatf("diagram out_valid after E%0d", step), out_valid[idx],
                        exp_valid[step]);
        if (exp_valid[step])
          expect_port_bus(idx, $sformatf("diagram out_data after E%0d", step), 32'(out_data_of(idx
                          )), 32'(beat[exp_beat[step]] & width_mask(idx)));
      end
    end
    for (int idx = 0; idx < SLICES; idx++) offer_valid[idx] = 1'b0;
  endtask

  // Directed opening: reset values over several edges in reset with beats offered, release,
  // then the timing diagram.
  task automatic run_directed;
    for (int idx = 0; idx < SLICES; idx++) begin
      offer_valid[idx] = 1'b1;
      offer_data[idx]  = MAX_W'(rand32());
      sink_ready[idx]  = 1'b1;
    end
    repeat (3) run_cycle(1'b0);
    release_reset();
    for (int idx = 0; idx < SLICES; idx++) offer_valid[idx] = 1'b0;
    run_cycle(1'b0);
    run_diagram();
    repeat (2) run_cycle(1'b0);
  endtask

  // Now and then an asynchronous reset in the middle of a stream; more often while the wide slice
  // holds two beats or the narrow one holds one.
  function automatic logic reset_due;
    if (rand_below(500) == 0) return 1'b1;
    if (model_count[1] == 2 && rand_below(150) == 0) return 1'b1;
    return model_count[0] == 1 && rand_below(150) == 0;
  endfunction

  // One phase of random stretches; resets come only in the random profiles.
  task automatic run_phase;
    int   reset_cycles;
    logic measure;
    int   stretch_left;
    logic stretch_level;
    reset_cycles = 0;
    for (int idx = 0; idx < SLICES; idx++) offer_taken[idx] = 1'b0;
    for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
      if (reset_cycles > 0) begin
        reset_cycles = reset_cycles - 1;
        if (reset_cycles == 0) rst_n = 1'b1;
      end
      for (int idx = 0; idx < SLICES; idx++) begin
        // Scalars for the inout arguments: Icarus mishandles array elements there.
        stretch_left  = valid_left[idx];
        stretch_level = valid_level[idx];
        next_stretch(stretch_left, stretch_level, valid_percent);
        valid_left[idx]  = stretch_left;
        valid_level[idx] = stretch_level;
        stretch_left     = ready_left[idx];
        stretch_level    = ready_level[idx];
        next_stretch(stretch_left, stretch_level, ready_percent);
        ready_left[idx]  = stretch_left;
        ready_level[idx] = stretch_level;
        next_offer(idx, offer_taken[idx]);
        sink_ready[idx] = ready_level[idx];
      end
      // From the third clock of an all-ready phase on (one to arm after a reset, one to fill),
      // one beat must pass every clock.
      measure = (phase_kind == PH_ALL_READY) && (cycle >= 2);
      apply_inputs();
      #(1);
      check_cycle();
      for (int idx = 0; idx < SLICES; idx++) begin
        offer_taken[idx] = (in_valid[idx] && in_ready[idx] === 1'b1);
      end
      if (rst_n === 1'b1) begin
        tally_cycle(measure);
        if (rand_below(8) == 0) wiggle_inputs();
        if (phase_kind >= PH_RANDOM && reset_cycles == 0 && reset_due()) begin
          assert_reset_now();
          for (int idx = 0; idx < SLICES; idx++) offer_taken[idx] = 1'b0;
          if (rand_below(3) == 0) begin
            // A pulse that falls and rises between two edges: no edge sees it, but it empties
            // the slice, and in_ready waits for the next edge.
            #(1);
            release_reset();
            cover_short_pulse = cover_short_pulse + 1;
            check_cycle();
          end else begin
            reset_cycles = 1 + rand_below(3);
          end
        end
      end
      end_cycle();
    end
    if (reset_cycles > 0) begin
      rst_n = 1'b1;
      run_cycle(1'b0);
    end
  endtask

  // Several sub-seeds; each round has one all-ready and one all-held phase, then random ones.
  task automatic run_random;
    for (int round = 0; round < ROUNDS; round++) begin
      reseed(32'h51_1CE5, round + 1);
      for (int phase = 0; phase < PHASES_PER_ROUND; phase++) begin
        if (phase == 1) choose_phase(PH_ALL_READY);
        else if (phase == 3) choose_phase(PH_ALL_HELD);
        else choose_phase(PH_RANDOM + rand_below(4));
        run_phase();
      end
    end
  endtask

  task automatic report_perf;
    for (int idx = 0; idx < SLICES; idx++) begin
      $display("PERF wp_stream_slice WIDTH %0d: %0d beats in %0d clocks with out_ready high",
               width_of(idx), perf_beats[idx], perf_clocks[idx]);
      checks = checks + 1;
      if (perf_clocks[idx] == 0 || perf_beats[idx] != perf_clocks[idx])
        report_error($sformatf("WIDTH %0d: not one beat a clock with out_ready high", width_of(idx)
                     ));
    end
  endtask

  initial begin
    clk               = 1'b0;
    rst_n             = 1'b0;
    in_valid          = '0;
    out_ready         = '0;
    errors            = 0;
    checks            = 0;
    edge_index        = 0;
    watchdog_limit    = ROUNDS * PHASES_PER_ROUND * (PHASE_CYCLES + 2) + 200;
    long_permille     = 0;
    valid_percent     = 50;
    ready_percent     = 50;
    phase_kind        = PH_RANDOM;
    cover_short_pulse = 0;
    cover_wiggles     = 0;
    for (int idx = 0; idx < SLICES; idx++) begin
      in_data[idx]        = '0;
      model_head[idx]     = 0;
      next_head[idx]      = 0;
      push_data[idx]      = '0;
      held_data[idx]      = '0;
      next_held_data[idx] = '0;
      clear_model(idx);
      offer_valid[idx]        = 1'b0;
      offer_data[idx]         = '0;
      sink_ready[idx]         = 1'b0;
      valid_left[idx]         = 0;
      valid_level[idx]        = 1'b0;
      ready_left[idx]         = 0;
      ready_level[idx]        = 1'b0;
      perf_clocks[idx]        = 0;
      perf_beats[idx]         = 0;
      cover_takes[idx]        = 0;
      cover_leaves[idx]       = 0;
      cover_pass_through[idx] = 0;
      cover_skid_fills[idx]   = 0;
      cover_skid_moves[idx]   = 0;
      cover_blocked[idx]      = 0;
      cover_long_hold[idx]    = 0;
      full_hold_cycles[idx]   = 0;
      cover_reset_full[idx]   = 0;
      cover_reset_one[idx]    = 0;
    end
    start_test("wp_slice_stream", DEFAULT_SEED, 32'h5EED_511C);
    @(negedge clk);
    if (test_name == "wp_slice_stream") begin
      run_directed();
      run_random();
      report_perf();
      for (int idx = 0; idx < SLICES; idx++) begin
        check_cover(port_name(idx, "take"), cover_takes[idx]);
        check_cover(port_name(idx, "leave"), cover_leaves[idx]);
        check_cover(port_name(idx, "take_and_leave_one_held"), cover_pass_through[idx]);
        check_cover(port_name(idx, "skid_fill"), cover_skid_fills[idx]);
        check_cover(port_name(idx, "leave_with_skid_full"), cover_skid_moves[idx]);
        check_cover(port_name(idx, "valid_blocked"), cover_blocked[idx]);
        check_cover(port_name(idx, "full_held_200_clocks"), cover_long_hold[idx]);
      end
      check_cover("WIDTH 19 reset_with_two_held", cover_reset_full[1]);
      check_cover("WIDTH 1 reset_with_one_held", cover_reset_one[0]);
      check_cover("reset_pulse_between_edges", cover_short_pulse);
      check_cover("inputs_changed_between_edges", cover_wiggles);
    end else begin
      fail_unknown_test();
    end
    finish_test();
  end

endmodule
