// tb_ff_gls_reset.sv: fast_frame_formatter leaving reset from X, RTL or synthesized netlist alike.
// +test=ff_gls_reset, +seed=<n>. Inputs known from time 0, rst_n low for RESET_EDGES edges: every
// output 0 in reset, never X or Z after the release, the first frame within START_WINDOW edges.
// No signal inside the design is named, so it runs on a flattened netlist; meant for Icarus,
// where every flop starts at X (in two-state Verilator the X checks cannot fire).
module tb_ff_gls_reset;

  localparam integer RESET_EDGES = 4;
  // Release, commit at the third edge after rst_n rises, first cell three edges later.
  localparam integer START_WINDOW = 8;
  localparam integer CHECK_EDGES = 400;
  localparam integer CYCLE_LIMIT = RESET_EDGES + CHECK_EDGES + 32;
  localparam integer OUT_W = 40;

  reg         clk;
  reg         rst_n;
  reg         in_valid;
  wire        in_ready;
  reg  [ 7:0] in_data;
  reg         cfg_enable;
  reg  [31:0] cfg_sync_pattern;
  reg  [ 2:0] cfg_sync_len;
  reg  [10:0] cfg_frame_len;
  reg  [ 8:0] cfg_subframe_len;
  reg         cfg_sync_complement;
  reg  [ 7:0] cfg_fill;
  reg  [ 2:0] cfg_line_code;
  reg  [15:0] cfg_bit_period;
  wire        line_out;
  wire        bit_clk;
  wire        bit_strobe;
  wire        frame_start;
  wire [ 7:0] frame_id;
  wire        frame_clamped;
  wire [ 9:0] fill_count;
  wire [15:0] frames_sent;

  fast_frame_formatter u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_valid           (in_valid),
      .in_ready           (in_ready),
      .in_data            (in_data),
      .cfg_enable         (cfg_enable),
      .cfg_sync_pattern   (cfg_sync_pattern),
      .cfg_sync_len       (cfg_sync_len),
      .cfg_frame_len      (cfg_frame_len),
      .cfg_subframe_len   (cfg_subframe_len),
      .cfg_sync_complement(cfg_sync_complement),
      .cfg_fill           (cfg_fill),
      .cfg_line_code      (cfg_line_code),
      .cfg_bit_period     (cfg_bit_period),
      .line_out           (line_out),
      .bit_clk            (bit_clk),
      .bit_strobe         (bit_strobe),
      .frame_start        (frame_start),
      .frame_id           (frame_id),
      .frame_clamped      (frame_clamped),
      .fill_count         (fill_count),
      .frames_sent        (frames_sent)
  );

  wire [OUT_W-1:0] tb_outputs;
  assign tb_outputs = {
    in_ready,
    line_out,
    bit_clk,
    bit_strobe,
    frame_start,
    frame_id,
    frame_clamped,
    fill_count,
    frames_sent
  };

  string         tb_test;
  integer        tb_seed;
  integer        tb_cycle;
  integer        tb_release_edge;
  integer        tb_first_start;
  integer        tb_starts;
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

  task automatic tb_check_known(input string where);
    if (^tb_outputs === 1'bx) begin
      $display("ERROR: cycle %0d (%s): an output is unknown after the release: %b", tb_cycle,
               where, tb_outputs);
      tb_fail("unknown_output");
    end
  endtask

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    tb_cycle = tb_cycle + 1;
    if (tb_cycle > CYCLE_LIMIT) begin
      $display("ERROR: cycle watchdog: %0d cycles", CYCLE_LIMIT);
      tb_fail("watchdog");
    end
    if (!rst_n) begin
      if (tb_outputs !== {OUT_W{1'b0}}) begin
        $display("ERROR: cycle %0d: an output is not 0 in reset: %b", tb_cycle, tb_outputs);
        tb_fail("reset_value");
      end
    end else begin
      tb_check_known("rising edge");
      if (frame_start === 1'b1) begin
        tb_starts = tb_starts + 1;
        if (tb_first_start < 0) tb_first_start = tb_cycle;
      end
    end
    #1;
    if (rst_n) tb_check_known("after a rising edge");
  end

  always @(negedge clk) if (tb_released) tb_check_known("falling edge");

  always @(tb_outputs) if (tb_released) tb_check_known("output change");

  initial begin
    // Every input known from time 0: the frame settings legal, the input always offered.
    rst_n          = 1'b0;
    tb_finished    = 1'b0;
    tb_released    = 1'b0;
    tb_cycle       = 0;
    tb_first_start = -1;
    tb_starts      = 0;
    if (!$value$plusargs("test=%s", tb_test)) tb_test = "none";
    tb_seed = 31;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    tb_rng              = tb_next(tb_seed ^ 32'h1234_5678);
    in_valid            = 1'b1;
    in_data             = tb_rng[7:0];
    cfg_enable          = 1'b1;
    cfg_sync_pattern    = tb_next(tb_rng);
    cfg_sync_len        = 3'd2;
    cfg_frame_len       = 11'd6;
    cfg_subframe_len    = 9'd3;
    cfg_sync_complement = 1'b1;
    cfg_fill            = tb_rng[15:8];
    cfg_line_code       = {1'b0, tb_rng[17:16]};
    cfg_bit_period      = 16'd2;
    if (tb_test != "ff_gls_reset") begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    repeat (RESET_EDGES) @(posedge clk);
    #3;
    rst_n           = 1'b1;
    tb_released     = 1'b1;
    tb_release_edge = tb_cycle;
    repeat (CHECK_EDGES) @(posedge clk);
    #2;
    if (tb_first_start < 0 || tb_first_start - tb_release_edge > START_WINDOW) begin
      $display("ERROR: first frame_start at edge %0d, release after edge %0d", tb_first_start,
               tb_release_edge);
      tb_fail("no_first_frame");
    end
    // 400 clocks at P = 2 are four frames of 48 cells: the block keeps sending.
    if (tb_starts < 4 || frames_sent === 16'd0) begin
      $display("ERROR: %0d frame starts, frames_sent %0d", tb_starts, frames_sent);
      tb_fail("frames_not_sent");
    end
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
