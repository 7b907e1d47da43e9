// tb_bs_gls_reset.sv: pcm_bit_sync leaving reset from X (Icarus; the RTL, or a synthesized
// netlist). +test=bs_gls_reset, +seed=<n>. Every input known from time 0, rst_n low for
// RESET_EDGES edges, then released between edges: every output 0 in reset, never X or Z after;
// with a toggling line the strobe and bit clock run and nothing is unknown ("Top-level ports",
// "Reset and restart"). Names no signal inside the design.
module tb_bs_gls_reset;

  localparam integer RESET_EDGES = 4;
  localparam integer CHECK_EDGES = 2000;
  // Cycle watchdog: no run of this bench is longer.
  localparam integer CYCLE_LIMIT = RESET_EDGES + CHECK_EDGES + 32;
  // Every output side by side.
  localparam integer OUT_W = 1 + 1 + 1 + 1 + 1 + 16 + 32;

  // ---------------------------------------------------------------- ports
  reg         clk;
  reg         rst_n;
  reg         line_in;
  reg         restart;
  reg  [ 2:0] cfg_line_code;
  reg  [31:0] cfg_nco_inc;
  reg  [ 3:0] cfg_kp_shift;
  reg  [ 3:0] cfg_ki_shift;
  reg  [ 1:0] cfg_lock_window;
  reg  [ 7:0] cfg_lock_count;
  reg  [ 7:0] cfg_unlock_count;
  reg  [ 7:0] cfg_dropout_bits;
  wire        out_strobe;
  wire        out_bit;
  wire        out_clk;
  wire        out_data;
  wire        stat_lock;
  wire [15:0] stat_lock_losses;
  wire [31:0] stat_freq_offset;

  pcm_bit_sync u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .line_in         (line_in),
      .restart         (restart),
      .cfg_line_code   (cfg_line_code),
      .cfg_nco_inc     (cfg_nco_inc),
      .cfg_kp_shift    (cfg_kp_shift),
      .cfg_ki_shift    (cfg_ki_shift),
      .cfg_lock_window (cfg_lock_window),
      .cfg_lock_count  (cfg_lock_count),
      .cfg_unlock_count(cfg_unlock_count),
      .cfg_dropout_bits(cfg_dropout_bits),
      .out_strobe      (out_strobe),
      .out_bit         (out_bit),
      .out_clk         (out_clk),
      .out_data        (out_data),
      .stat_lock       (stat_lock),
      .stat_lock_losses(stat_lock_losses),
      .stat_freq_offset(stat_freq_offset)
  );

  wire [OUT_W-1:0] tb_outputs;
  assign tb_outputs = {
    out_strobe, out_bit, out_clk, out_data, stat_lock, stat_lock_losses, stat_freq_offset
  };

  // ---------------------------------------------------------------- testbench state
  string         tb_test;
  integer        tb_seed;
  integer        tb_cycle;
  reg            tb_finished;
  reg            tb_released;
  reg     [31:0] tb_rng;
  integer        tb_edge;
  integer        tb_strobes;

  function [31:0] tb_next(input [31:0] state);
    reg [31:0] value;
    value   = state;
    value   = value ^ (value << 13);
    value   = value ^ (value >> 17);
    value   = value ^ (value << 5);
    tb_next = value;
  endfunction

  task automatic tb_fail(input string reason);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: FAIL %s %s", tb_test, reason);
      $fatal(1);
    end
  endtask

  task automatic tb_check_known(input string where);
    if (^tb_outputs === 1'bx) begin
      $display("ERROR: cycle %0d (%s): an output is unknown after the release: %b", tb_cycle,
               where, tb_outputs);
      tb_fail("unknown_output");
    end
  endtask

  // ---------------------------------------------------------------- clock, watchdog, checks
  initial clk = 1'b0;
  always #10 clk = ~clk;

  always @(posedge clk) begin
    tb_cycle = tb_cycle + 1;
    if (tb_cycle > CYCLE_LIMIT) begin
      $display("ERROR: cycle %0d: cycle limit %0d reached", tb_cycle, CYCLE_LIMIT);
      tb_fail("watchdog");
    end
  end

  always @(tb_outputs) if (tb_released) tb_check_known("output change");

  always @(posedge clk) begin
    #1;
    if (tb_released) tb_check_known("after rising edge");
    else if (tb_cycle >= 1 && tb_outputs !== {OUT_W{1'b0}}) begin
      $display("ERROR: cycle %0d: an output is not at its reset value while rst_n is low: %b",
               tb_cycle, tb_outputs);
      tb_fail("reset_value");
    end
  end

  always @(negedge clk) if (tb_released) tb_check_known("after falling edge");

  // ---------------------------------------------------------------- main
  initial begin
    rst_n            = 1'b0;
    line_in          = 1'b0;
    restart          = 1'b0;
    cfg_line_code    = 3'd0;
    cfg_nco_inc      = 32'h1000_0000;
    cfg_kp_shift     = 4'd3;
    cfg_ki_shift     = 4'd8;
    cfg_lock_window  = 2'd1;
    cfg_lock_count   = 8'd26;
    cfg_unlock_count = 8'd16;
    cfg_dropout_bits = 8'd128;
    tb_finished      = 1'b0;
    tb_released      = 1'b0;
    tb_cycle         = 0;
    tb_strobes       = 0;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    if (tb_test != "bs_gls_reset") begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    tb_seed = 58;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d", tb_test, tb_seed);
    // A known line code from the seed; 16 clocks per bit suits every code.
    tb_rng        = tb_next(tb_seed ^ 32'h1234_5678);
    cfg_line_code = tb_rng[2:0];

    repeat (RESET_EDGES) @(posedge clk);
    #3;
    rst_n       = 1'b1;
    tb_released = 1'b1;
    tb_check_known("release");

    // Random line levels held for 8 or 16 clocks (a Bi-phase half cell or an NRZ cell at 16 clocks
    // per bit) after the release: every output stays known, the strobe and bit clock run.
    for (tb_edge = 1; tb_edge <= CHECK_EDGES; tb_edge = tb_edge + 1) begin
      @(posedge clk);
      #2;
      if (tb_edge % 8 == 0) begin
        tb_rng = tb_next(tb_rng);
        if (tb_edge % 16 == 0 || tb_rng[0]) line_in = tb_rng[1];
      end
      if (out_strobe) tb_strobes = tb_strobes + 1;
    end
    $display("INFO: %0d edges in reset, %0d after the release, every output known, %0d strobes",
             RESET_EDGES, CHECK_EDGES, tb_strobes);
    if (tb_strobes < CHECK_EDGES / 32) tb_fail("no_strobes");
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
