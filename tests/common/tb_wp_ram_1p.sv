// tb_wp_ram_1p.sv: unit test of wp_ram_1p (test wp_ram_1p_rw), written from the specification's
// "wp_ram_1p": one access per clock, read data the clock after a read and held through writes
// and idle clocks, write then read, back-to-back accesses, every address, against an array
// model; ADDR_W 3 and 10.
// Inputs change on the falling edge from a seeded xorshift generator, the same in both simulators.
module tb_wp_ram_1p;
  localparam integer RAMS = 2;
  localparam integer SMALL_ADDR_W = 3;
  localparam integer LARGE_ADDR_W = 10;
  localparam integer DATA_W = 16;
  localparam integer MAX_A = 10;
  localparam integer MAX_DEPTH = 1024;
  localparam integer DEFAULT_SEED = 12;
  localparam integer ROUNDS = 3;
  localparam integer PHASES_PER_ROUND = 6;
  localparam integer PHASE_CYCLES = 300;

  logic              clk;
  logic [  RAMS-1:0] acc_en;
  logic [  RAMS-1:0] acc_wr;
  logic [ MAX_A-1:0] acc_addr      [RAMS];
  logic [DATA_W-1:0] acc_wr_data   [RAMS];
  wire  [DATA_W-1:0] small_rd_data;
  wire  [DATA_W-1:0] large_rd_data;

  wp_ram_1p #(
      .ADDR_W(SMALL_ADDR_W),
      .DATA_W(DATA_W)
  ) u_small_ram (
      .clk    (clk),
      .en     (acc_en[0]),
      .wr     (acc_wr[0]),
      .addr   (acc_addr[0][SMALL_ADDR_W-1:0]),
      .wr_data(acc_wr_data[0]),
      .rd_data(small_rd_data)
  );

  wp_ram_1p #(
      .ADDR_W(LARGE_ADDR_W),
      .DATA_W(DATA_W)
  ) u_large_ram (
      .clk    (clk),
      .en     (acc_en[1]),
      .wr     (acc_wr[1]),
      .addr   (acc_addr[1][LARGE_ADDR_W-1:0]),
      .wr_data(acc_wr_data[1]),
      .rd_data(large_rd_data)
  );

  // Array model: contents, which words have been written (only those may be read back: the
  // contents start from whatever the simulator gives, random in the xinit build), and the word
  // rd_data must show after the last read.
  logic [DATA_W-1:0] model_mem            [RAMS] [MAX_DEPTH];
  logic              model_written        [RAMS] [MAX_DEPTH];
  logic [DATA_W-1:0] model_rd_data        [RAMS];
  logic              model_rd_known       [RAMS];

  // Phase profile, in percent per clock.
  int                access_percent;
  int                write_percent;
  int                same_percent;
  logic [ MAX_A-1:0] last_addr            [RAMS];

  // Cover tally, per RAM: each must occur, or the test fails.
  int                cover_reads          [RAMS];
  int                cover_writes         [RAMS];
  int                cover_write_then_read[RAMS];
  int                cover_read_run       [RAMS];
  int                cover_top_address    [RAMS];
  int                cover_held           [RAMS];
  int                cover_held_write     [RAMS];
  logic              last_was_write       [RAMS];
  logic              last_was_read        [RAMS];
  int                read_run             [RAMS];

  // Clock, watchdog, generator, checks and RESULT line, shared with the other wrapper tests.
  `include "wp_unit_tb.svh"

  function automatic int depth_of(input int idx);
    return (idx == 0) ? (1 << SMALL_ADDR_W) : (1 << LARGE_ADDR_W);
  endfunction

  function automatic logic [DATA_W-1:0] rd_data_of(input int idx);
    return (idx == 0) ? small_rd_data : large_rd_data;
  endfunction

  task automatic expect_rd_data(input int idx, input string what,
                                input logic [DATA_W-1:0] expected);
    logic [DATA_W-1:0] got;
    got    = rd_data_of(idx);
    checks = checks + 1;
    if (got !== expected) begin
      report_error($sformatf(
                   "ADDR_W %0d rd_data %s: expected %0h, got %0h",
                   (idx == 0) ? SMALL_ADDR_W : LARGE_ADDR_W,
                   what,
                   expected,
                   got
                   ));
    end
  endtask

  // rd_data now against the model (the read of the last access edge); then the model's state
  // after the coming rising edge.
  task automatic run_edge(input int idx);
    if (model_rd_known[idx]) expect_rd_data(idx, "", model_rd_data[idx]);
    if (acc_en[idx] && acc_wr[idx]) begin
      cover_writes[idx]                 = cover_writes[idx] + 1;
      model_mem[idx][acc_addr[idx]]     = acc_wr_data[idx];
      model_written[idx][acc_addr[idx]] = 1'b1;
      last_was_write[idx]               = 1'b1;
      last_was_read[idx]                = 1'b0;
      read_run[idx]                     = 0;
      // A write leaves rd_data unchanged.
      if (model_rd_known[idx]) cover_held_write[idx] = cover_held_write[idx] + 1;
    end else if (acc_en[idx]) begin
      cover_reads[idx] = cover_reads[idx] + 1;
      if (last_was_write[idx] && acc_addr[idx] == last_addr[idx] &&
          model_written[idx][acc_addr[idx]])
        cover_write_then_read[idx] = cover_write_then_read[idx] + 1;
      read_run[idx] = last_was_read[idx] ? read_run[idx] + 1 : 1;
      if (read_run[idx] >= 4) cover_read_run[idx] = cover_read_run[idx] + 1;
      if (acc_addr[idx] == MAX_A'(depth_of(idx) - 1) && model_written[idx][acc_addr[idx]])
        cover_top_address[idx] = cover_top_address[idx] + 1;
      model_rd_known[idx] = model_written[idx][acc_addr[idx]];
      model_rd_data[idx]  = model_mem[idx][acc_addr[idx]];
      last_was_write[idx] = 1'b0;
      last_was_read[idx]  = 1'b1;
    end else begin
      if (model_rd_known[idx]) cover_held[idx] = cover_held[idx] + 1;
      last_was_write[idx] = 1'b0;
      last_was_read[idx]  = 1'b0;
      read_run[idx]       = 0;
    end
    last_addr[idx] = acc_addr[idx];
  endtask

  // One clock with the inputs now applied: checked, then past the rising edge to the next
  // falling edge.
  task automatic run_cycle;
    #(1);
    for (int idx = 0; idx < RAMS; idx++) run_edge(idx);
    @(negedge clk);
    edge_index = edge_index + 1;
  endtask

  task automatic set_port(input int idx, input logic enable, input logic write, input int addr,
                          input logic [DATA_W-1:0] data);
    acc_en[idx]      = enable;
    acc_wr[idx]      = write;
    acc_addr[idx]    = MAX_A'(addr);
    acc_wr_data[idx] = data;
  endtask

  function automatic logic [DATA_W-1:0] pattern_of(input int idx, input int addr, input int pass);
    return DATA_W'((32'h0000_A5C3 ^ (addr * 32'h0123) ^ (pass * 32'h3C5A)) + idx);
  endfunction

  // Every address written with its own word, then read back (a short or aliased array shows
  // here), in both directions; then each address written and read at the next clock; then a
  // read the clock after the access checked cycle by cycle on back-to-back reads.
  task automatic run_directed;
    for (int pass = 0; pass < 2; pass++) begin
      for (int step = 0; step < MAX_DEPTH; step++) begin
        for (int idx = 0; idx < RAMS; idx++) begin
          if (step < depth_of(idx)) set_port(idx, 1'b1, 1'b1, step, pattern_of(idx, step, pass));
          else set_port(idx, 1'b0, 1'b0, 0, '0);
        end
        run_cycle();
      end
      for (int step = 0; step <= MAX_DEPTH; step++) begin
        for (int idx = 0; idx < RAMS; idx++) begin
          // Pass 0 reads upwards, pass 1 downwards.
          if (step < depth_of(idx))
            set_port(idx, 1'b1, 1'b0, (pass == 0) ? step : depth_of(idx) - 1 - step, '0);
          else set_port(idx, 1'b0, 1'b0, 0, '0);
        end
        run_cycle();
      end
    end
    // Write then read the same address, every address of the small RAM and a spread of the
    // large one; the read's data in the clock after the read, not before.
    for (int step = 0; step < 64; step++) begin
      for (int idx = 0; idx < RAMS; idx++) begin
        set_port(idx, 1'b1, 1'b1, (step * 17) % depth_of(idx), DATA_W'(rand32()));
      end
      run_cycle();
      for (int idx = 0; idx < RAMS; idx++) begin
        set_port(idx, 1'b1, 1'b0, (step * 17) % depth_of(idx), '0);
      end
      run_cycle();
    end
    for (int idx = 0; idx < RAMS; idx++) set_port(idx, 1'b0, 1'b0, 0, '0);
    // Held: no access for a while, rd_data keeps the last read word.
    for (int step = 0; step < 8; step++) run_cycle();
  endtask

  task automatic choose_phase;
    int profile;
    profile = rand_below(5);
    case (profile)
      0: begin
        access_percent = 100;
        write_percent  = 50;
        same_percent   = 30;
      end
      1: begin
        access_percent = 100;
        write_percent  = 10;
        same_percent   = 10;
      end
      2: begin
        access_percent = 60;
        write_percent  = 50;
        same_percent   = 50;
      end
      3: begin
        access_percent = 100;
        write_percent  = 90;
        same_percent   = 20;
      end
      default: begin
        access_percent = 30;
        write_percent  = 30;
        same_percent   = 0;
      end
    endcase
  endtask

  // Random phases on several sub-seeds; "same" puts the access on the last one's address.
  task automatic run_random;
    int                addr;
    logic              enable;
    logic              write;
    logic [DATA_W-1:0] data;
    for (int round = 0; round < ROUNDS; round++) begin
      reseed(32'h1A11_0B3D, round + 1);
      for (int phase = 0; phase < PHASES_PER_ROUND; phase++) begin
        choose_phase();
        for (int cycle = 0; cycle < PHASE_CYCLES; cycle++) begin
          for (int idx = 0; idx < RAMS; idx++) begin
            // One draw per statement, so that both simulators draw in the same order.
            addr   = rand_below(depth_of(idx));
            enable = rand_below(100) < access_percent;
            write  = rand_below(100) < write_percent;
            data   = DATA_W'(rand32());
            if (rand_below(100) < same_percent) addr = int'(last_addr[idx]);
            set_port(idx, enable, write, addr, data);
          end
          run_cycle();
        end
      end
    end
  endtask

  initial begin
    clk            = 1'b0;
    acc_en         = '0;
    acc_wr         = '0;
    errors         = 0;
    checks         = 0;
    edge_index     = 0;
    watchdog_limit = 4 * MAX_DEPTH + 300 + ROUNDS * PHASES_PER_ROUND * PHASE_CYCLES + 200;
    long_permille  = 0;
    for (int idx = 0; idx < RAMS; idx++) begin
      acc_addr[idx]              = '0;
      acc_wr_data[idx]           = '0;
      model_rd_data[idx]         = '0;
      model_rd_known[idx]        = 1'b0;
      last_addr[idx]             = '0;
      cover_reads[idx]           = 0;
      cover_writes[idx]          = 0;
      cover_write_then_read[idx] = 0;
      cover_read_run[idx]        = 0;
      cover_top_address[idx]     = 0;
      cover_held[idx]            = 0;
      cover_held_write[idx]      = 0;
      last_was_write[idx]        = 1'b0;
      last_was_read[idx]         = 1'b0;
      read_run[idx]              = 0;
      for (int addr = 0; addr < MAX_DEPTH; addr++) begin
        model_mem[idx][addr]     = '0;
        model_written[idx][addr] = 1'b0;
      end
    end
    start_test("wp_ram_1p_rw", DEFAULT_SEED, 32'h5EED_01E1);
    @(negedge clk);
    if (test_name == "wp_ram_1p_rw") begin
      run_directed();
      run_random();
      for (int idx = 0; idx < RAMS; idx++) begin
        check_cover($sformatf("RAM %0d reads", idx), cover_reads[idx]);
        check_cover($sformatf("RAM %0d writes", idx), cover_writes[idx]);
        check_cover($sformatf("RAM %0d write_then_read_same_address", idx),
                    cover_write_then_read[idx]);
        check_cover($sformatf("RAM %0d back_to_back_reads", idx), cover_read_run[idx]);
        check_cover($sformatf("RAM %0d top_address_read", idx), cover_top_address[idx]);
        check_cover($sformatf("RAM %0d held_without_access", idx), cover_held[idx]);
        check_cover($sformatf("RAM %0d held_through_write", idx), cover_held_write[idx]);
      end
    end else begin
      fail_unknown_test();
    end
    finish_test();
  end

endmodule
