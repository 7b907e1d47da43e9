// tb_fc_engine.sv: unit tests of fc_engine: engine_exhaustive, engine_backpressure, engine_reset.
// Expected bytes and flags come only from the table reference model (fc_ref_pkg); clock
// figures are checked against the specification's "Clocks per word". Inputs change on the
// falling edge and are sampled one step later, so a handshake seen there happens at the next
// rising edge.
module tb_fc_engine;
  `include "fc_defs.vh"

  localparam integer CLK_HALF = 5;
  // Reset edges land this long after a falling edge, away from both clock edges.
  localparam integer RESET_OFFSET = 2;
  localparam integer SB_INDEX_W = 6;
  localparam integer SB_DEPTH = 1 << SB_INDEX_W;
  // Clocks with the sink ready and work pending but no handshake before the test gives up.
  localparam integer STALL_LIMIT = 64;
  localparam integer MAX_ERRORS_SHOWN = 20;
  localparam integer HARD_CYCLE_LIMIT = 5000000;
  localparam integer WORDS_PER_MODE = 65536;
  localparam integer BACKPRESSURE_WORDS = 20000;
  // Worst case per mode, specification "Clocks per word".
  localparam integer SPEC_MAX_14 = 12;
  localparam integer SPEC_MAX_16 = 14;
  localparam integer SPEC_MAX_12 = 8;

  logic                 clk;
  logic                 rst_n;
  logic                 fe_word_valid;
  logic [FC_WORD_W-1:0] fe_word;
  logic [FC_MODE_W-1:0] jc_mode;
  logic                 en_word_ready;
  logic                 en_byte_valid;
  logic [FC_BYTE_W-1:0] en_byte;
  logic                 en_illegal;
  logic                 st_byte_ready;

  fc_engine u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .fe_word_valid(fe_word_valid),
      .fe_word      (fe_word),
      .jc_mode      (jc_mode),
      .en_word_ready(en_word_ready),
      .en_byte_valid(en_byte_valid),
      .en_byte      (en_byte),
      .en_illegal   (en_illegal),
      .st_byte_ready(st_byte_ready)
  );

  // Scoreboard in load order; counts only grow, the index is the count modulo SB_DEPTH.
  logic [8:0] sb_code[0:SB_DEPTH-1];
  logic [FC_WORD_W-1:0] sb_word[0:SB_DEPTH-1];
  logic [FC_MODE_W-1:0] sb_mode[0:SB_DEPTH-1];
  int sb_load_edge[0:SB_DEPTH-1];
  int sb_loaded;  // words taken by the engine
  int sb_filled;  // bytes that have appeared in the output register
  int sb_taken;  // bytes taken from the output register

  // Output register as sampled in the previous clock, for the hold check.
  logic prev_valid;
  logic prev_ready;
  logic [FC_BYTE_W-1:0] prev_byte;
  logic prev_illegal;

  // Clock figures of the current sweep.
  logic measure_clocks;
  logic check_no_idle;
  int clocks_min;
  int clocks_max;
  int gap_min;
  int gap_max;
  int clocks_off_spec;
  int idle_words;
  int last_out_seq;
  int last_out_edge;
  int sweep_start;

  // Sink-ready stretches for the backpressure test.
  int ready_left;
  logic ready_level;

  string test_name;
  int seed;
  int errors;
  int checks;
  int edge_index;
  int stall_count;
  int watchdog_limit;
  logic word_taken;

  always #CLK_HALF clk = ~clk;

  // Backstop for a wait that does not pass through the per-test checks.
  int hard_cycles;
  initial hard_cycles = 0;
  always @(posedge clk) begin
    hard_cycles <= hard_cycles + 1;
    if (hard_cycles > HARD_CYCLE_LIMIT) begin
      $display("RESULT: FAIL %s watchdog", test_name);
      $fatal(1);
    end
  end

  function automatic string mode_name(input logic [FC_MODE_W-1:0] mode);
    case (mode)
      FC_MODE_14TO8: return "14to8";
      FC_MODE_16TO8: return "16to8";
      FC_MODE_12TO8: return "12to8";
      default:       return "rsvd";
    endcase
  endfunction

  function automatic int spec_max_clocks(input logic [FC_MODE_W-1:0] mode);
    case (mode)
      FC_MODE_14TO8: return SPEC_MAX_14;
      FC_MODE_16TO8: return SPEC_MAX_16;
      default:       return SPEC_MAX_12;
    endcase
  endfunction

  // Clocks of one word by the specification: one for the load plus one per step of the mode's
  // sequence down to the MSL row ("State sequences", "Clocks per word").
  function automatic int spec_clocks(input logic [FC_MODE_W-1:0] mode,
                                     input logic [FC_WORD_W-1:0] word);
    int steps;
    case (mode)
      FC_MODE_14TO8: begin
        if (word[15]) steps = 2;
        else if (word[14]) steps = 1;
        else steps = 13 - fc_ref_pkg::fc_ref_msl(word);
        if (steps > SPEC_MAX_14 - 1) steps = SPEC_MAX_14 - 1;
      end
      FC_MODE_16TO8: begin
        steps = 15 - fc_ref_pkg::fc_ref_msl(word);
        if (steps > SPEC_MAX_16 - 1) steps = SPEC_MAX_16 - 1;
      end
      default: begin
        steps = 14 - fc_ref_pkg::fc_ref_msl({1'b0, word[14:0]});
        if (steps > SPEC_MAX_12 - 1) steps = SPEC_MAX_12 - 1;
      end
    endcase
    return steps + 1;
  endfunction

  task automatic report_error(input string message);
    errors = errors + 1;
    if (errors <= MAX_ERRORS_SHOWN) $display("ERROR: edge %0d: %s", edge_index, message);
  endtask

  task automatic fail_watchdog(input string reason);
    $display("INFO: watchdog: %s at edge %0d", reason, edge_index);
    $display("RESULT: FAIL %s watchdog", test_name);
    $fatal(1);
  endtask

  task automatic begin_sweep(input logic measure, input logic no_idle);
    measure_clocks  = measure;
    check_no_idle   = no_idle;
    clocks_min      = 1 << 30;
    clocks_max      = 0;
    gap_min         = 1 << 30;
    gap_max         = 0;
    clocks_off_spec = 0;
    idle_words      = 0;
    last_out_seq    = -1;
    last_out_edge   = 0;
    sweep_start     = sb_loaded;
  endtask

  // A byte appeared in the output register at the previous edge: clocks from its word's load.
  task automatic record_fill;
    logic [SB_INDEX_W-1:0] index;
    int                    clocks;
    index = SB_INDEX_W'(sb_filled);
    if (measure_clocks) begin
      clocks = (edge_index - 1) - sb_load_edge[index];
      if (clocks < clocks_min) clocks_min = clocks;
      if (clocks > clocks_max) clocks_max = clocks;
      if (clocks != spec_clocks(sb_mode[index], sb_word[index])) begin
        // Every word's count must match its row's place in the sequence, not only the maximum.
        clocks_off_spec = clocks_off_spec + 1;
        errors          = errors + 1;
        if (clocks_off_spec <= 4)
          $display(
              "ERROR: mode %s word %04h: %0d clocks, the specification's sequence gives %0d",
              mode_name(
                  sb_mode[index]
              ),
              sb_word[index],
              clocks,
              spec_clocks(
                  sb_mode[index], sb_word[index]
              )
          );
      end
      // The next word must load at this word's stop clock when it was already offered.
      if (check_no_idle && sb_loaded > sb_filled + 1) begin
        if (sb_load_edge[(sb_filled+1)%SB_DEPTH] != edge_index - 1) begin
          idle_words = idle_words + 1;
          report_error($sformatf(
                       "mode %s word %04h: next word loaded at edge %0d, not at the stop edge %0d",
                       mode_name(
                           sb_mode[index]
                       ),
                       sb_word[index],
                       sb_load_edge[(sb_filled+1)%SB_DEPTH],
                       edge_index - 1
                       ));
        end
      end
    end
    last_out_seq  = sb_filled;
    last_out_edge = edge_index - 1;
    sb_filled     = sb_filled + 1;
  endtask

  // Sample the ports just before a rising edge and account for the handshakes at that edge.
  task automatic sample_cycle;
    logic                  word_hs;
    logic                  byte_hs;
    logic [SB_INDEX_W-1:0] index;
    int                    gap;
    word_hs = (fe_word_valid === 1'b1) && (en_word_ready === 1'b1);
    byte_hs = (en_byte_valid === 1'b1) && (st_byte_ready === 1'b1);
    checks  = checks + 1;
    if ((^{en_word_ready, en_byte_valid}) === 1'bx)
      report_error($sformatf(
                   "handshake output unknown: en_word_ready %b en_byte_valid %b",
                   en_word_ready,
                   en_byte_valid
                   ));
    if (en_byte_valid === 1'b1 && (^{en_byte, en_illegal}) === 1'bx)
      report_error($sformatf("byte or flag unknown while valid: %b %b", en_illegal, en_byte));
    // Output register held while valid and not taken.
    if (prev_valid && !prev_ready) begin
      if (en_byte_valid !== 1'b1 || en_byte !== prev_byte || en_illegal !== prev_illegal)
        report_error($sformatf(
                     "output changed while waiting: was %b %02h, now valid %b %b %02h",
                     prev_illegal,
                     prev_byte,
                     en_byte_valid,
                     en_illegal,
                     en_byte
                     ));
    end
    // A new byte is in the output register.
    if (en_byte_valid === 1'b1 && (!prev_valid || prev_ready)) begin
      if (sb_filled >= sb_loaded) report_error("byte in the output register with no word loaded");
      else record_fill();
    end
    if (byte_hs) begin
      if (sb_taken >= sb_filled) begin
        report_error("byte taken with no word outstanding");
      end else begin
        index = SB_INDEX_W'(sb_taken);
        if ({en_illegal, en_byte} !== sb_code[index])
          report_error($sformatf(
                       "mode %s word %04h: got illegal %b byte %02h, expected illegal %b byte %02h",
                       mode_name(
                           sb_mode[index]
                       ),
                       sb_word[index],
                       en_illegal,
                       en_byte,
                       sb_code[index][8],
                       sb_code[index][7:0]
                       ));
        sb_taken = sb_taken + 1;
      end
    end
    if (word_hs) begin
      index               = SB_INDEX_W'(sb_loaded);
      sb_word[index]      = fe_word;
      sb_mode[index]      = jc_mode;
      sb_code[index]      = fc_ref_pkg::fc_ref_code(jc_mode, fe_word);
      sb_load_edge[index] = edge_index;
      if (measure_clocks && sb_loaded > sweep_start) begin
        gap = edge_index - sb_load_edge[(sb_loaded-1)%SB_DEPTH];
        if (gap < gap_min) gap_min = gap;
        if (gap > gap_max) gap_max = gap;
      end
      // The previous word's byte is already out: the engine idled before this load.
      if (check_no_idle && sb_loaded > sweep_start && last_out_seq == sb_loaded - 1) begin
        idle_words = idle_words + 1;
        report_error($sformatf(
                     "word %04h loaded at edge %0d, the previous word stopped at edge %0d",
                     fe_word,
                     edge_index,
                     last_out_edge
                     ));
      end
      sb_loaded = sb_loaded + 1;
    end
    word_taken   = word_hs;
    prev_valid   = (en_byte_valid === 1'b1);
    prev_ready   = (st_byte_ready === 1'b1);
    prev_byte    = en_byte;
    prev_illegal = en_illegal;
    // Cycle watchdogs: no progress with the sink ready and work pending, or too long overall.
    if ((fe_word_valid || sb_taken < sb_loaded) && st_byte_ready && !word_hs && !byte_hs)
      stall_count = stall_count + 1;
    else if (word_hs || byte_hs) stall_count = 0;
    if (stall_count > STALL_LIMIT) fail_watchdog("no handshake with the sink ready");
    if (edge_index > watchdog_limit) fail_watchdog("cycle limit");
  endtask

  // Drives are set at a falling edge; sample, then pass the rising edge to the next falling one.
  task automatic step_cycle;
    #1;
    sample_cycle();
    @(negedge clk);
    edge_index = edge_index + 1;
  endtask

  task automatic drain;
    fe_word_valid = 1'b0;
    while (sb_taken < sb_loaded) step_cycle();
    // A few idle clocks: nothing more may come out.
    repeat (3) step_cycle();
  endtask

  task automatic check_drained(input string where);
    checks = checks + 1;
    if (sb_loaded != sb_filled || sb_filled != sb_taken)
      report_error($sformatf(
                   "%s: %0d words loaded, %0d bytes produced, %0d taken",
                   where,
                   sb_loaded,
                   sb_filled,
                   sb_taken
                   ));
  endtask

  task automatic run_exhaustive;
    logic [FC_MODE_W-1:0] modes     [0:2];
    int                   next_word;
    modes          = '{FC_MODE_14TO8, FC_MODE_16TO8, FC_MODE_12TO8};
    watchdog_limit = 3 * WORDS_PER_MODE * (SPEC_MAX_16 + 4) + 1000;
    for (int i = 0; i < 3; i++) begin
      jc_mode       = modes[i];
      st_byte_ready = 1'b1;
      repeat (2) step_cycle();
      // Clocks per word: edges from the word's load handshake to the edge that puts its byte in
      // the output register (the load clock plus one per step). With the output taken at once
      // the byte handshake follows one edge later. Gap: edges between two word loads.
      begin_sweep(1'b1, 1'b1);
      next_word = 0;
      while (next_word < WORDS_PER_MODE) begin
        fe_word_valid = 1'b1;
        fe_word       = next_word[FC_WORD_W-1:0];
        step_cycle();
        if (word_taken) next_word = next_word + 1;
      end
      drain();
      check_drained($sformatf("mode %s", mode_name(modes[i])));
      $display("CLOCKS mode=%s min=%0d max=%0d spec_max=%0d", mode_name(modes[i]), clocks_min,
               clocks_max, spec_max_clocks(modes[i]));
      $display("GAP mode=%s min=%0d max=%0d spec_max=%0d", mode_name(modes[i]), gap_min, gap_max,
               spec_max_clocks(modes[i]));
      $display("INFO: mode %s: %0d words differ from the specification's step count, %0d idle",
               mode_name(modes[i]), clocks_off_spec, idle_words);
      checks = checks + 1;
      if (clocks_max > spec_max_clocks(modes[i]) || gap_max > spec_max_clocks(modes[i]))
        report_error($sformatf(
                     "mode %s: clocks per word above the specification's worst case %0d",
                     mode_name(
                         modes[i]
                     ),
                     spec_max_clocks(
                         modes[i]
                     )
                     ));
    end
  endtask

  // Random word with a uniformly chosen MSL, so that every map row is drawn often.
  function automatic logic [FC_WORD_W-1:0] random_word;
    int                   msl;
    logic [FC_WORD_W-1:0] low_bits;
    msl      = $urandom_range(15, 0);
    low_bits = FC_WORD_W'($urandom);
    case ($urandom_range(
        31, 0
    ))
      0: return '0;
      1: return '1;
      default:
      return (FC_WORD_W'(1) << msl) | (low_bits & ((FC_WORD_W'(1) << msl) - FC_WORD_W'(1)));
    endcase
  endfunction

  // Sink ready in random stretches: mostly short, sometimes hundreds of clocks.
  task automatic next_ready;
    if (ready_left == 0) begin
      ready_level = ($urandom_range(1, 0) == 1);
      if ($urandom_range(15, 0) == 0) ready_left = $urandom_range(200, 20);
      else ready_left = $urandom_range(8, 1);
    end
    st_byte_ready = ready_level;
    ready_left    = ready_left - 1;
  endtask

  task automatic run_backpressure;
    int sent;
    int job_length;
    watchdog_limit = BACKPRESSURE_WORDS * 200;
    ready_left     = 0;
    sent           = 0;
    begin_sweep(1'b0, 1'b0);
    while (sent < BACKPRESSURE_WORDS) begin
      // The mode changes only between jobs, with the engine empty, as job control does it.
      fe_word_valid = 1'b0;
      while (sb_taken < sb_loaded) begin
        next_ready();
        step_cycle();
      end
      jc_mode    = FC_MODE_W'($urandom_range(2, 0));
      job_length = $urandom_range(40, 1);
      for (int j = 0; j < job_length && sent < BACKPRESSURE_WORDS; j++) begin
        if ($urandom_range(3, 0) == 0) begin
          fe_word_valid = 1'b0;
          repeat ($urandom_range(
              3, 1
          )) begin
            next_ready();
            step_cycle();
          end
        end
        fe_word_valid = 1'b1;
        fe_word       = random_word();
        word_taken    = 1'b0;
        while (!word_taken) begin
          next_ready();
          step_cycle();
        end
        sent = sent + 1;
      end
    end
    st_byte_ready = 1'b1;
    drain();
    check_drained("backpressure");
    checks = checks + 1;
    if (sb_taken != BACKPRESSURE_WORDS)
      report_error($sformatf("%0d words sent, %0d bytes taken", BACKPRESSURE_WORDS, sb_taken));
  endtask

  // Reset between edges: outputs drop at once, the words in flight are dropped.
  task automatic pulse_reset;
    #(RESET_OFFSET);
    rst_n         = 1'b0;
    fe_word_valid = 1'b0;
    #1;
    checks = checks + 1;
    if (en_byte_valid !== 1'b0) report_error("en_byte_valid not low at once in reset");
    sb_filled   = sb_loaded;
    sb_taken    = sb_loaded;
    stall_count = 0;
    prev_valid  = 1'b0;
    prev_ready  = 1'b0;
    repeat (2) begin
      @(negedge clk);
      edge_index = edge_index + 1;
      #1;
      checks = checks + 1;
      if (en_byte_valid !== 1'b0) report_error("en_byte_valid high in reset");
    end
    #(RESET_OFFSET);
    rst_n = 1'b1;
    @(negedge clk);
    edge_index = edge_index + 1;
  endtask

  // One word, reset a given number of clocks after the clock of its load handshake (0: before
  // the load edge). With the sink held off the byte waits and a second word follows it.
  task automatic reset_case(input logic [FC_MODE_W-1:0] mode, input logic [FC_WORD_W-1:0] word,
                            input int offset, input logic sink_held);
    logic [FC_WORD_W-1:0] candidates   [0:3];
    logic [FC_WORD_W-1:0] second_word;
    logic [FC_WORD_W-1:0] next_word;
    int                   since_load;
    logic                 done;
    logic                 first_loaded;
    candidates    = '{16'h00FF, 16'h1F00, 16'h0777, 16'h3333};
    second_word   = 16'h0001;
    jc_mode       = mode;
    st_byte_ready = !sink_held;
    fe_word_valid = 1'b1;
    fe_word       = word;
    since_load    = -1;
    done          = 1'b0;
    first_loaded  = 1'b0;
    while (!done) begin
      #1;
      if (since_load < 0 && fe_word_valid && en_word_ready === 1'b1) since_load = 0;
      if (since_load == offset) begin
        pulse_reset();
        done = 1'b1;
      end else begin
        sample_cycle();
        if (since_load == 0 && !first_loaded) begin
          first_loaded  = 1'b1;
          fe_word_valid = sink_held;
          fe_word       = second_word;
        end else if (word_taken) begin
          fe_word_valid = 1'b0;
        end
        @(negedge clk);
        edge_index = edge_index + 1;
        if (since_load >= 0) since_load = since_load + 1;
        if (since_load < 0 && edge_index > watchdog_limit) fail_watchdog("word never loaded");
      end
    end
    // After release: idle clocks, then a word whose byte differs from the dropped ones.
    st_byte_ready = 1'b1;
    repeat (3) step_cycle();
    next_word = candidates[0];
    for (int i = 3; i >= 0; i--) begin
      if (fc_ref_pkg::fc_ref_code(
              mode, candidates[i]
          ) != fc_ref_pkg::fc_ref_code(
              mode, word
          ) && fc_ref_pkg::fc_ref_code(
              mode, candidates[i]
          ) != fc_ref_pkg::fc_ref_code(
              mode, second_word
          ))
        next_word = candidates[i];
    end
    fe_word_valid = 1'b1;
    fe_word       = next_word;
    word_taken    = 1'b0;
    while (!word_taken) step_cycle();
    drain();
    check_drained(
        $sformatf(
        "reset mode %s word %04h offset %0d held %b", mode_name(mode), word, offset, sink_held));
  endtask

  task automatic run_reset;
    logic [FC_WORD_W-1:0] words_14[0:4];
    logic [FC_WORD_W-1:0] words_16[0:3];
    logic [FC_WORD_W-1:0] words_12[0:3];
    int                   cases;
    // Longest word, a middle row, the top row, and the illegal rows. Offsets run from the load
    // clock through every step, the last step and the stop clock, to the byte waiting (sink held)
    // or just offered (sink ready), for the mode's longest word.
    words_14       = '{16'h0005, 16'h0100, 16'h2ABC, 16'h4567, 16'h8123};
    words_16       = '{16'h0003, 16'h0421, 16'hF0F0, 16'h1234};
    words_12       = '{16'h0055, 16'h0C00, 16'h4321, 16'h8042};
    watchdog_limit = 200000;
    cases          = 0;
    for (int held = 0; held < 2; held++) begin
      for (int offset = 0; offset <= SPEC_MAX_14 + 3; offset++) begin
        for (int i = 0; i < 5; i++) reset_case(FC_MODE_14TO8, words_14[i], offset, held == 1);
        cases = cases + 5;
      end
      for (int offset = 0; offset <= SPEC_MAX_16 + 3; offset++) begin
        for (int i = 0; i < 4; i++) reset_case(FC_MODE_16TO8, words_16[i], offset, held == 1);
        cases = cases + 4;
      end
      for (int offset = 0; offset <= SPEC_MAX_12 + 3; offset++) begin
        for (int i = 0; i < 4; i++) reset_case(FC_MODE_12TO8, words_12[i], offset, held == 1);
        cases = cases + 4;
      end
    end
    $display("INFO: %0d reset cases", cases);
  endtask

  initial begin
    clk            = 1'b0;
    rst_n          = 1'b0;
    fe_word_valid  = 1'b0;
    fe_word        = '0;
    jc_mode        = FC_MODE_14TO8;
    st_byte_ready  = 1'b0;
    errors         = 0;
    checks         = 0;
    edge_index     = 0;
    stall_count    = 0;
    watchdog_limit = 1000;
    sb_loaded      = 0;
    sb_filled      = 0;
    sb_taken       = 0;
    prev_valid     = 1'b0;
    prev_ready     = 1'b0;
    prev_byte      = '0;
    prev_illegal   = 1'b0;
    ready_left     = 0;
    ready_level    = 1'b1;
    word_taken     = 1'b0;
    begin_sweep(1'b0, 1'b0);
    if (!$value$plusargs("test=%s", test_name)) test_name = "engine_exhaustive";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO: test %s seed %0d", test_name, seed);
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    #(RESET_OFFSET);
    rst_n = 1'b1;
    @(negedge clk);
    if (test_name == "engine_exhaustive") run_exhaustive();
    else if (test_name == "engine_backpressure") run_backpressure();
    else if (test_name == "engine_reset") run_reset();
    else begin
      $display("RESULT: FAIL %s unknown test", test_name);
      $fatal(1);
    end
    $display("INFO: %0d checks, %0d errors, %0d words, %0d edges", checks, errors, sb_taken,
             edge_index);
    if (errors == 0) begin
      $display("RESULT: PASS %s", test_name);
      $finish;
    end else begin
      $display("RESULT: FAIL %s %0d mismatches", test_name, errors);
      $fatal(1);
    end
  end

endmodule
