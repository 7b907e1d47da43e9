// tb_fc_store.sv: cycle-exact unit test of fc_store (test store_cycles), written from the
// specification's "Flow control and ordering", "Reset" and "Unit interfaces". A reference model
// of the one-byte register predicts every output in every cycle; inputs change on the falling
// edge in random stretches from a seeded xorshift generator, so Icarus and Verilator agree.
module tb_fc_store;
  `include "fc_defs.vh"

  localparam integer ADDR_W = 10;
  localparam integer DEFAULT_SEED = 21;
  localparam integer RANDOM_CYCLES = 120000;
  localparam integer PHASE_CYCLES = 1500;
  // A hold-off of this many clocks or more counts as a long one for the cover tally.
  localparam integer LONG_HOLD = 100;

  logic                 clk;
  logic                 rst_n;
  logic                 en_byte_valid;
  logic [FC_BYTE_W-1:0] en_byte;
  logic                 en_illegal;
  logic [   ADDR_W-1:0] jc_wr_addr;
  logic                 jc_wr_last;
  logic                 st_byte_ready;
  logic                 st_take;
  logic                 wr_req;
  logic [   ADDR_W-1:0] wr_addr;
  logic [FC_BYTE_W-1:0] wr_data;
  logic                 wr_illegal;
  logic                 wr_last;
  logic                 wr_gnt;
  logic                 st_done;
  logic                 st_done_last;
  logic                 st_done_illegal;

  fc_store #(
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .en_byte_valid  (en_byte_valid),
      .en_byte        (en_byte),
      .en_illegal     (en_illegal),
      .jc_wr_addr     (jc_wr_addr),
      .jc_wr_last     (jc_wr_last),
      .st_byte_ready  (st_byte_ready),
      .st_take        (st_take),
      .wr_req         (wr_req),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .wr_illegal     (wr_illegal),
      .wr_last        (wr_last),
      .wr_gnt         (wr_gnt),
      .st_done        (st_done),
      .st_done_last   (st_done_last),
      .st_done_illegal(st_done_illegal)
  );

  // Reference model of the store register: state after the last edge, and its next value.
  logic                 model_full;
  logic [   ADDR_W-1:0] model_addr;
  logic [FC_BYTE_W-1:0] model_data;
  logic                 model_illegal;
  logic                 model_last;
  logic                 next_full;
  logic [   ADDR_W-1:0] next_addr;
  logic [FC_BYTE_W-1:0] next_data;
  logic                 next_illegal;
  logic                 next_last;
  int                   hold_cycles;

  // Stimulus: the current stretch of each handshake input, and the phase profile.
  int                   valid_left;
  logic                 valid_level;
  int                   grant_left;
  logic                 grant_level;
  int                   valid_percent;
  int                   grant_percent;
  logic                 engine_like;

  // Cover tally: each scenario must occur, or the test fails.
  int                   cover_takes;
  int                   cover_posts;
  int                   cover_refills;
  int                   cover_refill_runs;
  int                   refill_run;
  int                   cover_held_last;
  int                   cover_held_illegal;
  int                   cover_posted_last;
  int                   cover_posted_illegal;
  int                   cover_grant_empty;
  int                   cover_blocked;
  int                   cover_long_hold;
  int                   cover_reset_held;
  int                   cover_short_pulse;

  // Clock, watchdog, generator, checks and RESULT line, shared with the other unit testbench.
  `include "fc_unit_tb.svh"

  // Reset values of the port table; st_byte_ready and st_take are not defined in reset and are
  // not checked there.
  task automatic check_reset_values(input string where);
    expect_bit({where, " wr_req"}, wr_req, 1'b0);
    expect_bus({where, " wr_addr"}, 32'(wr_addr), 32'd0);
    expect_bus({where, " wr_data"}, 32'(wr_data), 32'd0);
    expect_bit({where, " wr_illegal"}, wr_illegal, 1'b0);
    expect_bit({where, " wr_last"}, wr_last, 1'b0);
    expect_bit({where, " st_done"}, st_done, 1'b0);
    expect_bit({where, " st_done_last"}, st_done_last, 1'b0);
    expect_bit({where, " st_done_illegal"}, st_done_illegal, 1'b0);
  endtask

  // Compares every output with the model for the inputs now applied, and works out the model's
  // state after the coming rising edge. May run more than once in a clock; the last call counts.
  task automatic check_cycle;
    logic ready;
    logic take;
    logic post;
    if (rst_n !== 1'b1) begin
      check_reset_values("in reset:");
      next_full = 1'b0;
      return;
    end
    ready = !model_full || wr_gnt;
    take  = en_byte_valid && ready;
    post  = model_full && wr_gnt;
    expect_bit("st_byte_ready", st_byte_ready, ready);
    expect_bit("st_take", st_take, take);
    expect_bit("wr_req", wr_req, model_full);
    if (model_full) begin
      expect_bus("wr_addr", 32'(wr_addr), 32'(model_addr));
      expect_bus("wr_data", 32'(wr_data), 32'(model_data));
      expect_bit("wr_illegal", wr_illegal, model_illegal);
      expect_bit("wr_last", wr_last, model_last);
    end
    expect_bit("st_done", st_done, post);
    expect_bit("st_done_last", st_done_last, post && model_last);
    expect_bit("st_done_illegal", st_done_illegal, post && model_illegal);
    next_full    = model_full;
    next_addr    = model_addr;
    next_data    = model_data;
    next_illegal = model_illegal;
    next_last    = model_last;
    if (take) begin
      next_full    = 1'b1;
      next_addr    = jc_wr_addr;
      next_data    = en_byte;
      next_illegal = en_illegal;
      next_last    = jc_wr_last;
    end else if (post) begin
      next_full = 1'b0;
    end
  endtask

  // Cover tally for the clock whose inputs are applied; called once per clock, out of reset.
  task automatic tally_cycle;
    logic ready;
    logic take;
    logic post;
    ready = !model_full || wr_gnt;
    take  = en_byte_valid && ready;
    post  = model_full && wr_gnt;
    if (take) cover_takes = cover_takes + 1;
    if (post) cover_posts = cover_posts + 1;
    if (take && post) begin
      cover_refills = cover_refills + 1;
      refill_run    = refill_run + 1;
      if (refill_run == 4) cover_refill_runs = cover_refill_runs + 1;
    end else begin
      refill_run = 0;
    end
    if (model_full && !wr_gnt && model_last) cover_held_last = cover_held_last + 1;
    if (model_full && !wr_gnt && model_illegal) cover_held_illegal = cover_held_illegal + 1;
    if (post && model_last) cover_posted_last = cover_posted_last + 1;
    if (post && model_illegal) cover_posted_illegal = cover_posted_illegal + 1;
    if (!model_full && wr_gnt) cover_grant_empty = cover_grant_empty + 1;
    if (model_full && !wr_gnt && en_byte_valid) cover_blocked = cover_blocked + 1;
    if (model_full && !wr_gnt) hold_cycles = hold_cycles + 1;
    else hold_cycles = 0;
    if (hold_cycles == LONG_HOLD) cover_long_hold = cover_long_hold + 1;
  endtask

  task automatic commit_model;
    model_full    = next_full;
    model_addr    = next_addr;
    model_data    = next_data;
    model_illegal = next_illegal;
    model_last    = next_last;
  endtask

  // Asynchronous reset between edges: the outputs drop at once, before any clock edge.
  task automatic assert_reset_now;
    #(2);
    rst_n = 1'b0;
    #(1);
    check_reset_values("at reset assertion:");
    model_full  = 1'b0;
    next_full   = 1'b0;
    hold_cycles = 0;
    refill_run  = 0;
  endtask

  // Ends the clock: past the rising edge to the next falling edge, where the model advances.
  task automatic end_cycle;
    @(negedge clk);
    edge_index = edge_index + 1;
    commit_model();
  endtask

  // One clock with the given inputs, checked; the inputs are applied at the falling edge.
  task automatic drive_cycle(input logic valid, input logic [FC_BYTE_W-1:0] data,
                             input logic illegal, input logic [ADDR_W-1:0] addr, input logic last,
                             input logic grant);
    en_byte_valid = valid;
    en_byte       = data;
    en_illegal    = illegal;
    jc_wr_addr    = addr;
    jc_wr_last    = last;
    wr_gnt        = grant;
    #1;
    check_cycle();
    if (rst_n === 1'b1) tally_cycle();
    end_cycle();
  endtask

  // Stimulus profile of one phase: back to back, random, long grant hold-offs, sparse bytes.
  task automatic choose_phase;
    case (rand_below(
        5
    ))
      0: begin
        valid_percent = 100;
        grant_percent = 100;
        long_permille = 0;
      end
      1: begin
        valid_percent = 50;
        grant_percent = 50;
        long_permille = 5;
      end
      2: begin
        valid_percent = 80;
        grant_percent = 20;
        long_permille = 30;
      end
      3: begin
        valid_percent = 20;
        grant_percent = 80;
        long_permille = 10;
      end
      default: begin
        valid_percent = 90;
        grant_percent = 70;
        long_permille = 2;
      end
    endcase
    engine_like = (rand_below(2) == 1);
    valid_left  = 0;
    grant_left  = 0;
  endtask

  // Directed opening: reset values, one write with a grant delay as in the specification's
  // "Timing" diagram, last and illegal held ungranted, a back-to-back run, grant without request.
  task automatic run_directed;
    check_reset_values("after the first edge in reset:");
    rst_n = 1'b1;
    drive_cycle(1'b0, 8'h00, 1'b0, 10'h000, 1'b0, 1'b0);
    // A byte with last and illegal set, then a hold-off of five clocks before its grant.
    drive_cycle(1'b1, 8'hA5, 1'b1, 10'h2C3, 1'b1, 1'b0);
    repeat (5) drive_cycle(1'b1, 8'h3C, 1'b0, 10'h011, 1'b0, 1'b0);
    drive_cycle(1'b1, 8'h3C, 1'b0, 10'h011, 1'b0, 1'b1);
    drive_cycle(1'b0, 8'h00, 1'b0, 10'h000, 1'b0, 1'b1);
    drive_cycle(1'b0, 8'h00, 1'b0, 10'h000, 1'b0, 1'b1);
    // Back to back with the grant every clock: one byte posted per clock, wr_req stays high.
    for (int i = 0; i < 16; i++) drive_cycle(1'b1, 8'(i * 17), i[0], 10'(i + 100), i[1], 1'b1);
    drive_cycle(1'b0, 8'h00, 1'b0, 10'h000, 1'b0, 1'b1);
    drive_cycle(1'b0, 8'h00, 1'b0, 10'h000, 1'b0, 1'b0);
    // Reset while a byte with last and illegal set is held: wr_req drops, the byte is never posted.
    drive_cycle(1'b1, 8'hFF, 1'b1, 10'h3FF, 1'b1, 1'b0);
    en_byte_valid = 1'b0;
    wr_gnt        = 1'b0;
    #1;
    check_cycle();
    assert_reset_now();
    cover_reset_held = cover_reset_held + 1;
    end_cycle();
    en_byte_valid = 1'b1;
    wr_gnt        = 1'b1;
    #1;
    check_cycle();
    end_cycle();
    rst_n = 1'b1;
    drive_cycle(1'b0, 8'h00, 1'b0, 10'h000, 1'b0, 1'b1);
    drive_cycle(1'b0, 8'h00, 1'b0, 10'h000, 1'b0, 1'b1);
  endtask

  task automatic run_random;
    int                   phase_left;
    logic [FC_BYTE_W-1:0] offer_data;
    logic                 offer_illegal;
    logic [   ADDR_W-1:0] offer_addr;
    logic                 offer_last;
    logic                 offer_valid;
    int                   reset_cycles;
    phase_left    = 0;
    offer_valid   = 1'b0;
    offer_data    = '0;
    offer_illegal = 1'b0;
    offer_addr    = '0;
    offer_last    = 1'b0;
    reset_cycles  = 0;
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
      next_stretch(valid_left, valid_level, valid_percent);
      next_stretch(grant_left, grant_level, grant_percent);
      // Engine-like offers hold valid and payload until taken; otherwise they change freely,
      // which checks that the register loads the values of the take edge.
      if (!(engine_like && offer_valid)) begin
        offer_valid   = valid_level;
        offer_data    = 8'(rand32());
        offer_illegal = (rand_below(4) == 0);
        offer_last    = (rand_below(4) == 0);
      end
      offer_addr    = engine_like && offer_valid ? offer_addr : ADDR_W'(rand32());
      en_byte_valid = offer_valid;
      en_byte       = offer_data;
      en_illegal    = offer_illegal;
      jc_wr_addr    = offer_addr;
      jc_wr_last    = offer_last;
      wr_gnt        = grant_level;
      #1;
      check_cycle();
      if (rst_n === 1'b1) begin
        tally_cycle();
        if (st_take === 1'b1) offer_valid = 1'b0;
        // Now and then an asynchronous reset: mostly while a byte is held, sometimes a pulse
        // that falls and rises between two edges, so that no edge ever samples it.
        if (rand_below(400) == 0 || (model_full && !wr_gnt && rand_below(150) == 0)) begin
          if (model_full && !wr_gnt) cover_reset_held = cover_reset_held + 1;
          assert_reset_now();
          offer_valid = 1'b0;
          if (rand_below(3) == 0) begin
            #(1);
            rst_n             = 1'b1;
            cover_short_pulse = cover_short_pulse + 1;
            #(1);
            // Out of reset again before this edge: the edge acts on the emptied register.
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
    clk                  = 1'b0;
    rst_n                = 1'b0;
    en_byte_valid        = 1'b0;
    en_byte              = '0;
    en_illegal           = 1'b0;
    jc_wr_addr           = '0;
    jc_wr_last           = 1'b0;
    wr_gnt               = 1'b0;
    errors               = 0;
    checks               = 0;
    edge_index           = 0;
    watchdog_limit       = RANDOM_CYCLES + 2000;
    model_full           = 1'b0;
    model_addr           = '0;
    model_data           = '0;
    model_illegal        = 1'b0;
    model_last           = 1'b0;
    next_full            = 1'b0;
    next_addr            = '0;
    next_data            = '0;
    next_illegal         = 1'b0;
    next_last            = 1'b0;
    hold_cycles          = 0;
    valid_left           = 0;
    valid_level          = 1'b0;
    grant_left           = 0;
    grant_level          = 1'b0;
    valid_percent        = 50;
    grant_percent        = 50;
    long_permille        = 0;
    engine_like          = 1'b1;
    cover_takes          = 0;
    cover_posts          = 0;
    cover_refills        = 0;
    cover_refill_runs    = 0;
    refill_run           = 0;
    cover_held_last      = 0;
    cover_held_illegal   = 0;
    cover_posted_last    = 0;
    cover_posted_illegal = 0;
    cover_grant_empty    = 0;
    cover_blocked        = 0;
    cover_long_hold      = 0;
    cover_reset_held     = 0;
    cover_short_pulse    = 0;
    start_test("store_cycles", DEFAULT_SEED, 32'h5EED_0A57);
    @(negedge clk);
    if (test_name == "store_cycles") begin
      run_directed();
      run_random();
      check_cover("take", cover_takes);
      check_cover("post", cover_posts);
      check_cover("refill_same_edge", cover_refills);
      check_cover("refill_runs_of_4", cover_refill_runs);
      check_cover("held_last_ungranted", cover_held_last);
      check_cover("held_illegal_ungranted", cover_held_illegal);
      check_cover("posted_last", cover_posted_last);
      check_cover("posted_illegal", cover_posted_illegal);
      check_cover("grant_while_empty", cover_grant_empty);
      check_cover("byte_blocked_by_full", cover_blocked);
      check_cover("hold_100_clocks", cover_long_hold);
      check_cover("reset_while_held", cover_reset_held);
      check_cover("reset_pulse_between_edges", cover_short_pulse);
    end else begin
      fail_unknown_test();
    end
    finish_test();
  end

endmodule
