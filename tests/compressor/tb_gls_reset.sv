// tb_gls_reset.sv: fast_compressor leaving reset from an unknown state, for the RTL and for the
// synthesized netlist alike. +test=gls_reset, +seed=<n> (sets the known values on the data inputs).
// Every input is driven to a known value from time 0 and rst_n is held low from time 0 for
// RESET_EDGES clock edges, then released between edges. Checks, from the specification, sections
// "Top-level ports" (reset column) and "Reset":
//   - at each edge in reset, every output is at its reset value (all zero);
//   - from the release on, no output is ever X or Z (any change of any output is judged, and
//     every output is also sampled after each rising and each falling edge);
//   - job_ready is high within READY_WINDOW edges of the release, and the block then stays idle
//     (busy, rd_req, wr_req and done_valid low) with no job offered, for CHECK_EDGES edges.
// No signal inside the design is referenced by name, so the same bench runs on a flattened
// netlist. In a two-state simulator (Verilator) the X and Z checks cannot fire; the bench is
// meant for Icarus, where every flop starts at X.
module tb_gls_reset;

  parameter integer ADDR_W = 10;

  // Edges with rst_n low before the release.
  localparam integer RESET_EDGES = 4;
  // Edges after the release within which job_ready must be high (two-flop release plus slack).
  localparam integer READY_WINDOW = 8;
  // Edges checked after the release.
  localparam integer CHECK_EDGES = 64;
  // Cycle watchdog: no run of this bench is longer.
  localparam integer CYCLE_LIMIT = RESET_EDGES + CHECK_EDGES + 32;
  // Width of all the outputs side by side: 9 one-bit ports, two addresses and the data byte.
  localparam integer OUT_W = 2 * ADDR_W + 17;

  // ---------------------------------------------------------------- ports
  reg               clk;
  reg               rst_n;
  reg               job_valid;
  wire              job_ready;
  reg  [       1:0] job_mode;
  reg  [ADDR_W-1:0] job_src_addr;
  reg  [ADDR_W-1:0] job_dst_addr;
  reg  [  ADDR_W:0] job_count;
  wire              done_valid;
  wire              done_illegal;
  wire              done_error;
  wire              busy;
  wire              rd_req;
  wire [ADDR_W-1:0] rd_addr;
  reg               rd_gnt;
  reg  [      15:0] rd_data;
  reg               rd_valid;
  wire              wr_req;
  wire [ADDR_W-1:0] wr_addr;
  wire [       7:0] wr_data;
  wire              wr_illegal;
  wire              wr_last;
  reg               wr_gnt;

  fast_compressor #(
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job_mode    (job_mode),
      .job_src_addr(job_src_addr),
      .job_dst_addr(job_dst_addr),
      .job_count   (job_count),
      .done_valid  (done_valid),
      .done_illegal(done_illegal),
      .done_error  (done_error),
      .busy        (busy),
      .rd_req      (rd_req),
      .rd_addr     (rd_addr),
      .rd_gnt      (rd_gnt),
      .rd_data     (rd_data),
      .rd_valid    (rd_valid),
      .wr_req      (wr_req),
      .wr_addr     (wr_addr),
      .wr_data     (wr_data),
      .wr_illegal  (wr_illegal),
      .wr_last     (wr_last),
      .wr_gnt      (wr_gnt)
  );

  // Every output in one word.
  wire [OUT_W-1:0] tb_outputs;
  assign tb_outputs = {
    job_ready,
    done_valid,
    done_illegal,
    done_error,
    busy,
    rd_req,
    rd_addr,
    wr_req,
    wr_addr,
    wr_data,
    wr_illegal,
    wr_last
  };

  // ---------------------------------------------------------------- testbench state
  string         tb_test;
  integer        tb_seed;
  integer        tb_cycle;
  reg            tb_finished;
  reg            tb_released;
  reg     [31:0] tb_rng;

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
    if (^job_ready === 1'bx) $display("ERROR:   job_ready = %b", job_ready);
    if (^done_valid === 1'bx) $display("ERROR:   done_valid = %b", done_valid);
    if (^done_illegal === 1'bx) $display("ERROR:   done_illegal = %b", done_illegal);
    if (^done_error === 1'bx) $display("ERROR:   done_error = %b", done_error);
    if (^busy === 1'bx) $display("ERROR:   busy = %b", busy);
    if (^rd_req === 1'bx) $display("ERROR:   rd_req = %b", rd_req);
    if (^rd_addr === 1'bx) $display("ERROR:   rd_addr = %b", rd_addr);
    if (^wr_req === 1'bx) $display("ERROR:   wr_req = %b", wr_req);
    if (^wr_addr === 1'bx) $display("ERROR:   wr_addr = %b", wr_addr);
    if (^wr_data === 1'bx) $display("ERROR:   wr_data = %b", wr_data);
    if (^wr_illegal === 1'bx) $display("ERROR:   wr_illegal = %b", wr_illegal);
    if (^wr_last === 1'bx) $display("ERROR:   wr_last = %b", wr_last);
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
  integer tb_edge;
  integer tb_ready_edge;
  initial begin
    // Every input known from time 0; rst_n low from time 0.
    rst_n        = 1'b0;
    job_valid    = 1'b0;
    rd_gnt       = 1'b0;
    rd_valid     = 1'b0;
    wr_gnt       = 1'b0;
    job_mode     = 2'd0;
    job_src_addr = {ADDR_W{1'b0}};
    job_dst_addr = {ADDR_W{1'b0}};
    job_count    = {(ADDR_W + 1) {1'b0}};
    rd_data      = 16'h0000;
    tb_finished  = 1'b0;
    tb_released  = 1'b0;
    tb_cycle     = 0;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    if (tb_test != "gls_reset") begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    tb_seed = 21;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d ADDR_W %0d", tb_test, tb_seed, ADDR_W);
    // Known, non-zero values on the data inputs; the valid and grant inputs stay low.
    tb_rng       = tb_next(tb_seed ^ 32'h1234_5678);
    job_mode     = tb_rng[1:0];
    job_src_addr = tb_rng[ADDR_W+1:2];
    job_dst_addr = tb_rng[2*ADDR_W+1:ADDR_W+2];
    tb_rng       = tb_next(tb_rng);
    job_count    = tb_rng[ADDR_W:0];
    rd_data      = tb_rng[31:16];

    repeat (RESET_EDGES) @(posedge clk);
    #3;
    rst_n       = 1'b1;
    tb_released = 1'b1;
    tb_check_known("release");

    tb_ready_edge = -1;
    for (tb_edge = 1; tb_edge <= CHECK_EDGES; tb_edge = tb_edge + 1) begin
      @(posedge clk);
      #2;
      if (tb_ready_edge < 0 && job_ready === 1'b1) begin
        tb_ready_edge = tb_edge;
        $display("INFO: job_ready high %0d edges after the release", tb_edge);
      end
      if (tb_ready_edge < 0 && tb_edge >= READY_WINDOW) begin
        $display("ERROR: job_ready not high within %0d edges of the release", READY_WINDOW);
        tb_fail("ready_timeout");
      end
      if (tb_ready_edge > 0 && {job_ready, busy, rd_req, wr_req, done_valid} !== 5'b10000) begin
        $display("ERROR: edge %0d after the release, no job offered: not idle", tb_edge);
        $display("ERROR:   job_ready %b busy %b rd_req %b wr_req %b done_valid %b", job_ready,
                 busy, rd_req, wr_req, done_valid);
        tb_fail("not_idle");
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
