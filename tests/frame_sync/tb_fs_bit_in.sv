// tb_fs_bit_in.sv: fs_bit_in alone. +test=fs_bit_in_codes, +seed=<n>. NRZ-L, NRZ-M, NRZ-S, RNRZ-L
// and codes 3, 4, 5 and 7 decoded from the reset level, bit-clock phases of exactly 2 T and random
// phase with jitter; bi_valid in the clock after E+1 of each rising edge, and only then; reset
// with the bit clock high gives no edge ("Serial input", "Line codes and polarity").

// verilator coverage_off
module tb_fs_bit_in;
  // Expected values are computed in integers from ports of every width, and the bit timing's
  // delays may come out zero; both are intended.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off ZERODLY */

  localparam integer CLK_UNITS = 20;
  localparam integer RING = 64;
  localparam integer CYCLE_LIMIT = 200000;

  reg        clk;
  reg        rst_n;
  reg        pcm_clk;
  reg        pcm_data;
  reg        fm_cfg_load;
  reg  [2:0] cfg_line_code;
  wire       bi_valid;
  wire       bi_bit;

  fs_bit_in u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pcm_clk      (pcm_clk),
      .pcm_data     (pcm_data),
      .fm_cfg_load  (fm_cfg_load),
      .cfg_line_code(cfg_line_code),
      .bi_valid     (bi_valid),
      .bi_bit       (bi_bit)
  );

  string         tb_test;
  integer        tb_seed;
  reg            tb_finished;
  integer        tb_edges;
  reg     [31:0] tb_rng;
  // Expected bits: the edge at which bi_valid is sampled high (E + 2) and the decoded value.
  integer        tb_exp_edge   [0:RING-1];
  reg            tb_exp_bit    [0:RING-1];
  integer        tb_exp_head;
  integer        tb_exp_count;
  integer        tb_checked;
  // Model of the decoder: the sampled code and the previous raw level.
  integer        tb_code;
  reg            tb_prev_level;
  // The derandomizer: raw levels of every bit, stages 1 to 15 in bits 0 to 14, ones after reset.
  reg     [14:0] tb_dz;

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
    if (rst_n && bi_valid === 1'b1) begin
      if (tb_exp_count == 0 || tb_exp_edge[tb_exp_head] != tb_edges) begin
        $display("ERROR: edge %0d: bi_valid not expected (next expected at edge %0d)", tb_edges,
                 (tb_exp_count > 0) ? tb_exp_edge[tb_exp_head] : -1);
        tb_fail("bi_valid_timing");
      end
      if (bi_bit !== tb_exp_bit[tb_exp_head]) begin
        $display("ERROR: edge %0d: bi_bit %b, expected %b", tb_edges, bi_bit,
                 tb_exp_bit[tb_exp_head]);
        tb_fail("bi_bit_value");
      end
      tb_exp_head  = (tb_exp_head + 1) % RING;
      tb_exp_count = tb_exp_count - 1;
      tb_checked   = tb_checked + 1;
    end else if (rst_n && tb_exp_count > 0 && tb_exp_edge[tb_exp_head] <= tb_edges) begin
      $display("ERROR: edge %0d: bi_valid missing for the edge due at %0d", tb_edges,
               tb_exp_edge[tb_exp_head]);
      tb_fail("bi_valid_missing");
    end
  end

  // One bit: data set at time 0 of the bit, rise after low_units, fall after high_units. A rise
  // never lands on a clk edge, so E is the first edge after it.
  task automatic tb_bit(input reg level, input integer low_units, input integer high_units);
    integer slot;
    pcm_data = level;
    #(low_units);
    if (($time % CLK_UNITS) == CLK_UNITS / 2) #1;
    pcm_clk           = 1'b1;
    slot              = (tb_exp_head + tb_exp_count) % RING;
    tb_exp_edge[slot] = tb_edges + 1 + 2;
    case (tb_code)
      1:       tb_exp_bit[slot] = level ^ tb_prev_level;
      2:       tb_exp_bit[slot] = ~(level ^ tb_prev_level);
      6:       tb_exp_bit[slot] = level ^ tb_dz[13] ^ tb_dz[14];
      default: tb_exp_bit[slot] = level;
    endcase
    tb_dz         = {tb_dz[13:0], level};
    tb_prev_level = level;
    tb_exp_count  = tb_exp_count + 1;
    #(high_units);
    pcm_clk = 1'b0;
  endtask

  task automatic tb_load_code(input integer code);
    @(negedge clk);
    cfg_line_code = code[2:0];
    fm_cfg_load   = 1'b1;
    @(negedge clk);
    fm_cfg_load = 1'b0;
    // Codes 3, 4, 5 and 7 are read as NRZ-L.
    tb_code     = (code == 1 || code == 2 || code == 6) ? code : 0;
  endtask

  task automatic tb_reset(input reg clock_high);
    @(negedge clk);
    pcm_clk = clock_high;
    #3;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #3;
    rst_n         = 1'b1;
    tb_prev_level = 1'b0;
    tb_dz         = 15'h7FFF;
    tb_code       = 0;
    repeat (8) @(negedge clk);
  endtask

  task automatic run_codes();
    integer code;
    integer i;
    integer phase;
    for (code = 0; code < 8; code = code + 1) begin
      tb_reset(code == 1);
      // With the clock high through the release, the first fall and rise is the first bit.
      tb_load_code(code);
      if (code == 1) begin
        #(3 * CLK_UNITS);
        pcm_clk = 1'b0;
      end
      // Phases of exactly 2 T, then random phase and jitter at 5 T and more.
      for (i = 0; i < 200; i = i + 1) tb_bit(tb_below(2), 2 * CLK_UNITS, 2 * CLK_UNITS);
      for (i = 0; i < 400; i = i + 1) begin
        phase = 2 * CLK_UNITS + tb_below(4 * CLK_UNITS);
        tb_bit(tb_below(2), phase, 2 * CLK_UNITS + 2 + tb_below(2 * CLK_UNITS));
      end
      repeat (8) @(negedge clk);
    end
    // A code change at a sample keeps the previous raw level: NRZ-M then NRZ-S on one stream.
    tb_load_code(1);
    for (i = 0; i < 50; i = i + 1) tb_bit(tb_below(2), 50, 50);
    repeat (8) @(negedge clk);
    tb_load_code(2);
    for (i = 0; i < 50; i = i + 1) tb_bit(tb_below(2), 50, 50);
    repeat (8) @(negedge clk);
    // The derandomizer took those levels too: RNRZ-L goes on from them.
    tb_load_code(6);
    for (i = 0; i < 50; i = i + 1) tb_bit(tb_below(2), 50, 50);
    repeat (8) @(negedge clk);
    if (tb_exp_count != 0) tb_fail("bits_left");
    $display("INFO: %0d bits checked", tb_checked);
  endtask

  initial begin
    tb_finished   = 1'b0;
    tb_edges      = 0;
    tb_exp_head   = 0;
    tb_exp_count  = 0;
    tb_checked    = 0;
    tb_code       = 0;
    tb_prev_level = 1'b0;
    tb_dz         = 15'h7FFF;
    rst_n         = 1'b0;
    pcm_clk       = 1'b0;
    pcm_data      = 1'b0;
    fm_cfg_load   = 1'b0;
    cfg_line_code = 3'd0;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      tb_fail("no_test");
    end
    if (tb_test != "fs_bit_in_codes") tb_fail("unknown_test");
    tb_seed = 57;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d", tb_test, tb_seed);
    tb_rng = tb_next(tb_seed ^ 32'h1234_5678);
    repeat (3) @(negedge clk);
    run_codes();
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
