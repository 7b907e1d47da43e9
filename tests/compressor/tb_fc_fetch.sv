// tb_fc_fetch.sv: cycle-exact unit test of fc_fetch (test fetch_cycles), written from the
// specification's "Top-level ports", "Flow control and ordering", "Reset" and "Unit interfaces".
// A reference model of the read master predicts every output in every cycle; the memory answers
// in the grant cycle (latency 0) or later, with stray rd_valid, from a seeded xorshift generator.
module tb_fc_fetch;
  `include "fc_defs.vh"

  localparam integer ADDR_W = 10;
  localparam integer DEFAULT_SEED = 22;
  localparam integer RANDOM_CYCLES = 120000;
  localparam integer PHASE_CYCLES = 1500;
  // A wait of this many clocks or more counts as a long one for the cover tally.
  localparam integer LONG_WAIT = 100;

  logic                 clk;
  logic                 rst_n;
  logic                 jc_rd_want;
  logic [   ADDR_W-1:0] jc_rd_addr;
  logic                 fe_rd_issue;
  logic                 rd_req;
  logic [   ADDR_W-1:0] rd_addr;
  logic                 rd_gnt;
  logic [FC_WORD_W-1:0] rd_data;
  logic                 rd_valid;
  logic                 fe_word_valid;
  logic [FC_WORD_W-1:0] fe_word;
  logic                 en_word_ready;

  fc_fetch #(
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .jc_rd_want   (jc_rd_want),
      .jc_rd_addr   (jc_rd_addr),
      .fe_rd_issue  (fe_rd_issue),
      .rd_req       (rd_req),
      .rd_addr      (rd_addr),
      .rd_gnt       (rd_gnt),
      .rd_data      (rd_data),
      .rd_valid     (rd_valid),
      .fe_word_valid(fe_word_valid),
      .fe_word      (fe_word),
      .en_word_ready(en_word_ready)
  );

  // Reference model: request pending, read outstanding, word buffer; and their next values.
  logic                 model_req;
  logic [   ADDR_W-1:0] model_addr;
  logic                 model_out;
  logic                 model_buf_valid;
  logic [FC_WORD_W-1:0] model_buf_word;
  logic                 next_req;
  logic [   ADDR_W-1:0] next_addr;
  logic                 next_out;
  logic                 next_buf_valid;
  logic [FC_WORD_W-1:0] next_buf_word;
  // A read posted at the coming edge: the memory schedules its answer.
  logic                 model_post;

  // Memory side: the answer of the read in flight, due this many clocks after its grant edge.
  int                   answer_due;
  logic                 answer_stale;

  // Stimulus: the current stretch of each handshake input, and the phase profile.
  int                   want_left;
  logic                 want_level;
  int                   grant_left;
  logic                 grant_level;
  int                   ready_left;
  logic                 ready_level;
  int                   want_percent;
  int                   grant_percent;
  int                   ready_percent;
  int                   slow_memory_permille;
  int                   stray_percent;
  // One grant in this many, with no answer due, is answered in its grant cycle.
  int                   zero_latency_in;

  // Cover tally: each scenario must occur, or the test fails.
  int                   cover_issue;
  int                   cover_post;
  int                   cover_bypass;
  int                   cover_buffered;
  int                   cover_buffer_taken;
  int                   cover_buffer_long;
  int                   cover_grant_cycle_valid;
  int                   cover_grant_answer_bypass;
  int                   cover_grant_answer_buffered;
  int                   cover_grant_no_answer;
  int                   cover_issue_after_grant_answer;
  int                   cover_stray_req_waiting;
  int                   cover_stray_after_grant_answer;
  int                   cover_stray_empty;
  int                   cover_stray_full;
  int                   cover_blocked_out;
  int                   cover_blocked_buffer;
  int                   cover_blocked_req;
  int                   cover_grant_idle;
  int                   cover_long_grant;
  int                   cover_long_latency;
  int                   cover_reissue_after_bypass;
  int                   cover_reset_req;
  int                   cover_reset_out;
  int                   cover_reset_buffer;
  int                   cover_stale_answer;
  int                   cover_short_pulse;
  int                   buffer_age;
  int                   grant_wait;
  int                   latency_wait;
  logic                 bypass_last_edge;
  logic                 grant_answer_last_edge;

  // Clock, watchdog, generator, checks and RESULT line, shared with the other unit testbench.
  `include "fc_unit_tb.svh"

  // Reset values of the port table, and no word offered. fe_rd_issue is not defined in reset
  // (job control is reset too and wants nothing) and is not checked there.
  task automatic check_reset_values(input string where);
    expect_bit({where, " rd_req"}, rd_req, 1'b0);
    expect_bus({where, " rd_addr"}, 32'(rd_addr), 32'd0);
    expect_bit({where, " fe_word_valid"}, fe_word_valid, 1'b0);
  endtask

  // Compares every output with the model for the inputs now applied, and works out the model's
  // state after the coming rising edge. May run more than once in a clock; the last call counts.
  task automatic check_cycle;
    logic                 issue;
    logic                 arrive;
    logic                 offer_valid;
    logic [FC_WORD_W-1:0] offer_word;
    model_post = 1'b0;
    if (rst_n !== 1'b1) begin
      check_reset_values("in reset:");
      next_req       = 1'b0;
      next_out       = 1'b0;
      next_buf_valid = 1'b0;
      return;
    end
    issue       = jc_rd_want && !model_req && !model_out && !model_buf_valid;
    model_post  = model_req && rd_gnt;
    // Data counts for the read granted in this cycle (latency 0) or for the one outstanding.
    arrive      = rd_valid && (model_out || model_post);
    offer_valid = model_buf_valid || arrive;
    offer_word  = model_buf_valid ? model_buf_word : rd_data;
    expect_bit("fe_rd_issue", fe_rd_issue, issue);
    expect_bit("rd_req", rd_req, model_req);
    if (model_req) expect_bus("rd_addr", 32'(rd_addr), 32'(model_addr));
    expect_bit("fe_word_valid", fe_word_valid, offer_valid);
    if (offer_valid) expect_bus("fe_word", 32'(fe_word), 32'(offer_word));
    next_req       = model_req;
    next_addr      = model_addr;
    next_out       = model_out;
    next_buf_valid = model_buf_valid;
    next_buf_word  = model_buf_word;
    if (issue) begin
      next_req  = 1'b1;
      next_addr = jc_rd_addr;
    end else if (model_post) begin
      next_req = 1'b0;
    end
    // Outstanding from the grant edge until the answer; never for a read answered in its
    // grant cycle.
    if (model_post && !rd_valid) next_out = 1'b1;
    else if (arrive) next_out = 1'b0;
    if (model_buf_valid && en_word_ready) begin
      next_buf_valid = 1'b0;
    end else if (arrive && !en_word_ready) begin
      next_buf_valid = 1'b1;
      next_buf_word  = rd_data;
    end
  endtask

  // Cover tally for the clock whose inputs are applied; called once per clock, out of reset.
  task automatic tally_cycle;
    logic issue;
    logic arrive;
    issue  = jc_rd_want && !model_req && !model_out && !model_buf_valid;
    arrive = rd_valid && (model_out || model_post);
    if (issue) cover_issue = cover_issue + 1;
    if (issue && grant_answer_last_edge)
      cover_issue_after_grant_answer = cover_issue_after_grant_answer + 1;
    if (issue && bypass_last_edge) cover_reissue_after_bypass = cover_reissue_after_bypass + 1;
    if (model_post) cover_post = cover_post + 1;
    if (arrive && en_word_ready) cover_bypass = cover_bypass + 1;
    if (arrive && !en_word_ready) cover_buffered = cover_buffered + 1;
    if (model_buf_valid && en_word_ready) cover_buffer_taken = cover_buffer_taken + 1;
    if (model_post && rd_valid) cover_grant_cycle_valid = cover_grant_cycle_valid + 1;
    if (model_post && rd_valid && en_word_ready)
      cover_grant_answer_bypass = cover_grant_answer_bypass + 1;
    if (model_post && rd_valid && !en_word_ready)
      cover_grant_answer_buffered = cover_grant_answer_buffered + 1;
    if (model_post && !rd_valid) cover_grant_no_answer = cover_grant_no_answer + 1;
    if (rd_valid && !model_out && !model_req && !model_buf_valid)
      cover_stray_empty = cover_stray_empty + 1;
    if (rd_valid && !model_out && model_buf_valid) cover_stray_full = cover_stray_full + 1;
    if (rd_valid && model_req && !rd_gnt) cover_stray_req_waiting = cover_stray_req_waiting + 1;
    if (rd_valid && !arrive && grant_answer_last_edge)
      cover_stray_after_grant_answer = cover_stray_after_grant_answer + 1;
    if (jc_rd_want && model_out) cover_blocked_out = cover_blocked_out + 1;
    if (jc_rd_want && model_buf_valid && !model_out)
      cover_blocked_buffer = cover_blocked_buffer + 1;
    if (jc_rd_want && model_req) cover_blocked_req = cover_blocked_req + 1;
    if (rd_gnt && !model_req) cover_grant_idle = cover_grant_idle + 1;
    buffer_age   = (model_buf_valid && !en_word_ready) ? buffer_age + 1 : 0;
    grant_wait   = (model_req && !rd_gnt) ? grant_wait + 1 : 0;
    latency_wait = (model_out && !arrive) ? latency_wait + 1 : 0;
    if (buffer_age == LONG_WAIT) cover_buffer_long = cover_buffer_long + 1;
    if (grant_wait == LONG_WAIT) cover_long_grant = cover_long_grant + 1;
    if (latency_wait == LONG_WAIT) cover_long_latency = cover_long_latency + 1;
    bypass_last_edge       = arrive && en_word_ready;
    grant_answer_last_edge = model_post && rd_valid;
  endtask

  task automatic commit_model;
    model_req       = next_req;
    model_addr      = next_addr;
    model_out       = next_out;
    model_buf_valid = next_buf_valid;
    model_buf_word  = next_buf_word;
  endtask

  // Asynchronous reset between edges: the outputs drop at once, before any clock edge.
  task automatic assert_reset_now;
    #(2);
    rst_n = 1'b0;
    #(1);
    check_reset_values("at reset assertion:");
    model_req              = 1'b0;
    model_out              = 1'b0;
    model_buf_valid        = 1'b0;
    next_req               = 1'b0;
    next_out               = 1'b0;
    next_buf_valid         = 1'b0;
    model_post             = 1'b0;
    buffer_age             = 0;
    grant_wait             = 0;
    latency_wait           = 0;
    bypass_last_edge       = 1'b0;
    grant_answer_last_edge = 1'b0;
  endtask

  task automatic end_cycle;
    @(negedge clk);
    edge_index = edge_index + 1;
    commit_model();
  endtask

  // One clock with the given inputs, checked; the inputs are applied at the falling edge.
  task automatic drive_cycle(input logic want, input logic [ADDR_W-1:0] addr, input logic grant,
                             input logic valid, input logic [FC_WORD_W-1:0] data,
                             input logic ready);
    jc_rd_want    = want;
    jc_rd_addr    = addr;
    rd_gnt        = grant;
    rd_valid      = valid;
    rd_data       = data;
    en_word_ready = ready;
    #1;
    check_cycle();
    if (rst_n === 1'b1) tally_cycle();
    end_cycle();
  endtask

  // Answer latency after the grant edge: mostly one to three clocks, sometimes hundreds.
  function automatic int draw_latency;
    if (rand_below(1000) < slow_memory_permille) return 20 + rand_below(281);
    return 1 + rand_below(3);
  endfunction

  task automatic choose_phase;
    case (rand_below(
        5
    ))
      0: begin
        // Everything ready: the read of the next word overlaps the engine's use of this one.
        want_percent         = 100;
        grant_percent        = 100;
        ready_percent        = 100;
        long_permille        = 0;
        slow_memory_permille = 0;
        stray_percent        = 0;
        zero_latency_in      = 2;
      end
      1: begin
        want_percent         = 60;
        grant_percent        = 50;
        ready_percent        = 50;
        long_permille        = 5;
        slow_memory_permille = 5;
        stray_percent        = 5;
        zero_latency_in      = 4;
      end
      2: begin
        // Engine busy for long stretches: the word waits in the buffer.
        want_percent         = 90;
        grant_percent        = 80;
        ready_percent        = 20;
        long_permille        = 30;
        slow_memory_permille = 2;
        stray_percent        = 10;
        zero_latency_in      = 3;
      end
      3: begin
        // Slow grant and slow memory.
        want_percent         = 80;
        grant_percent        = 20;
        ready_percent        = 70;
        long_permille        = 20;
        slow_memory_permille = 20;
        stray_percent        = 5;
        zero_latency_in      = 4;
      end
      default: begin
        want_percent         = 90;
        grant_percent        = 70;
        ready_percent        = 80;
        long_permille        = 2;
        slow_memory_permille = 2;
        stray_percent        = 20;
        zero_latency_in      = 8;
      end
    endcase
    want_left  = 0;
    grant_left = 0;
    ready_left = 0;
  endtask

  // Directed opening: reset values; the specification's "Timing" read (grant delay two, data
  // latency two) with the engine ready (bypass), then with the engine busy (buffered).
  task automatic run_directed;
    check_reset_values("after the first edge in reset:");
    rst_n = 1'b1;
    drive_cycle(1'b0, 10'h155, 1'b0, 1'b0, 16'h1111, 1'b1);
    drive_cycle(1'b1, 10'h2A7, 1'b0, 1'b0, 16'h2222, 1'b1);
    drive_cycle(1'b1, 10'h000, 1'b0, 1'b0, 16'h3333, 1'b1);
    drive_cycle(1'b1, 10'h001, 1'b0, 1'b0, 16'h4444, 1'b1);
    drive_cycle(1'b1, 10'h002, 1'b1, 1'b0, 16'h5555, 1'b1);
    drive_cycle(1'b1, 10'h003, 1'b0, 1'b0, 16'h6666, 1'b1);
    drive_cycle(1'b1, 10'h004, 1'b0, 1'b1, 16'hBEEF, 1'b1);
    drive_cycle(1'b0, 10'h005, 1'b1, 1'b0, 16'h7777, 1'b1);
    // Second read answered while the engine is busy: the word waits in the buffer for 6 clocks.
    drive_cycle(1'b1, 10'h3C1, 1'b1, 1'b0, 16'h8888, 1'b1);
    drive_cycle(1'b1, 10'h3C2, 1'b1, 1'b0, 16'h9999, 1'b0);
    drive_cycle(1'b1, 10'h3C3, 1'b0, 1'b1, 16'hCAFE, 1'b0);
    repeat (6) drive_cycle(1'b1, 10'h3C4, 1'b1, 1'b1, 16'hAAAA, 1'b0);
    drive_cycle(1'b1, 10'h3C5, 1'b0, 1'b0, 16'hBBBB, 1'b1);
    drive_cycle(1'b0, 10'h3C6, 1'b0, 1'b0, 16'hCCCC, 1'b1);
    // The specification's "Grant delay 1, latency 0": the answer in the grant cycle goes
    // straight to the engine; nothing is left outstanding, so the next request rises at the
    // edge after the grant, and a rd_valid in that cycle is stray.
    drive_cycle(1'b1, 10'h0F0, 1'b0, 1'b0, 16'h0000, 1'b1);
    drive_cycle(1'b0, 10'h0F1, 1'b0, 1'b0, 16'h0001, 1'b1);
    drive_cycle(1'b0, 10'h0F2, 1'b1, 1'b1, 16'hD0D0, 1'b1);
    drive_cycle(1'b1, 10'h0F3, 1'b0, 1'b1, 16'h0F00, 1'b1);
    // A stray while the request waits for its grant; then grant and answer in one cycle with
    // the engine busy: the word goes into the buffer, and with the buffer full a rd_valid is
    // stray and no request rises until the engine takes the word.
    drive_cycle(1'b0, 10'h0F4, 1'b0, 1'b1, 16'h0BAD, 1'b0);
    drive_cycle(1'b1, 10'h0F5, 1'b1, 1'b1, 16'h5A5A, 1'b0);
    drive_cycle(1'b1, 10'h0F6, 1'b1, 1'b1, 16'h0003, 1'b0);
    drive_cycle(1'b1, 10'h0F7, 1'b0, 1'b0, 16'h0004, 1'b0);
    drive_cycle(1'b1, 10'h0F8, 1'b0, 1'b1, 16'h0005, 1'b1);
    // Buffer taken: the next request rises, is granted at once and answered in the grant cycle.
    drive_cycle(1'b1, 10'h0F9, 1'b1, 1'b0, 16'h0006, 1'b1);
    drive_cycle(1'b0, 10'h0FA, 1'b1, 1'b1, 16'hA5A5, 1'b1);
    drive_cycle(1'b0, 10'h0FB, 1'b0, 1'b0, 16'h0007, 1'b1);
    // A read not answered in its grant cycle is outstanding until a later answer (latency 1).
    drive_cycle(1'b1, 10'h0FC, 1'b0, 1'b0, 16'h0008, 1'b1);
    drive_cycle(1'b0, 10'h0FD, 1'b1, 1'b0, 16'h0009, 1'b1);
    drive_cycle(1'b1, 10'h0FE, 1'b0, 1'b1, 16'h3C3C, 1'b1);
    drive_cycle(1'b0, 10'h0FF, 1'b0, 1'b0, 16'h000A, 1'b1);
  endtask

  task automatic run_random;
    int   phase_left;
    int   reset_cycles;
    logic drive_valid;
    logic drive_grant;
    logic stale_now;
    logic grant_answered;
    phase_left   = 0;
    reset_cycles = 0;
    answer_due   = -1;
    answer_stale = 1'b0;
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      if (phase_left == 0) begin
        choose_phase();
        phase_left = PHASE_CYCLES;
      end
      phase_left = phase_left - 1;
      if (reset_cycles > 0) begin
        reset_cycles = reset_cycles - 1;
        if (reset_cycles == 0) rst_n = 1'b1;
      end
      next_stretch(want_left, want_level, want_percent);
      next_stretch(grant_left, grant_level, grant_percent);
      next_stretch(ready_left, ready_level, ready_percent);
      // The memory answers its read once, when due; an answer left over from before a reset
      // must come before the next grant, so the grant waits for it.
      drive_valid = 1'b0;
      stale_now   = 1'b0;
      if (answer_due == 0) begin
        drive_valid = 1'b1;
        answer_due  = -1;
        if (answer_stale) cover_stale_answer = cover_stale_answer + 1;
        stale_now    = answer_stale;
        answer_stale = 1'b0;
      end else if (answer_due > 0) begin
        answer_due = answer_due - 1;
      end else if (rand_below(100) < stray_percent && rand_below(4) == 0) begin
        drive_valid = 1'b1;
      end
      // A stale answer comes before the next grant, not in its cycle, where it would count.
      drive_grant = grant_level && !answer_stale && !(drive_valid && stale_now);
      // Now and then an answer in the grant cycle itself (latency 0); so is a stray that falls
      // in a grant cycle. Either way no later answer follows.
      if (drive_grant && rd_req === 1'b1 && answer_due < 0 && rand_below(zero_latency_in) == 0)
        drive_valid = 1'b1;
      grant_answered = drive_grant && rd_req === 1'b1 && drive_valid;
      jc_rd_want     = want_level;
      jc_rd_addr     = ADDR_W'(rand32());
      rd_gnt         = drive_grant;
      rd_valid       = drive_valid;
      rd_data        = 16'(rand32());
      en_word_ready  = ready_level;
      #1;
      check_cycle();
      if (rst_n === 1'b1) begin
        tally_cycle();
        if (model_post && !grant_answered) answer_due = draw_latency() - 1;
        // Now and then an asynchronous reset, often with a read pending, outstanding or a word
        // buffered; sometimes a pulse that falls and rises between two edges.
        if (rand_below(
                500
            ) == 0 || ((model_req || model_out || model_buf_valid) && rand_below(
                300
            ) == 0)) begin
          if (model_req && !model_post) cover_reset_req = cover_reset_req + 1;
          if (model_out || model_post) cover_reset_out = cover_reset_out + 1;
          if (model_buf_valid && !en_word_ready) cover_reset_buffer = cover_reset_buffer + 1;
          // The memory is reset with the block, so it mostly drops its answer; when it keeps
          // it, the answer comes before the next grant and must be ignored.
          if (answer_due >= 0) begin
            if (rand_below(2) == 0) begin
              answer_due   = -1;
              answer_stale = 1'b0;
            end else begin
              answer_stale = 1'b1;
            end
          end
          assert_reset_now();
          if (rand_below(3) == 0) begin
            #(1);
            rst_n             = 1'b1;
            cover_short_pulse = cover_short_pulse + 1;
            #(1);
            // Out of reset again before this edge: the edge acts on the emptied state.
            check_cycle();
          end else begin
            reset_cycles = 1 + rand_below(3);
          end
        end
      end
      end_cycle();
    end
    rst_n = 1'b1;
  endtask

  initial begin
    clk                            = 1'b0;
    rst_n                          = 1'b0;
    jc_rd_want                     = 1'b0;
    jc_rd_addr                     = '0;
    rd_gnt                         = 1'b0;
    rd_data                        = '0;
    rd_valid                       = 1'b0;
    en_word_ready                  = 1'b0;
    errors                         = 0;
    checks                         = 0;
    edge_index                     = 0;
    watchdog_limit                 = RANDOM_CYCLES + 2000;
    model_req                      = 1'b0;
    model_addr                     = '0;
    model_out                      = 1'b0;
    model_buf_valid                = 1'b0;
    model_buf_word                 = '0;
    next_req                       = 1'b0;
    next_addr                      = '0;
    next_out                       = 1'b0;
    next_buf_valid                 = 1'b0;
    next_buf_word                  = '0;
    model_post                     = 1'b0;
    answer_due                     = -1;
    answer_stale                   = 1'b0;
    want_left                      = 0;
    want_level                     = 1'b0;
    grant_left                     = 0;
    grant_level                    = 1'b0;
    ready_left                     = 0;
    ready_level                    = 1'b0;
    want_percent                   = 50;
    grant_percent                  = 50;
    ready_percent                  = 50;
    long_permille                  = 0;
    slow_memory_permille           = 0;
    stray_percent                  = 0;
    zero_latency_in                = 4;
    cover_issue                    = 0;
    cover_post                     = 0;
    cover_bypass                   = 0;
    cover_buffered                 = 0;
    cover_buffer_taken             = 0;
    cover_buffer_long              = 0;
    cover_grant_cycle_valid        = 0;
    cover_grant_answer_bypass      = 0;
    cover_grant_answer_buffered    = 0;
    cover_grant_no_answer          = 0;
    cover_issue_after_grant_answer = 0;
    cover_stray_req_waiting        = 0;
    cover_stray_after_grant_answer = 0;
    cover_stray_empty              = 0;
    cover_stray_full               = 0;
    cover_blocked_out              = 0;
    cover_blocked_buffer           = 0;
    cover_blocked_req              = 0;
    cover_grant_idle               = 0;
    cover_long_grant               = 0;
    cover_long_latency             = 0;
    cover_reissue_after_bypass     = 0;
    cover_reset_req                = 0;
    cover_reset_out                = 0;
    cover_reset_buffer             = 0;
    cover_stale_answer             = 0;
    cover_short_pulse              = 0;
    buffer_age                     = 0;
    grant_wait                     = 0;
    latency_wait                   = 0;
    bypass_last_edge               = 1'b0;
    grant_answer_last_edge         = 1'b0;
    start_test("fetch_cycles", DEFAULT_SEED, 32'hFE7C_0A57);
    @(negedge clk);
    if (test_name == "fetch_cycles") begin
      run_directed();
      run_random();
      check_cover("issue", cover_issue);
      check_cover("post", cover_post);
      check_cover("bypass", cover_bypass);
      check_cover("buffered", cover_buffered);
      check_cover("buffer_taken", cover_buffer_taken);
      check_cover("buffer_held_100_clocks", cover_buffer_long);
      check_cover("rd_valid_in_grant_cycle", cover_grant_cycle_valid);
      check_cover("grant_cycle_answer_bypass", cover_grant_answer_bypass);
      check_cover("grant_cycle_answer_buffered", cover_grant_answer_buffered);
      check_cover("grant_without_answer", cover_grant_no_answer);
      check_cover("issue_after_grant_cycle_answer", cover_issue_after_grant_answer);
      check_cover("stray_rd_valid_request_waiting", cover_stray_req_waiting);
      check_cover("stray_rd_valid_after_grant_cycle_answer", cover_stray_after_grant_answer);
      check_cover("stray_rd_valid_idle", cover_stray_empty);
      check_cover("stray_rd_valid_buffer_full", cover_stray_full);
      check_cover("want_blocked_by_outstanding", cover_blocked_out);
      check_cover("want_blocked_by_buffer", cover_blocked_buffer);
      check_cover("want_blocked_by_request", cover_blocked_req);
      check_cover("grant_without_request", cover_grant_idle);
      check_cover("grant_delay_100_clocks", cover_long_grant);
      check_cover("data_latency_100_clocks", cover_long_latency);
      check_cover("issue_after_bypass", cover_reissue_after_bypass);
      check_cover("reset_request_pending", cover_reset_req);
      check_cover("reset_read_outstanding", cover_reset_out);
      check_cover("reset_word_buffered", cover_reset_buffer);
      check_cover("answer_after_reset_ignored", cover_stale_answer);
      check_cover("reset_pulse_between_edges", cover_short_pulse);
    end else begin
      fail_unknown_test();
    end
    finish_test();
  end

endmodule
