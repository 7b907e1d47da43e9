// tb_pl_gls_reset.sv: fast_payload leaving reset from an unknown state, for the RTL and the
// synthesized netlist alike (Icarus, every flop at X). +test=pl_gls_reset, +seed=<n>.
// Every input known from time 0, rst_n low for RESET_EDGES edges then released between edges:
// every output 0 in reset and never X or Z after ("Top-level ports", "Reset"); then timer
// intervals run and their packets are committed. Names no signal inside the design.
module tb_pl_gls_reset;

  parameter integer NUM_CH = 16;
  parameter integer ADDR_W = 10;

  localparam integer HALF = 10;
  localparam integer RESET_EDGES = 4;
  localparam integer INTERVAL = 28 * NUM_CH + 32;
  localparam integer CHECK_EDGES = 4 * INTERVAL + 400;
  // Cycle watchdog: no run of this bench is longer.
  localparam integer CYCLE_LIMIT = RESET_EDGES + CHECK_EDGES + 32;
  localparam integer OUT_W = 4 + 8 + 1 + 10 + 16 + 4 + 16 + 2 + 1 + 16 + 1 + 5 * 16 + 1;

  // ---------------------------------------------------------------- ports
  reg               clk;
  reg               rst_n;
  reg  [NUM_CH-1:0] ev_in;
  wire              line_out;
  wire              bit_clk;
  wire              bit_strobe;
  wire              frame_start;
  wire [       7:0] frame_id;
  wire              frame_clamped;
  wire [       9:0] fill_count;
  wire [      15:0] frames_sent;
  wire              dump_valid;
  wire              dump_bank;
  wire              dump_avg;
  wire              dump_avg_bank;
  wire [      15:0] dump_seq;
  wire              dump_sat;
  wire              dump_partial;
  wire              overrun;
  wire [      15:0] overrun_count;
  wire              cb_busy;
  wire [      15:0] packets_sent;
  wire [      15:0] packets_dropped;
  wire [      15:0] collisions;
  wire [      15:0] job_errors;
  wire [      15:0] fifo_high_water;
  wire              busy;

  // CODE_DEPTH at its default: the netlist keeps no port of its width.
  fast_payload #(
      .NUM_CH(NUM_CH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ev_in              (ev_in),
      .cb_enable          (1'b1),
      .intv_strobe        (1'b0),
      .intv_len           (24'(INTERVAL)),
      .avg_len            (5'd2),
      .burst_base         ({ADDR_W{1'b0}}),
      .avg_base           (ADDR_W'(2 * NUM_CH)),
      .enable             (1'b1),
      .cfg_enable         (1'b1),
      .cfg_sync_pattern   (32'h00FA_F320),
      .cfg_sync_len       (3'd3),
      .cfg_frame_len      (11'd32),
      .cfg_subframe_len   (9'd4),
      .cfg_sync_complement(1'b0),
      .cfg_fill           (8'h5A),
      .cfg_line_code      (3'd0),
      .cfg_bit_period     (16'd2),
      .line_out           (line_out),
      .bit_clk            (bit_clk),
      .bit_strobe         (bit_strobe),
      .frame_start        (frame_start),
      .frame_id           (frame_id),
      .frame_clamped      (frame_clamped),
      .fill_count         (fill_count),
      .frames_sent        (frames_sent),
      .dump_valid         (dump_valid),
      .dump_bank          (dump_bank),
      .dump_avg           (dump_avg),
      .dump_avg_bank      (dump_avg_bank),
      .dump_seq           (dump_seq),
      .dump_sat           (dump_sat),
      .dump_partial       (dump_partial),
      .overrun            (overrun),
      .overrun_count      (overrun_count),
      .cb_busy            (cb_busy),
      .packets_sent       (packets_sent),
      .packets_dropped    (packets_dropped),
      .collisions         (collisions),
      .job_errors         (job_errors),
      .fifo_high_water    (fifo_high_water),
      .busy               (busy)
  );

  wire [OUT_W-1:0] tb_outputs;
  assign tb_outputs = {
    line_out,
    bit_clk,
    bit_strobe,
    frame_start,
    frame_id,
    frame_clamped,
    fill_count,
    frames_sent,
    dump_valid,
    dump_bank,
    dump_avg,
    dump_avg_bank,
    dump_seq,
    dump_sat,
    dump_partial,
    overrun,
    overrun_count,
    cb_busy,
    packets_sent,
    packets_dropped,
    collisions,
    job_errors,
    fifo_high_water,
    busy
  };

  // ---------------------------------------------------------------- testbench state
  string         tb_test;
  integer        tb_seed;
  integer        tb_cycle;
  reg            tb_finished;
  reg            tb_released;
  reg     [31:0] tb_rng;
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
  always #HALF clk = ~clk;

  always @(posedge clk) begin
    tb_cycle = tb_cycle + 1;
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

  // Events on clock edges: a few channels at f_clk/8, known from time 0.
  always @(posedge clk) begin
    #1;
    if (tb_released) begin
      tb_rng = tb_next(tb_rng);
      ev_in  = (tb_cycle % 8 < 4) ? NUM_CH'({tb_rng, tb_rng}) : {NUM_CH{1'b0}};
    end
  end

  initial begin : main
    tb_finished = 1'b0;
    tb_released = 1'b0;
    tb_cycle    = 0;
    tb_dumps    = 0;
    rst_n       = 1'b0;
    ev_in       = {NUM_CH{1'b0}};
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    if (tb_test != "pl_gls_reset") begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    tb_seed = 82;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d NUM_CH %0d", tb_test, tb_seed, NUM_CH);
    tb_rng = tb_next(tb_seed ^ 32'h1234_5678);
    repeat (RESET_EDGES) @(posedge clk);
    #3;
    rst_n       = 1'b1;
    tb_released = 1'b1;
    tb_check_known("release");
    repeat (CHECK_EDGES) @(posedge clk);
    #3;
    tb_check_known("end");
    // Intervals of T_min with averages every second one: their packets are committed.
    if (tb_dumps < 2 || packets_sent == 16'd0) begin
      $display("ERROR: %0d dumps and %0d packets after the release", tb_dumps, packets_sent);
      tb_fail("no_packets");
    end
    if (!tb_finished) begin
      $display("INFO: %0d dumps, %0d packets sent, %0d frames", tb_dumps, packets_sent,
               frames_sent);
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
