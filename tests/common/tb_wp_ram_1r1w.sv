// tb_wp_ram_1r1w.sv: unit test of wp_ram_1r1w (test wp_ram_rw), written from the specification's
// "wp_ram_1r1w": random writes and reads against an array model, read-first on a same-address
// read and write, rd_data held without rd_en; a default instance and one of DEPTH 21.
// Inputs change on the falling edge from a seeded xorshift generator, the same in both simulators.
module tb_wp_ram_1r1w;
  localparam integer RAMS = 2;
  // Instance 0 takes every default (ADDR_W 4, DATA_W 16, DEPTH 16); instance 1 has a depth that
  // is not a power of two.
  localparam integer DEFAULT_ADDR_W = 4;
  localparam integer DEFAULT_DATA_W = 16;
  localparam integer DEFAULT_DEPTH = 16;
  localparam integer ODD_ADDR_W = 5;
  localparam integer ODD_DATA_W = 9;
  localparam integer ODD_DEPTH = 21;
  localparam integer MAX_A = 5;
  localparam integer MAX_D = 16;
  localparam integer MAX_DEPTH = 32;
  localparam integer DEFAULT_SEED = 11;
  localparam integer ROUNDS = 4;
  localparam integer PHASES_PER_ROUND = 6;
  localparam integer PHASE_CYCLES = 400;

  logic                      clk;
  logic [          RAMS-1:0] wr_en;
  logic [         MAX_A-1:0] wr_addr         [RAMS];
  logic [         MAX_D-1:0] wr_data         [RAMS];
  logic [          RAMS-1:0] rd_en;
  logic [         MAX_A-1:0] rd_addr         [RAMS];
  wire  [DEFAULT_DATA_W-1:0] default_rd_data;
  wire  [    ODD_DATA_W-1:0] odd_rd_data;

  wp_ram_1r1w u_default_ram (
      .clk    (clk),
      .wr_en  (wr_en[0]),
      .wr_addr(wr_addr[0][DEFAULT_ADDR_W-1:0]),
      .wr_data(wr_data[0][DEFAULT_DATA_W-1:0]),
      .rd_en  (rd_en[0]),
      .rd_addr(rd_addr[0][DEFAULT_ADDR_W-1:0]),
      .rd_data(default_rd_data)
  );

  wp_ram_1r1w #(
      .ADDR_W(ODD_ADDR_W),
      .DATA_W(ODD_DATA_W),
      .DEPTH (ODD_DEPTH)
  ) u_odd_ram (
      .clk    (clk),
      .wr_en  (wr_en[1]),
      .wr_addr(wr_addr[1][ODD_ADDR_W-1:0]),
      .wr_data(wr_data[1][ODD_DATA_W-1:0]),
      .rd_en  (rd_en[1]),
      .rd_addr(rd_addr[1][ODD_ADDR_W-1:0]),
      .rd_data(odd_rd_data)
  );

  // Array model: contents and which words have been written (only those may be read back), and
  // the word rd_data must hold since the last read edge.
  logic [MAX_D-1:0] model_mem             [RAMS] [MAX_DEPTH];
  logic             model_written         [RAMS] [MAX_DEPTH];
  logic [MAX_D-1:0] model_rd_data         [RAMS];
  logic             model_rd_known        [RAMS];
  logic [MAX_A-1:0] last_rd_addr          [RAMS];

  // Phase profile, in percent per clock.
  int               write_percent;
  int               read_percent;
  int               collide_percent;

  // Outputs before an input change between edges.
  logic [MAX_D-1:0] data_before           [RAMS];

  // Cover tally, per RAM: each must occur, or the test fails.
  int               cover_reads           [RAMS];
  int               cover_writes          [RAMS];
  int               cover_read_first      [RAMS];
  int               cover_held_overwritten[RAMS];
  int               cover_top_address     [RAMS];
  int               cover_wiggles;

  // Clock, watchdog, generator, checks and RESULT line, shared with the other wrapper tests.
  `include "wp_unit_tb.svh"

  function automatic int depth_of(input int idx);
    return (idx == 0) ? DEFAULT_DEPTH : ODD_DEPTH;
  endfunction

  function automatic int data_w_of(input int idx);
    return (idx == 0) ? DEFAULT_DATA_W : ODD_DATA_W;
  endfunction

  function automatic logic [MAX_D-1:0] data_mask(input int idx);
    return MAX_D'((33'd1 << data_w_of(idx)) - 33'd1);
  endfunction

  function automatic logic [MAX_D-1:0] rd_data_of(input int idx);
    return (idx == 0) ? MAX_D'(default_rd_data) : MAX_D'(odd_rd_data);
  endfunction

  // The message names the RAM by its depth and is built only on a mismatch.
  task automatic expect_rd_data(input int idx, input string what, input logic [MAX_D-1:0] expected);
    logic [MAX_D-1:0] got;
    int               depth;
    got    = rd_data_of(idx);
    depth  = depth_of(idx);
    checks = checks + 1;
    if (got !== expected) begin
      report_error($sformatf(
                   "DEPTH %0d rd_data %s: expected %0h, got %0h", depth, what, expected, got));
    end
  endtask

  // rd_data now against the model; then the model's state after the coming rising edge. The read
  // takes the word before this edge's write: read-first.
  task automatic run_edge(input int idx);
    logic [MAX_D-1:0] old_word;
    logic [MAX_D-1:0] new_word;
    if (model_rd_known[idx]) expect_rd_data(idx, "", model_rd_data[idx]);
    old_word = model_mem[idx][rd_addr[idx]];
    new_word = wr_data[idx] & data_mask(idx);
    if (rd_en[idx]) begin
      cover_reads[idx] = cover_reads[idx] + 1;
      if (wr_en[idx] && wr_addr[idx] == rd_addr[idx] && model_written[idx][rd_addr[idx]])
        cover_read_first[idx] = cover_read_first[idx] + 1;
      if (rd_addr[idx] == MAX_A'(depth_of(idx) - 1) && model_written[idx][rd_addr[idx]])
        cover_top_address[idx] = cover_top_address[idx] + 1;
    end else if (wr_en[idx] && wr_addr[idx] == last_rd_addr[idx] && model_rd_known[idx] &&
                 new_word != model_rd_data[idx]) begin
      cover_held_overwritten[idx] = cover_held_overwritten[idx] + 1;
    end
    if (wr_en[idx]) begin
      cover_writes[idx]                = cover_writes[idx] + 1;
      model_mem[idx][wr_addr[idx]]     = new_word;
      model_written[idx][wr_addr[idx]] = 1'b1;
    end
    if (rd_en[idx]) begin
      model_rd_known[idx] = model_written[idx][rd_addr[idx]];
      model_rd_data[idx]  = old_word;
      last_rd_addr[idx]   = rd_addr[idx];
    end
  endtask

  // A synchronous read port: changing every input between edges must not move rd_data.
  task automatic wiggle_inputs;
    logic [ RAMS-1:0] wr_en_keep;
    logic [ RAMS-1:0] rd_en_keep;
    logic [MAX_A-1:0] wr_addr_keep[RAMS];
    logic [MAX_A-1:0] rd_addr_keep[RAMS];
    logic [MAX_D-1:0] wr_data_keep[RAMS];
    wr_en_keep = wr_en;
    rd_en_keep = rd_en;
    for (int idx = 0; idx < RAMS; idx++) begin
      wr_addr_keep[idx] = wr_addr[idx];
      rd_addr_keep[idx] = rd_addr[idx];
      wr_data_keep[idx] = wr_data[idx];
      data_before[idx]  = rd_data_of(idx);
      rd_addr[idx]      = MAX_A'(rand_below(depth_of(idx)));
      wr_addr[idx]      = MAX_A'(rand_below(depth_of(idx)));
      wr_data[idx]      = MAX_D'(rand32());
    end
    wr_en = ~wr_en;
    rd_en = ~rd_en;
    #(1);
    for (int idx = 0; idx < RAMS; idx++) begin
      expect_rd_data(idx, "after input change between edges", data_before[idx]);
    end
    wr_en = wr_en_keep;
    rd_en = rd_en_keep;
    for (int idx = 0; idx < RAMS; idx++) begin
      wr_addr[idx] = wr_addr_keep[idx];
      rd_addr[idx] = rd_addr_keep[idx];
      wr_data[idx] = wr_data_keep[idx];
    end
    cover_wiggles = cover_wiggles + 1;
  endtask

  // One clock with the inputs now applied: checked, then past the rising edge to the next falling
  // edge.
  task automatic run_cycle(input logic wiggle);
    #(1);
    if (wiggle) wiggle_inputs();
    for (int idx = 0; idx < RAMS; idx++) run_edge(idx);
    @(negedge clk);
    edge_index = edge_index + 1;
  endtask

  task automatic set_port(input int idx, input logic write, input int write_addr,
                          input logic [MAX_D-1:0] data, input logic read, input int read_addr);
    wr_en[idx]   = write;
    wr_addr[idx] = MAX_A'(write_addr);
    wr_data[idx] = data;
    rd_en[idx]   = read;
    rd_addr[idx] = MAX_A'(read_addr);
  endtask

  // Directed opening: every address written with its own word, then each read back (a short or
  // aliased array shows here); read-first; rd_data held while its address is rewritten.
  task automatic run_directed;
    for (int addr = 0; addr < MAX_DEPTH; addr++) begin
      for (int idx = 0; idx < RAMS; idx++) begin
        set_port(idx, addr < depth_of(idx), addr, MAX_D'(16'hA500 ^ (addr * 16'h0123)), 1'b0, 0);
      end
      run_cycle(1'b0);
    end
    for (int addr = 0; addr <= MAX_DEPTH; addr++) begin
      for (int idx = 0; idx < RAMS; idx++) set_port(idx, 1'b0, 0, '0, addr < depth_of(idx), addr);
      run_cycle(1'b0);
    end
    for (int idx = 0; idx < RAMS; idx++) begin
      // Write x at the top address, then read it while writing y there: the read gives x.
      set_port(idx, 1'b1, depth_of(idx) - 1, MAX_D'(16'h1357), 1'b0, 0);
      run_cycle(1'b0);
      set_port(idx, 1'b1, depth_of(idx) - 1, MAX_D'(16'h2468), 1'b1, depth_of(idx) - 1);
      run_cycle(1'b0);
      #(1);
      expect_rd_data(idx, "read-first on a same-address write", MAX_D'(16'h1357) & data_mask(idx));
      set_port(idx, 1'b0, 0, '0, 1'b1, depth_of(idx) - 1);
      run_cycle(1'b0);
      #(1);
      expect_rd_data(idx, "read after the same-address write", MAX_D'(16'h2468) & data_mask(idx));
      // rd_en low: the address just read is rewritten and rd_addr moves; rd_data holds.
      for (int step = 0; step < 8; step++) begin
        set_port(idx, 1'b1, depth_of(idx) - 1, MAX_D'(rand32()), 1'b0, step);
        run_cycle(1'b0);
        #(1);
        expect_rd_data(idx, "held without rd_en", MAX_D'(16'h2468) & data_mask(idx));
      end
      set_port(idx, 1'b0, 0, '0, 1'b0, 0);
    end
  endtask

  task automatic choose_phase;
    int profile;
    profile = rand_below(5);
    case (profile)
      0: begin
        write_percent   = 50;
        read_percent    = 50;
        collide_percent = 25;
      end
      1: begin
        write_percent   = 90;
        read_percent    = 10;
        collide_percent = 10;
      end
      2: begin
        write_percent   = 10;
        read_percent    = 90;
        collide_percent = 50;
      end
      3: begin
        write_percent   = 100;
        read_percent    = 100;
        collide_percent = 50;
      end
      default: begin
        write_percent   = 70;
        read_percent    = 30;
        collide_percent = 0;
      end
    endcase
  endtask

  // Random phases on several sub-seeds; collisions put the read on the write's address.
  task automatic run_random;
    int               write_addr;
    int               read_addr;
    logic             write;
    logic             read;
    logic [MAX_D-1:0] data;
    for (int round = 0; round < ROUNDS; round++) begin
      reseed(32'h0A11_1A3D, round + 1);
      for (int phase = 0; phase < PHASES_PER_ROUND; phase++) begin
        choose_phase();
        for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
          for (int idx = 0; idx < RAMS; idx++) begin
            // One draw per statement, so that both simulators draw in the same order.
            write_addr = rand_below(depth_of(idx));
            write      = rand_below(100) < write_percent;
            data       = MAX_D'(rand32());
            read       = rand_below(100) < read_percent;
            read_addr  = rand_below(depth_of(idx));
            if (rand_below(100) < collide_percent) read_addr = write_addr;
            set_port(idx, write, write_addr, data, read, read_addr);
          end
          run_cycle(rand_below(8) == 0);
        end
      end
    end
  endtask

  initial begin
    clk            = 1'b0;
    wr_en          = '0;
    rd_en          = '0;
    errors         = 0;
    checks         = 0;
    edge_index     = 0;
    watchdog_limit = 2 * MAX_DEPTH + RAMS * 12 + ROUNDS * PHASES_PER_ROUND * PHASE_CYCLES + 200;
    long_permille  = 0;
    cover_wiggles  = 0;
    for (int idx = 0; idx < RAMS; idx++) begin
      wr_addr[idx]                = '0;
      wr_data[idx]                = '0;
      rd_addr[idx]                = '0;
      model_rd_data[idx]          = '0;
      model_rd_known[idx]         = 1'b0;
      last_rd_addr[idx]           = '0;
      data_before[idx]            = '0;
      cover_reads[idx]            = 0;
      cover_writes[idx]           = 0;
      cover_read_first[idx]       = 0;
      cover_held_overwritten[idx] = 0;
      cover_top_address[idx]      = 0;
      for (int addr = 0; addr < MAX_DEPTH; addr++) begin
        model_mem[idx][addr]     = '0;
        model_written[idx][addr] = 1'b0;
      end
    end
    start_test("wp_ram_rw", DEFAULT_SEED, 32'h5EED_0A4D);
    @(negedge clk);
    if (test_name == "wp_ram_rw") begin
      run_directed();
      run_random();
      for (int idx = 0; idx < RAMS; idx++) begin
        check_cover($sformatf("DEPTH %0d reads", depth_of(idx)), cover_reads[idx]);
        check_cover($sformatf("DEPTH %0d writes", depth_of(idx)), cover_writes[idx]);
        check_cover($sformatf("DEPTH %0d read_first_same_address", depth_of(idx)),
                    cover_read_first[idx]);
        check_cover($sformatf("DEPTH %0d held_word_rewritten_without_rd_en", depth_of(idx)),
                    cover_held_overwritten[idx]);
        check_cover($sformatf("DEPTH %0d top_address_read", depth_of(idx)), cover_top_address[idx]);
      end
      check_cover("inputs_changed_between_edges", cover_wiggles);
    end else begin
      fail_unknown_test();
    end
    finish_test();
  end

endmodule
