// tb_cb_gls_reset.sv: fast_counter_bank leaving reset from an unknown state, for the RTL and the
// synthesized netlist alike (Icarus, every flop at X). +test=cb_gls_reset, +seed=<n>.
// Every input known from time 0, rst_n low for RESET_EDGES edges then released between edges:
// every output 0 in reset and never X or Z after ("Top-level ports", "Reset"); then one timer
// interval runs and its dump arrives. Names no signal inside the design.
module tb_cb_gls_reset;

  parameter integer NUM_CH = 16;
  parameter integer ADDR_W = 10;

  localparam integer PERIOD = 100;
  localparam integer RESET_EDGES = 4;
  localparam [23:0] INTV_LEN = 24'd40;
  localparam integer CHECK_EDGES = 3 * NUM_CH + 200;
  // Cycle watchdog: no run of this bench is longer.
  localparam integer CYCLE_LIMIT = RESET_EDGES + CHECK_EDGES + 32;
  localparam integer OUT_W = 1 + ADDR_W + 16 + 6 + 16 + 1 + 16 + 1;

  // ---------------------------------------------------------------- ports
  reg               clk;
  reg               rst_n;
  reg  [NUM_CH-1:0] ev_in;
  reg               enable;
  reg               intv_strobe;
  reg  [      23:0] intv_len;
  reg  [       4:0] avg_len;
  reg  [ADDR_W-1:0] burst_base;
  reg  [ADDR_W-1:0] avg_base;
  wire              wr_req;
  wire [ADDR_W-1:0] wr_addr;
  wire [      15:0] wr_data;
  reg               wr_gnt;
  wire              dump_valid;
  wire              dump_bank;
  wire              dump_avg;
  wire              dump_avg_bank;
  wire [      15:0] dump_seq;
  wire              dump_sat;
  wire              dump_partial;
  wire              overrun;
  wire [      15:0] overrun_count;
  wire              busy;

  fast_counter_bank #(
      .NUM_CH(NUM_CH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ev_in        (ev_in),
      .enable       (enable),
      .intv_strobe  (intv_strobe),
      .intv_len     (intv_len),
      .avg_len      (avg_len),
      .burst_base   (burst_base),
      .avg_base     (avg_base),
      .wr_req       (wr_req),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .wr_gnt       (wr_gnt),
      .dump_valid   (dump_valid),
      .dump_bank    (dump_bank),
      .dump_avg     (dump_avg),
      .dump_avg_bank(dump_avg_bank),
      .dump_seq     (dump_seq),
      .dump_sat     (dump_sat),
      .dump_partial (dump_partial),
      .overrun      (overrun),
      .overrun_count(overrun_count),
      .busy         (busy)
  );

  wire [OUT_W-1:0] tb_outputs;
  assign tb_outputs = {
    wr_req,
    wr_addr,
    wr_data,
    dump_valid,
    dump_bank,
    dump_avg,
    dump_avg_bank,
    dump_sat,
    dump_partial,
    dump_seq,
    overrun,
    overrun_count,
    busy
  };

  // ---------------------------------------------------------------- testbench state
  string         tb_test;
  integer        tb_seed;
  integer        tb_cycle;
  reg            tb_finished;
  reg            tb_released;
  reg     [31:0] tb_rng;
  integer        tb_edge;
  integer        tb_posts;
  integer        tb_dumps;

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
  always #(PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    tb_cycle = tb_cycle + 1;
    if (tb_released && wr_req === 1'b1 && wr_gnt === 1'b1) tb_posts = tb_posts + 1;
    if (tb_released && dump_valid === 1'b1) tb_dumps = tb_dumps + 1;
    if (tb_cycle > CYCLE_LIMIT) begin
      $display("ERROR: cycle %0d: cycle limit %0d reached", tb_cycle, CYCLE_LIMIT);
      tb_fail("watchdog");
    end
  end

  // Any change of any output after the release is judged at once.
  always @(tb_outputs) if (tb_released) tb_check_known("output change");

  // Sampled after each edge too, so an output that is unknown and never changes is caught.
  always @(posedge clk) begin
    #2;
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
    // Every input known from time 0; rst_n low from time 0; no events, grant every cycle.
    rst_n       = 1'b0;
    ev_in       = {NUM_CH{1'b0}};
    enable      = 1'b0;
    intv_strobe = 1'b0;
    intv_len    = 24'd0;
    avg_len     = 5'd1;
    burst_base  = {ADDR_W{1'b0}};
    avg_base    = {ADDR_W{1'b0}};
    wr_gnt      = 1'b1;
    tb_finished = 1'b0;
    tb_released = 1'b0;
    tb_cycle    = 0;
    tb_posts    = 0;
    tb_dumps    = 0;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    if (tb_test != "cb_gls_reset") begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    tb_seed = 41;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d NUM_CH %0d ADDR_W %0d", tb_test, tb_seed, NUM_CH, ADDR_W);
    // Known, non-zero values on the configuration inputs; enable stays low through reset.
    tb_rng     = tb_next(tb_seed ^ 32'h1234_5678);
    burst_base = tb_rng[ADDR_W-1:0];
    tb_rng     = tb_next(tb_rng);
    avg_base   = tb_rng[ADDR_W-1:0];
    avg_len    = 5'd2;
    intv_len   = INTV_LEN;

    repeat (RESET_EDGES) @(posedge clk);
    #3;
    rst_n       = 1'b1;
    tb_released = 1'b1;
    tb_check_known("release");

    // Stopped until enable: every output stays 0 for the first edges after the release.
    for (tb_edge = 1; tb_edge <= 8; tb_edge = tb_edge + 1) begin
      @(posedge clk);
      #2;
      if (tb_outputs !== {OUT_W{1'b0}}) begin
        $display("ERROR: edge %0d after the release: an output is not 0 while stopped: %b",
                 tb_edge, tb_outputs);
        tb_fail("idle_after_reset");
      end
    end
    // One interval of INTV_LEN edges and its dump of NUM_CH words, with one event per channel.
    enable = 1'b1;
    @(posedge clk);
    #2;
    ev_in = {NUM_CH{1'b1}};
    for (tb_edge = 1; tb_edge <= CHECK_EDGES && tb_dumps == 0; tb_edge = tb_edge + 1) begin
      @(posedge clk);
      #2;
    end
    enable = 1'b0;
    if (tb_dumps != 1 || tb_posts != NUM_CH) begin
      $display("ERROR: %0d dumps and %0d posts after one interval, expected 1 and %0d", tb_dumps,
               tb_posts, NUM_CH);
      tb_fail("first_dump");
    end
    $display("INFO: %0d edges in reset, every output known after the release, %0d words posted",
             RESET_EDGES, tb_posts);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
