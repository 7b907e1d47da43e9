// tb_fs_correlator.sv: fs_correlator alone. +test=fs_correlator_counts, +seed=<n>. Random bits,
// every sync length, error counts against the pattern and its complement and the word tap
// against a model, results in the clock after E+4 (three edges after the bi_valid clock), and
// flush: bits of the bi_valid clocks ending at a flush edge or the three before are never
// tested but stay in the shift register ("Frame structure and bit numbering", "Restart").

// verilator coverage_off
module tb_fs_correlator;
  // Expected values are computed in integers from ports of every width, and the bit timing's
  // delays may come out zero; both are intended.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off ZERODLY */

  localparam integer CLK_UNITS = 20;
  localparam integer RING = 64;
  localparam integer CYCLE_LIMIT = 400000;

  reg         clk;
  reg         rst_n;
  reg         bi_valid;
  reg         bi_bit;
  reg         fm_cfg_load;
  reg  [31:0] cfg_sync_pattern;
  reg  [ 1:0] fm_sync_len_m1;
  reg         fm_flush;
  wire        co_valid;
  wire [ 5:0] co_err_norm;
  wire [ 5:0] co_err_comp;
  wire [ 7:0] co_byte;

  fs_correlator u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .bi_valid        (bi_valid),
      .bi_bit          (bi_bit),
      .fm_cfg_load     (fm_cfg_load),
      .cfg_sync_pattern(cfg_sync_pattern),
      .fm_sync_len_m1  (fm_sync_len_m1),
      .fm_flush        (fm_flush),
      .co_valid        (co_valid),
      .co_err_norm     (co_err_norm),
      .co_err_comp     (co_err_comp),
      .co_byte         (co_byte)
  );

  string         tb_test;
  integer        tb_seed;
  reg            tb_finished;
  integer        tb_edges;
  reg     [31:0] tb_rng;
  // Received bits since reset, newest in bit 0 (zeros before the first).
  reg     [39:0] tb_shift;
  reg     [31:0] tb_pattern;
  integer        tb_len;
  // Expected results: the edge at which co_valid is sampled high, counts and tap.
  integer        tb_exp_edge   [0:RING-1];
  integer        tb_exp_norm   [0:RING-1];
  reg            tb_exp_drop   [0:RING-1];
  reg     [ 7:0] tb_exp_byte   [0:RING-1];
  integer        tb_exp_head;
  integer        tb_exp_count;
  integer        tb_checked;
  integer        tb_flushed;
  integer        tb_last_flush;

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

  task automatic tb_fail(input string reason);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: FAIL %s %s", tb_test, reason);
      $fatal(1);
    end
  endtask

  initial clk = 1'b0;
  always #(CLK_UNITS / 2) clk = ~clk;

  always @(posedge clk) begin
    tb_edges = tb_edges + 1;
    if (tb_edges > CYCLE_LIMIT) tb_fail("watchdog");
    if (fm_flush) tb_last_flush = tb_edges;
    // A flush at this edge drops every bit whose bi_valid clock ended here or at the three
    // edges before. The one due at this very edge has its co_valid clock now, which the frame
    // state machine ignores under restart; those due in the three edges after get none.
    if (rst_n && fm_flush) begin : mark_drops
      integer i;
      for (i = 0; i < tb_exp_count; i = i + 1)
      if (tb_exp_edge[(tb_exp_head+i)%RING] <= tb_edges + 3)
        tb_exp_drop[(tb_exp_head+i)%RING] = 1'b1;
    end
    if (rst_n && tb_exp_count > 0 && tb_exp_edge[tb_exp_head] == tb_edges &&
        tb_exp_drop[tb_exp_head]) begin
      if (co_valid !== 1'b0 && tb_last_flush != tb_edges) begin
        $display("ERROR: edge %0d: a flushed bit was tested (last flush at edge %0d)", tb_edges,
                 tb_last_flush);
        tb_fail("flushed_bit_tested");
      end
      tb_exp_head  = (tb_exp_head + 1) % RING;
      tb_exp_count = tb_exp_count - 1;
      tb_flushed   = tb_flushed + 1;
    end else if (rst_n && co_valid === 1'b1) begin
      if (tb_exp_count == 0 || tb_exp_edge[tb_exp_head] != tb_edges) begin
        $display("ERROR: edge %0d: co_valid not expected", tb_edges);
        tb_fail("co_valid_timing");
      end
      if (co_err_norm !== tb_exp_norm[tb_exp_head] || co_err_comp !==
          8 * tb_len - tb_exp_norm[tb_exp_head] || co_byte !== tb_exp_byte[tb_exp_head]) begin
        $display("ERROR: edge %0d: norm %0d comp %0d byte %h, expected %0d %0d %h", tb_edges,
                 co_err_norm, co_err_comp, co_byte, tb_exp_norm[tb_exp_head],
                 8 * tb_len - tb_exp_norm[tb_exp_head], tb_exp_byte[tb_exp_head]);
        tb_fail("co_counts");
      end
      tb_exp_head  = (tb_exp_head + 1) % RING;
      tb_exp_count = tb_exp_count - 1;
      tb_checked   = tb_checked + 1;
    end else if (rst_n && tb_exp_count > 0 && tb_exp_edge[tb_exp_head] <= tb_edges) begin
      $display("ERROR: edge %0d: co_valid missing for the bit due at %0d", tb_edges,
               tb_exp_edge[tb_exp_head]);
      tb_fail("co_valid_missing");
    end
  end

  // One bit, bi_valid for the clock ending at the next edge X; results expected at X + 3.
  task automatic tb_bit(input reg value);
    integer        slot;
    integer        i;
    integer        errors;
    reg     [31:0] mask;
    bi_valid = 1'b1;
    bi_bit   = value;
    @(negedge clk);
    bi_valid = 1'b0;
    tb_shift = {tb_shift[38:0], value};
    mask     = (tb_len == 4) ? 32'hFFFF_FFFF : ((32'd1 << (8 * tb_len)) - 1);
    errors   = 0;
    for (i = 0; i < 32; i = i + 1) if (mask[i] && tb_shift[i] != tb_pattern[i]) errors = errors + 1;
    slot              = (tb_exp_head + tb_exp_count) % RING;
    tb_exp_edge[slot] = tb_edges + 3;
    tb_exp_norm[slot] = errors;
    tb_exp_byte[slot] = tb_shift[8*tb_len+:8];
    tb_exp_drop[slot] = 1'b0;
    tb_exp_count      = tb_exp_count + 1;
  endtask

  task automatic tb_load(input [31:0] pattern, input integer sync_words);
    repeat (6) @(negedge clk);
    cfg_sync_pattern = pattern;
    fm_sync_len_m1   = sync_words - 1;
    fm_cfg_load      = 1'b1;
    @(negedge clk);
    fm_cfg_load = 1'b0;
    tb_pattern  = pattern;
    tb_len      = sync_words;
  endtask

  task automatic run_counts();
    integer        round;
    integer        i;
    reg     [31:0] pattern;
    for (round = 0; round < 12; round = round + 1) begin
      pattern = tb_next(tb_rng ^ round);
      tb_load(pattern, 1 + round % 4);
      for (i = 0; i < 300; i = i + 1) begin
        // Now and then the pattern itself, so that counts near zero are seen too.
        if (tb_below(20) == 0) begin : sync_run
          integer j;
          for (j = 8 * tb_len - 1; j >= 0; j = j - 1) begin
            tb_bit(pattern[j] ^ (tb_below(16) == 0));
            repeat (2 + tb_below(3)) @(negedge clk);
          end
        end
        tb_bit(tb_below(2));
        // Flush at 0 to 4 edges after a bit's bi_valid clock: up to 3 it is never tested.
        if (tb_below(10) == 0) begin
          repeat (tb_below(5)) @(negedge clk);
          fm_flush = 1'b1;
          @(negedge clk);
          fm_flush = 1'b0;
        end
        repeat (2 + tb_below(4)) @(negedge clk);
      end
    end
    repeat (8) @(negedge clk);
    if (tb_exp_count != 0) tb_fail("bits_left");
    if (tb_flushed == 0) tb_fail("no_flush_seen");
    $display("INFO: %0d results checked, %0d bits flushed", tb_checked, tb_flushed);
  endtask

  initial begin
    tb_finished      = 1'b0;
    tb_edges         = 0;
    tb_exp_head      = 0;
    tb_exp_count     = 0;
    tb_checked       = 0;
    tb_flushed       = 0;
    tb_last_flush    = -100;
    tb_shift         = 40'd0;
    tb_pattern       = 32'd0;
    tb_len           = 1;
    rst_n            = 1'b0;
    bi_valid         = 1'b0;
    bi_bit           = 1'b0;
    fm_cfg_load      = 1'b0;
    fm_flush         = 1'b0;
    cfg_sync_pattern = 32'd0;
    fm_sync_len_m1   = 2'd0;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      tb_fail("no_test");
    end
    if (tb_test != "fs_correlator_counts") tb_fail("unknown_test");
    tb_seed = 58;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d", tb_test, tb_seed);
    tb_rng = tb_next(tb_seed ^ 32'h1234_5678);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    run_counts();
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
