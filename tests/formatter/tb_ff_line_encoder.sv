// tb_ff_line_encoder.sv: unit testbench of ff_line_encoder. +test=ff_encoder_codes, +seed=<n>.
// Cells of random length, bit and code (changed also between cells that follow each other), idle
// gaps and resets; line_out checked every clock against the specification's "Line encoder": at a
// cell start the bit (NRZ-L, Bi-phase-L), the last level XOR the bit (NRZ-M) or its complement
// (NRZ-S), the complement of the last level (Bi-phase-M and -S), the randomized bit (RNRZ-L, a
// model of the register of 1 + x^14 + x^15, held at all ones while no cell is in progress); at
// mid-cell the complement of the bit (Bi-phase-L) or of the last level (Bi-phase-M for a 1,
// Bi-phase-S for a 0); 0 while no cell is in progress.
module tb_ff_line_encoder;

  reg        clk;
  reg        rst_n;
  reg        sr_run;
  reg        sr_cell_start;
  reg        sr_mid;
  reg        sr_bit;
  reg  [2:0] sr_code;
  wire       line_out;

  ff_line_encoder u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sr_run       (sr_run),
      .sr_cell_start(sr_cell_start),
      .sr_mid       (sr_mid),
      .sr_bit       (sr_bit),
      .sr_code      (sr_code),
      .line_out     (line_out)
  );

  string         tb_test;
  integer        tb_seed;
  integer        tb_cycle;
  integer        tb_checked;
  reg            tb_finished;
  reg     [31:0] tb_rng;
  reg            tb_model;
  // The model's randomizer: stage 1 in bit 0; its output for the cell now.
  reg     [14:0] tb_rz;
  wire           tb_rz_y = sr_bit ^ tb_rz[13] ^ tb_rz[14];
  // Cover: cells per code started from level 0 and from level 1, mid-cell edges, idle returns.
  integer        tb_cov_from                              [0:13];
  integer        tb_cov_mid;
  integer        tb_cov_rz_ones;
  integer        tb_cov_idle;

  function [31:0] tb_next(input [31:0] state);
    reg [31:0] value;
    value   = state;
    value   = value ^ (value << 13);
    value   = value ^ (value >> 17);
    value   = value ^ (value << 5);
    tb_next = value;
  endfunction

  function integer tb_below(input integer limit);
    tb_rng   = tb_next(tb_rng);
    tb_below = {1'b0, tb_rng[30:0]} % limit;
  endfunction

  task automatic tb_fail(input string reason);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: FAIL %s %s", tb_test, reason);
      $fatal(1);
    end
  endtask

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The model takes the same inputs at the same edge; both are compared just after it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tb_model <= 1'b0;
    else if (!sr_run) tb_model <= 1'b0;
    else if (sr_cell_start) begin
      case (sr_code)
        3'd1:       tb_model <= tb_model ^ sr_bit;
        3'd2:       tb_model <= tb_model ^ ~sr_bit;
        3'd4, 3'd5: tb_model <= ~tb_model;
        3'd6:       tb_model <= tb_rz_y;
        default:    tb_model <= sr_bit;
      endcase
      tb_cov_from[2*sr_code+{2'b00, tb_model}] = tb_cov_from[2*sr_code+{2'b00, tb_model}] + 1;
    end else if (sr_mid && sr_code == 3'd3) begin
      tb_model <= ~sr_bit;
      tb_cov_mid = tb_cov_mid + 1;
    end else if (sr_mid && ((sr_code == 3'd4 && sr_bit) || (sr_code == 3'd5 && !sr_bit))) begin
      tb_model <= ~tb_model;
      tb_cov_mid = tb_cov_mid + 1;
    end
  end

  // Held at the start state while no cell is in progress; one step per RNRZ-L cell.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tb_rz <= 15'h7fff;
    else if (!sr_run) tb_rz <= 15'h7fff;
    else if (sr_cell_start && sr_code == 3'd6) begin
      tb_rz <= {tb_rz[13:0], tb_rz_y};
      if (tb_rz != 15'h7fff && tb_rz_y != sr_bit) tb_cov_rz_ones = tb_cov_rz_ones + 1;
    end
  end

  always @(posedge clk) begin
    tb_cycle = tb_cycle + 1;
    if (tb_cycle > 200000) tb_fail("watchdog");
    #1;
    if (tb_cycle > 1) begin
      if (line_out !== tb_model) begin
        $display("ERROR: cycle %0d: line_out %b, model %b (code %0d)", tb_cycle, line_out,
                 tb_model, sr_code);
        tb_fail("line_out");
      end
      tb_checked = tb_checked + 1;
    end
  end

  // One cell of period clocks: cell start in its first clock, mid at floor(period/2).
  task automatic tb_cell(input integer period, input reg bit_value, input [2:0] code);
    integer phase;
    for (phase = 0; phase < period; phase = phase + 1) begin
      sr_run        = 1'b1;
      sr_cell_start = (phase == 0);
      sr_mid        = (phase == period / 2);
      sr_bit        = bit_value;
      sr_code       = code;
      @(posedge clk);
      #2;
    end
  endtask

  initial begin
    tb_finished    = 1'b0;
    tb_cycle       = 0;
    tb_checked     = 0;
    tb_cov_mid     = 0;
    tb_cov_idle    = 0;
    tb_cov_rz_ones = 0;
    for (int i = 0; i < 14; i++) tb_cov_from[i] = 0;
    rst_n         = 1'b0;
    sr_run        = 1'b0;
    sr_cell_start = 1'b0;
    sr_mid        = 1'b0;
    sr_bit        = 1'b0;
    sr_code       = 3'd0;
    if (!$value$plusargs("test=%s", tb_test)) tb_test = "none";
    tb_seed = 41;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    tb_rng = tb_next(tb_seed ^ 32'h1234_5678);
    if (tb_test != "ff_encoder_codes") begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    begin : stimulus
      integer run;
      integer cells;
      integer code;
      integer period;
      for (run = 0; run < 600; run = run + 1) begin
        code   = tb_below(7);
        period = 2 + tb_below(5);
        if (code >= 3 && code <= 5 && period % 2 == 1) period = period + 1;
        // Long runs now and then, so that the randomizer's taps leave the start state.
        for (cells = 1 + tb_below((tb_below(4) == 0) ? 60 : 24); cells > 0; cells = cells - 1) begin
          // The code may change between two cells that follow each other.
          if (tb_below(8) == 0) begin
            code   = tb_below(7);
            period = 2 + tb_below(5);
            if (code >= 3 && code <= 5 && period % 2 == 1) period = period + 1;
          end
          tb_cell(period, tb_below(2) == 1, code[2:0]);
        end
        // Back to idle, now and then a reset instead.
        sr_run        = 1'b0;
        sr_cell_start = 1'b0;
        sr_mid        = 1'b0;
        if (tb_below(10) == 0) begin
          rst_n = 1'b0;
          #3;
          if (line_out !== 1'b0) tb_fail("reset_not_idle");
          rst_n = 1'b1;
        end
        tb_cov_idle = tb_cov_idle + 1;
        repeat (1 + tb_below(3)) @(posedge clk);
        #2;
      end
    end
    if (tb_cov_rz_ones == 0) tb_fail("not_covered_randomized_bit_differs");
    for (int i = 0; i < 14; i++) begin
      if (tb_cov_from[i] == 0) begin
        $display("ERROR: code %0d never started a cell from level %0d", i / 2, i % 2);
        tb_fail("not_covered_code_from_level");
      end
    end
    if (tb_cov_mid == 0 || tb_cov_idle == 0) tb_fail("not_covered_mid_or_idle");
    $display("INFO: %0d clocks checked", tb_checked);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
