// tb_fs_gls_reset.sv: pcm_frame_sync leaving reset from X, RTL or synthesized netlist (Icarus).
// +test=fs_gls_reset, +seed=<n>. Every input known from time 0, rst_n low for RESET_EDGES edges,
// then released between edges: every output 0 in reset, never X or Z after; with the bit clock
// toggling on a line held low the state stays SEARCH ("Top-level ports", "Reset"). Names no
// signal inside the design.
module tb_fs_gls_reset;

  localparam integer RESET_EDGES = 4;
  localparam integer CHECK_EDGES = 400;
  // Cycle watchdog: no run of this bench is longer.
  localparam integer CYCLE_LIMIT = RESET_EDGES + CHECK_EDGES + 32;
  // Every output side by side.
  localparam integer OUT_W = 1 + 8 + 10 + 1 + 16 + 8 + 1 + 1 + 6 + 1 + 2 + 1 + 16 + 16 + 16;

  // ---------------------------------------------------------------- ports
  reg         clk;
  reg         rst_n;
  reg         pcm_clk;
  reg         pcm_data;
  reg         restart;
  reg  [31:0] cfg_sync_pattern;
  reg  [ 2:0] cfg_sync_len;
  reg  [10:0] cfg_frame_len;
  reg  [ 2:0] cfg_search_tol;
  reg  [ 2:0] cfg_check_tol;
  reg  [ 2:0] cfg_lock_tol;
  reg  [ 2:0] cfg_check_frames;
  reg  [ 3:0] cfg_flywheel_frames;
  reg  [ 1:0] cfg_polarity;
  reg  [ 2:0] cfg_line_code;
  reg         cfg_slip_window;
  reg  [ 1:0] cfg_sf_mode;
  reg  [ 9:0] cfg_sf_id_pos;
  reg  [ 8:0] cfg_subframe_len;
  reg  [ 2:0] cfg_sf_check_frames;
  wire        out_valid;
  wire [ 7:0] out_word;
  wire [ 9:0] out_word_index;
  wire        out_frame_start;
  wire [15:0] out_frame_num;
  wire [ 7:0] out_sf_index;
  wire        out_sf_lock;
  wire        out_sync_found;
  wire [ 5:0] out_sync_errors;
  wire        out_inverted;
  wire [ 1:0] stat_state;
  wire        stat_sf_lock;
  wire [15:0] stat_frames_locked;
  wire [15:0] stat_lock_losses;
  wire [15:0] stat_slips;

  pcm_frame_sync u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .pcm_clk            (pcm_clk),
      .pcm_data           (pcm_data),
      .restart            (restart),
      .cfg_sync_pattern   (cfg_sync_pattern),
      .cfg_sync_len       (cfg_sync_len),
      .cfg_frame_len      (cfg_frame_len),
      .cfg_search_tol     (cfg_search_tol),
      .cfg_check_tol      (cfg_check_tol),
      .cfg_lock_tol       (cfg_lock_tol),
      .cfg_check_frames   (cfg_check_frames),
      .cfg_flywheel_frames(cfg_flywheel_frames),
      .cfg_polarity       (cfg_polarity),
      .cfg_line_code      (cfg_line_code),
      .cfg_slip_window    (cfg_slip_window),
      .cfg_sf_mode        (cfg_sf_mode),
      .cfg_sf_id_pos      (cfg_sf_id_pos),
      .cfg_subframe_len   (cfg_subframe_len),
      .cfg_sf_check_frames(cfg_sf_check_frames),
      .out_valid          (out_valid),
      .out_word           (out_word),
      .out_word_index     (out_word_index),
      .out_frame_start    (out_frame_start),
      .out_frame_num      (out_frame_num),
      .out_sf_index       (out_sf_index),
      .out_sf_lock        (out_sf_lock),
      .out_sync_found     (out_sync_found),
      .out_sync_errors    (out_sync_errors),
      .out_inverted       (out_inverted),
      .stat_state         (stat_state),
      .stat_sf_lock       (stat_sf_lock),
      .stat_frames_locked (stat_frames_locked),
      .stat_lock_losses   (stat_lock_losses),
      .stat_slips         (stat_slips)
  );

  wire [OUT_W-1:0] tb_outputs;
  assign tb_outputs = {
    out_valid,
    out_word,
    out_word_index,
    out_frame_start,
    out_frame_num,
    out_sf_index,
    out_sf_lock,
    out_sync_found,
    out_sync_errors,
    out_inverted,
    stat_state,
    stat_sf_lock,
    stat_frames_locked,
    stat_lock_losses,
    stat_slips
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
    rst_n               = 1'b0;
    pcm_clk             = 1'b1;
    pcm_data            = 1'b0;
    restart             = 1'b0;
    cfg_sync_pattern    = 32'hFE6B_2840;
    cfg_sync_len        = 3'd4;
    cfg_frame_len       = 11'd16;
    cfg_search_tol      = 3'd0;
    cfg_check_tol       = 3'd0;
    cfg_lock_tol        = 3'd0;
    cfg_check_frames    = 3'd3;
    cfg_flywheel_frames = 4'd3;
    cfg_polarity        = 2'd0;
    cfg_line_code       = 3'd0;
    cfg_slip_window     = 1'b0;
    cfg_sf_mode         = 2'd0;
    cfg_sf_id_pos       = 10'd0;
    cfg_subframe_len    = 9'd1;
    cfg_sf_check_frames = 3'd3;
    tb_finished         = 1'b0;
    tb_released         = 1'b0;
    tb_cycle            = 0;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    if (tb_test != "fs_gls_reset") begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    tb_seed = 56;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d", tb_test, tb_seed);
    // Known, non-zero values on the settings the state machine samples; the bit clock is high
    // through the release (no edge), the line low.
    tb_rng          = tb_next(tb_seed ^ 32'h1234_5678);
    cfg_line_code   = {1'b0, tb_rng[1:0]};
    cfg_polarity    = tb_rng[3:2];
    cfg_slip_window = tb_rng[4];
    cfg_sf_mode     = tb_rng[6:5];

    repeat (RESET_EDGES) @(posedge clk);
    #3;
    rst_n       = 1'b1;
    tb_released = 1'b1;
    tb_check_known("release");

    // A bit clock of 10 clocks after the release on a line held low: no sync, so the state stays
    // SEARCH and nothing is delivered.
    for (tb_edge = 1; tb_edge <= CHECK_EDGES; tb_edge = tb_edge + 1) begin
      @(posedge clk);
      #2;
      if (tb_edge > 8 && tb_edge % 5 == 0) pcm_clk = ~pcm_clk;
      if (stat_state !== 2'd0 || out_valid !== 1'b0) begin
        $display("ERROR: edge %0d after the release: stat_state %b out_valid %b", tb_edge,
                 stat_state, out_valid);
        tb_fail("state_after_reset");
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
