// tb_fx_gls_reset.sv: fast_expander leaving reset from an unknown state, for the RTL and the
// synthesized netlist alike (Icarus, every flop at X). +test=fx_gls_reset, +seed=<n>.
// Every input known from time 0, rst_n low for RESET_EDGES edges then released between edges:
// every output 0 in reset, never X or Z after; code_ready high from the 4th edge, count_valid
// low ("Top-level ports", "Reset"). Names no signal inside the design.
module tb_fx_gls_reset;

  parameter integer TAG_W = 8;

  localparam integer RESET_EDGES = 4;
  // rst_n rises between edges; code_ready is first sampled high at the 4th edge after it.
  localparam integer READY_EDGE = 4;
  localparam integer CHECK_EDGES = 64;
  // Cycle watchdog: no run of this bench is longer.
  localparam integer CYCLE_LIMIT = RESET_EDGES + CHECK_EDGES + 32;
  // Every output side by side: code_ready, count_valid, value, step, error, last and the tag.
  localparam integer OUT_W = 24 + TAG_W;

  // ---------------------------------------------------------------- ports
  reg              clk;
  reg              rst_n;
  reg              code_valid;
  wire             code_ready;
  reg  [      7:0] code_byte;
  reg  [      1:0] code_mode;
  reg              code_last;
  reg  [TAG_W-1:0] code_tag;
  reg              rule_mid;
  wire             count_valid;
  reg              count_ready;
  wire [     15:0] count_value;
  wire [      3:0] count_step;
  wire             count_error;
  wire             count_last;
  wire [TAG_W-1:0] count_tag;

  fast_expander #(
      .TAG_W(TAG_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_valid (code_valid),
      .code_ready (code_ready),
      .code_byte  (code_byte),
      .code_mode  (code_mode),
      .code_last  (code_last),
      .code_tag   (code_tag),
      .rule_mid   (rule_mid),
      .count_valid(count_valid),
      .count_ready(count_ready),
      .count_value(count_value),
      .count_step (count_step),
      .count_error(count_error),
      .count_last (count_last),
      .count_tag  (count_tag)
  );

  wire [OUT_W-1:0] tb_outputs;
  assign tb_outputs = {
    code_ready, count_valid, count_value, count_step, count_error, count_last, count_tag
  };

  // ---------------------------------------------------------------- testbench state
  string         tb_test;
  integer        tb_seed;
  integer        tb_cycle;
  reg            tb_finished;
  reg            tb_released;
  reg     [31:0] tb_rng;
  integer        tb_edge;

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

  // Names every output that holds an X or Z bit.
  task automatic tb_show_unknown();
    if (^code_ready === 1'bx) $display("ERROR:   code_ready = %b", code_ready);
    if (^count_valid === 1'bx) $display("ERROR:   count_valid = %b", count_valid);
    if (^count_value === 1'bx) $display("ERROR:   count_value = %b", count_value);
    if (^count_step === 1'bx) $display("ERROR:   count_step = %b", count_step);
    if (^count_error === 1'bx) $display("ERROR:   count_error = %b", count_error);
    if (^count_last === 1'bx) $display("ERROR:   count_last = %b", count_last);
    if (^count_tag === 1'bx) $display("ERROR:   count_tag = %b", count_tag);
  endtask

  task automatic tb_check_known(input string where);
    if (^tb_outputs === 1'bx) begin
      $display("ERROR: cycle %0d (%s): an output is unknown after the release", tb_cycle, where);
      tb_show_unknown();
      tb_fail("unknown_output");
    end
  endtask

  // ---------------------------------------------------------------- clock, watchdog, checks
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    tb_cycle = tb_cycle + 1;
    if (tb_cycle > CYCLE_LIMIT) begin
      $display("ERROR: cycle %0d: cycle limit %0d reached", tb_cycle, CYCLE_LIMIT);
      tb_fail("watchdog");
    end
  end

  // Any change of any output after the release is judged at once.
  always @(tb_outputs) if (tb_released) tb_check_known("output change");

  // Sampled after each edge too, so an output that is unknown and never changes is caught.
  always @(posedge clk) begin
    #1;
    if (tb_released) tb_check_known("after rising edge");
    else if (tb_cycle >= 1 && tb_outputs !== {OUT_W{1'b0}}) begin
      $display("ERROR: cycle %0d: an output is not at its reset value while rst_n is low",
               tb_cycle);
      $display("ERROR:   outputs = %b", tb_outputs);
      tb_show_unknown();
      tb_fail("reset_value");
    end
  end

  always @(negedge clk) if (tb_released) tb_check_known("after falling edge");

  // ---------------------------------------------------------------- main
  initial begin
    // Every input known from time 0; rst_n low from time 0; nothing offered, output ready.
    rst_n       = 1'b0;
    code_valid  = 1'b0;
    count_ready = 1'b1;
    code_byte   = 8'h00;
    code_mode   = 2'd0;
    code_last   = 1'b0;
    code_tag    = {TAG_W{1'b0}};
    rule_mid    = 1'b0;
    tb_finished = 1'b0;
    tb_released = 1'b0;
    tb_cycle    = 0;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    if (tb_test != "fx_gls_reset") begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    tb_seed = 41;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d TAG_W %0d", tb_test, tb_seed, TAG_W);
    // Known, non-zero values on the data inputs; code_valid stays low.
    tb_rng    = tb_next(tb_seed ^ 32'h1234_5678);
    code_byte = tb_rng[7:0];
    code_mode = tb_rng[9:8];
    code_last = tb_rng[10];
    rule_mid  = tb_rng[11];
    tb_rng    = tb_next(tb_rng);
    code_tag  = tb_rng[TAG_W-1:0];

    repeat (RESET_EDGES) @(posedge clk);
    #3;
    rst_n       = 1'b1;
    tb_released = 1'b1;
    tb_check_known("release");

    // Read 2 time units after edge k of the release, which a netlist's flops have settled by:
    // code_ready set at edge READY_EDGE - 1, so sampled high from edge READY_EDGE on; count_valid
    // low throughout, as no beat is offered.
    for (tb_edge = 1; tb_edge <= CHECK_EDGES; tb_edge = tb_edge + 1) begin
      @(posedge clk);
      #2;
      if (code_ready !== (tb_edge >= READY_EDGE - 1) || count_valid !== 1'b0) begin
        $display("ERROR: edge %0d after the release: code_ready %b count_valid %b", tb_edge,
                 code_ready, count_valid);
        tb_fail("ready_after_reset");
      end
    end
    $display("INFO: %0d edges in reset, %0d after the release, every output known", RESET_EDGES,
             CHECK_EDGES);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
