// tb_wp_randomizer.sv: unit tests of wp_randomizer and wp_derandomizer (wp_rand_example,
// wp_rand_stream, wp_derand_sync), written from the specification's "wp_randomizer and
// wp_derandomizer": a model of the 15-stage register of 1 + x^14 + x^15, the worked example,
// random streams with bit_en gaps, restart and reset mid-stream, round trip, self-synchronization
// from a wrong state and the threefold line error. The randomizer's output feeds the derandomizer.
module tb_wp_randomizer;
  localparam integer DEFAULT_SEED = 11;
  localparam integer STAGES = 15;
  localparam logic [STAGES-1:0] START_STATE = '1;
  localparam integer STREAM_BITS = 40000;
  localparam integer SYNC_ROUNDS = 300;
  // The derandomizer is right from the 16th bit after a wrong state: the first 15 may be wrong.
  localparam integer SYNC_BITS = 15;

  logic clk;
  logic rst_n;
  logic rz_restart;
  logic rz_bit_en;
  logic rz_bit_in;
  wire  rz_bit_out;
  logic dz_restart;
  logic dz_bit_en;
  logic dz_bit_in;
  wire  dz_bit_out;

  wp_randomizer u_randomizer (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(rz_restart),
      .bit_en (rz_bit_en),
      .bit_in (rz_bit_in),
      .bit_out(rz_bit_out)
  );

  wp_derandomizer u_derandomizer (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(dz_restart),
      .bit_en (dz_bit_en),
      .bit_in (dz_bit_in),
      .bit_out(dz_bit_out)
  );

  // The models: element k-1 is stage k, stage 1 the newest bit. Both shift in the line bit y.
  logic [STAGES-1:0] model_rz_state;
  logic [STAGES-1:0] model_dz_state;
  // Line bits the derandomizer has heard from the randomizer since its own restart or a wrong
  // state (at least 15 once both restarted together).
  int                dz_bits_since_sync;
  // Line errors: the positions, counted in derandomizer bits, where x must come out wrong.
  int                dz_bit_count;
  int                error_at;

  // Tally: each must occur, or the test fails.
  int                cover_gap;
  int                cover_long_gap;
  int                cover_restart_both;
  int                cover_restart_with_bit;
  int                cover_restart_dz_only;
  int                cover_reset_mid_stream;
  int                cover_wrong_bits;
  int                cover_synced_rounds;
  int                cover_line_errors;

  // Clock, watchdog, generator, checks and RESULT line, shared with the other wrapper tests.
  `include "wp_unit_tb.svh"

  function automatic logic model_out(input logic [STAGES-1:0] state, input logic bit_value);
    return bit_value ^ state[13] ^ state[14];
  endfunction

  // Reset: both registers load the start state at once; no bit is offered around it.
  task automatic apply_reset;
    @(negedge clk);
    rz_bit_en  = 1'b0;
    dz_bit_en  = 1'b0;
    rz_restart = 1'b0;
    dz_restart = 1'b0;
    #(CLK_HALF / 2);
    rst_n = 1'b0;
    #(CLK_HALF / 4);
    model_rz_state     = START_STATE;
    model_dz_state     = START_STATE;
    dz_bits_since_sync = SYNC_BITS;
    error_at           = -100;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One clock: inputs driven after the falling edge, bit_out checked against the models just
  // before the rising edge, then the models take the edge. line_from_rz: the derandomizer hears
  // the randomizer's line (else garbage_bit); flip: a line error on this bit.
  task automatic one_clock(input logic bit_en, input logic x_bit, input logic restart_rz,
                           input logic restart_dz, input logic line_from_rz,
                           input logic garbage_bit, input logic flip);
    logic expect_y;
    logic line_bit;
    logic expect_x;
    @(negedge clk);
    rz_bit_en  = bit_en;
    rz_bit_in  = x_bit;
    rz_restart = restart_rz;
    dz_bit_en  = bit_en;
    dz_restart = restart_dz;
    expect_y   = model_out(model_rz_state, x_bit);
    line_bit   = (line_from_rz ? expect_y : garbage_bit) ^ flip;
    dz_bit_in  = line_bit;
    #(CLK_HALF / 2);
    edge_index = edge_index + 1;
    if (bit_en && flip) error_at = dz_bit_count;
    if (bit_en) begin
      expect_bit("randomizer bit_out", rz_bit_out, expect_y);
      expect_x = model_out(model_dz_state, line_bit);
      expect_bit("derandomizer bit_out", dz_bit_out, expect_x);
      // Round trip: once the derandomizer has heard 15 line bits, it returns the randomizer's
      // input, but for a line error at this bit or 14 or 15 bits before it.
      if (line_from_rz && !restart_dz && dz_bits_since_sync >= SYNC_BITS) begin
        checks = checks + 1;
        if ((dz_bit_count == error_at) || (dz_bit_count == error_at + 14) ||
            (dz_bit_count == error_at + 15)) begin
          if (dz_bit_out !== !x_bit) report_error("line error not seen at k, k+14 or k+15");
          else cover_line_errors = cover_line_errors + 1;
        end else if (dz_bit_out !== x_bit) begin
          report_error($sformatf(
                       "round trip: got %b for input %b, %0d bits after sync",
                       dz_bit_out,
                       x_bit,
                       dz_bits_since_sync
                       ));
        end
      end
      if (line_from_rz && !restart_dz && dz_bits_since_sync < SYNC_BITS && dz_bit_out !== x_bit)
        cover_wrong_bits = cover_wrong_bits + 1;
    end
    // The edge: restart wins over bit_en (that bit is not shifted in).
    @(posedge clk);
    if (restart_rz) model_rz_state = START_STATE;
    else if (bit_en) model_rz_state = {model_rz_state[STAGES-2:0], expect_y};
    // A restart empties the register, and with it a line error not yet shifted out.
    if (restart_dz) begin
      model_dz_state = START_STATE;
      error_at       = -100;
    end else if (bit_en) begin
      model_dz_state = {model_dz_state[STAGES-2:0], line_bit};
      dz_bit_count   = dz_bit_count + 1;
      if (line_from_rz) dz_bits_since_sync = dz_bits_since_sync + 1;
    end
    if (bit_en && restart_rz) cover_restart_with_bit = cover_restart_with_bit + 1;
  endtask

  // The worked example of the specification, typed in from it: 32 zeros from the start state
  // give y = 1 at k = 14, 28 and 29 only; the derandomizer returns the zeros. Then all ones
  // from the start state stay all ones.
  task automatic run_example;
    logic [31:0] expect_y;
    logic [31:0] got_y;
    logic [31:0] got_x;
    expect_y     = 32'b0;
    expect_y[14] = 1'b1;
    expect_y[28] = 1'b1;
    expect_y[29] = 1'b1;
    apply_reset();
    for (int k = 0; k < 32; k++) begin
      @(negedge clk);
      rz_bit_en  = 1'b1;
      rz_bit_in  = 1'b0;
      rz_restart = 1'b0;
      dz_bit_en  = 1'b1;
      dz_restart = 1'b0;
      #(1);
      dz_bit_in = rz_bit_out;
      #(CLK_HALF / 2);
      got_y[k]   = rz_bit_out;
      got_x[k]   = dz_bit_out;
      edge_index = edge_index + 1;
    end
    expect_bus("worked example: y(0..31)", got_y, expect_y);
    expect_bus("worked example: derandomized x(0..31)", got_x, 32'd0);
    // All ones from a restart: a fixed point of the start state.
    @(negedge clk);
    rz_restart = 1'b1;
    dz_restart = 1'b1;
    rz_bit_en  = 1'b0;
    dz_bit_en  = 1'b0;
    for (int k = 0; k < 40; k++) begin
      @(negedge clk);
      rz_restart = 1'b0;
      dz_restart = 1'b0;
      rz_bit_en  = 1'b1;
      dz_bit_en  = 1'b1;
      rz_bit_in  = 1'b1;
      #(1);
      dz_bit_in = rz_bit_out;
      #(CLK_HALF / 2);
      expect_bit($sformatf("all ones from the start state, bit %0d", k), rz_bit_out, 1'b1);
      expect_bit($sformatf("all ones derandomized, bit %0d", k), dz_bit_out, 1'b1);
      edge_index = edge_index + 1;
    end
    @(negedge clk);
    rz_bit_en = 1'b0;
    dz_bit_en = 1'b0;
  endtask

  // Random bits with random bit_en gaps (some long), restarts of both units together (some in a
  // clock with bit_en high), restarts of the derandomizer alone (a receiver starting mid-stream),
  // asynchronous resets mid-stream and single line errors; every bit against the models and,
  // where the derandomizer is in step, against the randomizer's input.
  task automatic run_stream;
    int   gap_left;
    logic bit_en;
    logic restart_both;
    logic restart_dz;
    logic flip;
    int   bits_done;
    gap_left  = 0;
    bits_done = 0;
    apply_reset();
    while (bits_done < STREAM_BITS) begin
      if (gap_left > 0) begin
        gap_left = gap_left - 1;
        bit_en   = 1'b0;
      end else begin
        bit_en = 1'b1;
        if (rand_below(100) < 20) begin
          if (rand_below(100) < 5) begin
            gap_left       = 20 + rand_below(200);
            cover_long_gap = cover_long_gap + 1;
          end else begin
            gap_left = 1 + rand_below(3);
          end
          cover_gap = cover_gap + 1;
        end
      end
      restart_both = (rand_below(1000) < 3);
      restart_dz = !restart_both && (rand_below(1000) < 3);
      flip = bit_en && !restart_both && !restart_dz && (dz_bits_since_sync >= SYNC_BITS) &&
          (dz_bit_count > error_at + 40) && (rand_below(1000) < 2);
      if (restart_both) cover_restart_both = cover_restart_both + 1;
      if (restart_dz) cover_restart_dz_only = cover_restart_dz_only + 1;
      one_clock(bit_en, rand_below(2) == 1, restart_both, restart_both || restart_dz, 1'b1, 1'b0,
                flip);
      // Both restarted together: in step at once. The derandomizer alone: 15 bits to catch up.
      if (restart_both) dz_bits_since_sync = SYNC_BITS;
      if (restart_dz) dz_bits_since_sync = 0;
      if (bit_en) bits_done = bits_done + 1;
      if (rand_below(10000) < 3) begin
        apply_reset();
        cover_reset_mid_stream = cover_reset_mid_stream + 1;
      end
    end
  endtask

  // Self-synchronization: the derandomizer hears garbage for a while (any state), then the
  // randomizer's line; from the 16th bit of that line on, it returns the randomizer's input.
  task automatic run_sync;
    int garbage_bits;
    int wrong_before;
    apply_reset();
    for (int round = 0; round < SYNC_ROUNDS; round++) begin
      garbage_bits = 1 + rand_below(40);
      for (int k = 0; k < garbage_bits; k++) begin
        one_clock(1'b1, rand_below(2) == 1, 1'b0, 1'b0, 1'b0, rand_below(2) == 1, 1'b0);
      end
      dz_bits_since_sync = 0;
      wrong_before       = cover_wrong_bits;
      for (int k = 0; k < SYNC_BITS + 20; k++) begin
        one_clock(rand_below(100) < 80, rand_below(2) == 1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
      end
      if (cover_wrong_bits > wrong_before) cover_synced_rounds = cover_synced_rounds + 1;
    end
  endtask

  initial begin
    clk                    = 1'b0;
    rst_n                  = 1'b0;
    rz_restart             = 1'b0;
    rz_bit_en              = 1'b0;
    rz_bit_in              = 1'b0;
    dz_restart             = 1'b0;
    dz_bit_en              = 1'b0;
    dz_bit_in              = 1'b0;
    errors                 = 0;
    checks                 = 0;
    edge_index             = 0;
    long_permille          = 0;
    watchdog_limit         = 4 * STREAM_BITS + SYNC_ROUNDS * 120 + 1000;
    model_rz_state         = START_STATE;
    model_dz_state         = START_STATE;
    dz_bits_since_sync     = SYNC_BITS;
    dz_bit_count           = 0;
    error_at               = -100;
    cover_gap              = 0;
    cover_long_gap         = 0;
    cover_restart_both     = 0;
    cover_restart_with_bit = 0;
    cover_restart_dz_only  = 0;
    cover_reset_mid_stream = 0;
    cover_wrong_bits       = 0;
    cover_synced_rounds    = 0;
    cover_line_errors      = 0;
    start_test("wp_rand_stream", DEFAULT_SEED, 32'h1E14_0F15);
    if (test_name == "wp_rand_example") begin
      run_example();
    end else if (test_name == "wp_rand_stream") begin
      run_stream();
      check_cover("bit_en_gap", cover_gap);
      check_cover("bit_en_long_gap", cover_long_gap);
      check_cover("restart_both", cover_restart_both);
      check_cover("restart_with_bit_en", cover_restart_with_bit);
      check_cover("restart_derandomizer_alone", cover_restart_dz_only);
      check_cover("reset_mid_stream", cover_reset_mid_stream);
      check_cover("line_error_seen_three_times", cover_line_errors);
    end else if (test_name == "wp_derand_sync") begin
      run_sync();
      $display("INFO: %0d of %0d rounds started with wrong bits", cover_synced_rounds, SYNC_ROUNDS);
      check_cover("wrong_bits_before_sync", cover_wrong_bits);
      check_cover("rounds_with_wrong_bits", cover_synced_rounds);
    end else begin
      fail_unknown_test();
    end
    finish_test();
  end

endmodule
