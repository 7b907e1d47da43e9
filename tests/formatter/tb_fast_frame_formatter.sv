// tb_fast_frame_formatter.sv: self-checking top-level testbench of fast_frame_formatter.
// +test=ff_line_codes|ff_line_codes_new|ff_input_gaps|ff_sync_lengths|ff_frame_lengths|
// ff_config_change|ff_config_clamp|ff_enable|ff_reset|ff_random|ff_xinit, +seed=<n>. Every frame
// is checked by ff_receiver from the configuration and the input this bench drives; the bench adds
// directed checks of the specification's figures and the input stream's accounting.
module tb_fast_frame_formatter;

  // ---------------------------------------------------------------- ports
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

  ff_receiver u_rx (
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

  localparam integer SRC_ALWAYS = 0;
  localparam integer SRC_NEVER = 1;
  localparam integer SRC_GAPS = 2;

  // ---------------------------------------------------------------- testbench state
  string         tb_test;
  integer        tb_seed;
  integer        tb_cycle;
  integer        tb_cycle_limit;
  reg            tb_finished;
  reg     [31:0] tb_rng;
  reg     [31:0] tb_src_rng;
  // Input source: mode, chance in percent of offering a byte in a clock with none offered.
  integer        tb_src_mode;
  integer        tb_src_pct;
  integer        tb_src_index;
  integer        tb_src_taken;
  integer        tb_src_waits;  // clocks a byte was offered and not taken
  // Line capture of the first 32 clocks of a frame, for the specification's waveform.
  reg            tb_cap_armed;
  integer        tb_cap_count;
  reg     [31:0] tb_cap_line;
  // Set in the Verilator builds, which run the longest phases.
`ifdef VERILATOR
  localparam reg TB_VERILATOR = 1'b1;
`else
  localparam reg TB_VERILATOR = 1'b0;
`endif
  // Line level at each strobe of the first 24 cells of a frame, for the RNRZ-L example.
  reg            tb_cells_armed;
  integer        tb_cells_count;
  reg     [23:0] tb_cells_line;
  // Cover counters of the bench.
  integer        tb_cov_field       [0:7];
  integer        tb_cov_when        [0:2];
  integer        tb_cov_pulse;
  integer        tb_cov_short_reset;

  // ---------------------------------------------------------------- helpers
  function [31:0] tb_next(input [31:0] state);
    reg [31:0] value;
    value   = state;
    value   = value ^ (value << 13);
    value   = value ^ (value >> 17);
    value   = value ^ (value << 5);
    tb_next = value;
  endfunction

  // Uniform value in 0 .. limit-1 from the stimulus stream (0 for a limit below 1).
  function integer tb_below(input integer limit);
    tb_rng = tb_next(tb_rng);
    if (limit < 1) tb_below = 0;
    else tb_below = {1'b0, tb_rng[30:0]} % limit;
  endfunction

  function [31:0] tb_word();
    tb_rng  = tb_next(tb_rng);
    tb_word = tb_rng;
  endfunction

  function [7:0] tb_fill_byte();
    reg [31:0] value;
    value        = tb_word();
    tb_fill_byte = value[23:16];
  endfunction

  // Values drawn in a fixed order before a call, since simulators evaluate arguments in
  // different orders.
  reg [31:0] tb_r[0:7];
  task automatic tb_draw();
    for (int i = 0; i < 8; i++) tb_r[i] = tb_word();
  endtask

  function [31:0] tb_rw(input integer index);
    tb_rw = tb_r[index];
  endfunction

  function integer tb_rb(input integer index, input integer limit);
    tb_rb = {1'b0, tb_r[index][30:0]} % limit;
  endfunction

  // Byte number index of the input stream.
  function [7:0] tb_src_byte(input integer index);
    reg [31:0] value;
    value       = tb_next(index ^ (tb_seed << 12) ^ 32'h5a5a_0000);
    value       = tb_next(value);
    tb_src_byte = value[7:0] ^ value[15:8];
  endfunction

  task automatic tb_fail(input string reason);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: FAIL %s %s", tb_test, reason);
      $fatal(1);
    end
  endtask

  task automatic tb_require(input integer count, input string what);
    if (count <= 0) begin
      $display("ERROR: cover point %s not hit", what);
      tb_fail({"not_covered_", what});
    end
  endtask

  // Stimulus changes go in just after an edge, into the column that the next edge samples.
  task automatic tb_edge();
    @(posedge clk);
    #1;
  endtask

  task automatic tb_edges(input integer count);
    repeat (count) tb_edge();
  endtask

  task automatic tb_cfg(input reg enable, input [31:0] pattern, input integer sync_len,
                        input integer frame_len, input integer sub_len, input reg complement,
                        input integer code, input integer period);
    cfg_enable          = enable;
    cfg_sync_pattern    = pattern;
    cfg_sync_len        = sync_len[2:0];
    cfg_frame_len       = frame_len[10:0];
    cfg_subframe_len    = sub_len[8:0];
    cfg_sync_complement = complement;
    cfg_fill            = tb_fill_byte();
    cfg_line_code       = code[2:0];
    cfg_bit_period      = period[15:0];
  endtask

  // Waits for this many more commits, or frames received.
  task automatic tb_wait_commits(input integer count);
    integer target;
    target = u_rx.rx_commits + count;
    while (!(u_rx.rx_commits >= target)) tb_edge();
    #1;
  endtask

  task automatic tb_wait_frames(input integer count);
    integer target;
    target = u_rx.rx_frames + count;
    while (!(u_rx.rx_frames >= target)) tb_edge();
    #1;
  endtask

  // Enable off and the line idle: every frame committed has been received.
  task automatic tb_wait_idle();
    cfg_enable = 1'b0;
    while (!(!u_rx.cu_on && !u_rx.nx_on)) tb_edge();
    tb_edges(4);
  endtask

  // Waits until the edge just passed is the given one; returns 0 if it has passed already.
  task automatic tb_wait_edge(input integer edge_number, output reg reached);
    reached = 1'b0;
    if (u_rx.rx_edge < edge_number) begin
      while (!(u_rx.rx_edge >= edge_number)) tb_edge();
      #1;
      reached = 1'b1;
    end
  endtask

  // Waits until the frame on the line has a commit edge still to come, at least margin away.
  task automatic tb_wait_due(input integer margin);
    while (!(u_rx.cu_on && u_rx.rx_commit_due >= 0 && u_rx.rx_commit_due - u_rx.rx_edge > margin))
      tb_edge();
  endtask

  task automatic tb_end_check();
    tb_wait_idle();
    if (u_rx.rx_errors != 0) tb_fail("receiver");
    if (u_rx.rx_frames == 0) tb_fail("no_frames");
    if (tb_src_taken != u_rx.rx_data_taken) begin
      $display("ERROR: %0d handshakes at the source, %0d bytes taken at sampling edges",
               tb_src_taken, u_rx.rx_data_taken);
      tb_fail("handshake_count");
    end
    if (u_rx.rx_data_taken != u_rx.rx_data_sent + u_rx.rx_data_lost) begin
      $display("ERROR: %0d bytes taken, %0d sent, %0d cut by reset", u_rx.rx_data_taken,
               u_rx.rx_data_sent, u_rx.rx_data_lost);
      tb_fail("bytes_unaccounted");
    end
    $display("INFO: %0d frames, %0d cells, %0d data bytes, %0d fill slots, %0d lost in reset",
             u_rx.rx_frames, u_rx.rx_cells, u_rx.rx_data_sent, u_rx.rx_fill_slots,
             u_rx.rx_data_lost);
  endtask

  // Reset idles the line at once: one time unit after rst_n falls, inside the clock.
  task automatic tb_check_reset_now();
    #1;
    if ({line_out, bit_clk, bit_strobe, frame_start, in_ready, frame_id, frame_clamped, fill_count,
         frames_sent} !== 40'd0) begin
      $display("ERROR: an output is not 0 just after rst_n fell");
      tb_fail("reset_not_at_once");
    end
  endtask

  // Asynchronous reset at a random point of a clock; zero edges gives a pulse inside one clock.
  task automatic tb_reset_pulse(input integer edges);
    @(posedge clk);
    if (edges == 0) begin
      repeat (1 + tb_below(3)) #1;
      rst_n = 1'b0;
      tb_check_reset_now();
      repeat (1 + tb_below(2)) #1;
      rst_n              = 1'b1;
      tb_cov_short_reset = tb_cov_short_reset + 1;
      #1;
    end else begin
      repeat (1 + tb_below(8)) #1;
      rst_n = 1'b0;
      tb_check_reset_now();
      repeat (edges) tb_edge();
      #3;
      rst_n = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------- clock, watchdog, checks
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    tb_cycle = tb_cycle + 1;
    if (tb_cycle > tb_cycle_limit) begin
      $display("ERROR: cycle watchdog: %0d cycles", tb_cycle_limit);
      tb_fail("watchdog");
    end
  end

  always @(u_rx.rx_errors) if (u_rx.rx_errors != 0) tb_fail("receiver");

  // ---------------------------------------------------------------- input source
  // A byte offered stays, with its data, until the edge that takes it (the stream rule); the
  // data carries noise while nothing is offered.
  always @(posedge clk) begin
    // A byte held for its handshake draws nothing: the long periods stay cheap.
    if (!(in_valid && !in_ready)) tb_src_rng = tb_next(tb_src_rng);
    if (in_valid && in_ready) begin
      tb_src_taken = tb_src_taken + 1;
      tb_src_index = tb_src_index + 1;
      in_valid <= 1'b0;
      in_data  <= tb_src_rng[15:8];
    end else if (in_valid) begin
      tb_src_waits = tb_src_waits + 1;
    end
    if (!(in_valid && !in_ready)) begin
      if (tb_src_mode == SRC_ALWAYS ||
          (tb_src_mode == SRC_GAPS && {17'd0, tb_src_rng[30:16]} % 100 < tb_src_pct)) begin
        in_valid <= 1'b1;
        in_data  <= tb_src_byte(tb_src_index);
      end else begin
        in_valid <= 1'b0;
        in_data  <= tb_src_rng[23:16];
      end
    end
  end

  // ---------------------------------------------------------------- line capture
  always @(posedge clk) begin
    if (tb_cells_armed && frame_start === 1'b1) begin
      tb_cells_armed = 1'b0;
      tb_cells_count = 1;
      tb_cells_line  = {23'd0, line_out};
    end else if (tb_cells_count > 0 && tb_cells_count < 24 && bit_strobe === 1'b1) begin
      tb_cells_line  = {tb_cells_line[22:0], line_out};
      tb_cells_count = tb_cells_count + 1;
    end
  end

  always @(posedge clk) begin
    if (tb_cap_armed && frame_start === 1'b1) begin
      tb_cap_armed = 1'b0;
      tb_cap_count = 1;
      tb_cap_line  = {31'd0, line_out};
    end else if (tb_cap_count > 0 && tb_cap_count < 32) begin
      tb_cap_line  = {tb_cap_line[30:0], line_out};
      tb_cap_count = tb_cap_count + 1;
    end
  end

  // ---------------------------------------------------------------- tests
  // The specification's "Line codes" figure: the byte B2 after idle at P = 4, one bit per clock
  // of the 32 clocks, first clock in the MSB, typed from the figure.
  // Code 7 is reserved and sent as NRZ-L (flagged); RNRZ-L's first byte after idle is too.
  function [31:0] tb_b2_wave(input integer code);
    case (code)
      0:       tb_b2_wave = 32'hf0ff_00f0;
      1:       tb_b2_wave = 32'hff0f_ff00;
      2:       tb_b2_wave = 32'h0fff_0ff0;
      3:       tb_b2_wave = 32'hc3cc_33c3;
      4:       tb_b2_wave = 32'hcf33_0f30;
      5:       tb_b2_wave = 32'hf30f_330c;
      default: tb_b2_wave = 32'hf0ff_00f0;
    endcase
  endfunction

  // The specification's RNRZ-L example: S = 3, pattern 00FAF320, the first frame after idle;
  // the line's first 24 cells carry FA F3 3E, typed from the example.
  task automatic tb_rnrz_example_check();
    tb_wait_idle();
    tb_cells_armed = 1'b1;
    tb_cells_count = 0;
    tb_cfg(1'b1, 32'h00fa_f320, 3, 6, 4, 1'b0, 6, 2);
    tb_wait_commits(1);
    cfg_enable = 1'b0;
    while (tb_cells_count < 24) tb_edge();
    if (tb_cells_line != 24'hfaf33e) begin
      $display("ERROR: RNRZ-L example: line %06h, example FAF33E", tb_cells_line);
      tb_fail("rnrz_example");
    end
  endtask

  // A frame from idle whose first word is B2, checked clock by clock against the figure.
  task automatic tb_b2_check(input integer code);
    tb_wait_idle();
    tb_cap_armed = 1'b1;
    tb_cap_count = 0;
    tb_cfg(1'b1, 32'h0000_b2c5, 2, 6, 4, 1'b0, code, 4);
    tb_wait_commits(1);
    cfg_bit_period = 16'd2;
    while (tb_cap_count < 32) tb_edge();
    if (tb_cap_line != tb_b2_wave(code)) begin
      $display("ERROR: code %0d: B2 after idle at P = 4: line %08h, figure %08h", code,
               tb_cap_line, tb_b2_wave(code));
      tb_fail("b2_figure");
    end
  endtask

  task automatic run_ff_line_codes();
    integer code;
    integer step;
    integer period;
    // Periods per code: 2, 3, 4, 5, field 1 (runs at 2), and field 0 (65,536) once.
    tb_src_mode = SRC_GAPS;
    tb_src_pct  = 50;
    for (code = 0; code < 4; code = code + 1) tb_b2_check(code);
    for (code = 0; code < 4; code = code + 1) begin
      // Every other code starts from idle; the others follow the last code back to back.
      if (code % 2 == 1) tb_wait_idle();
      for (step = 0; step < 6; step = step + 1) begin
        period = (step == 5) ? 0 : (step == 4) ? 1 : step + 2;
        tb_draw();
        tb_cfg(1'b1, tb_rw(0), (step == 5) ? 2 : 2 + tb_rb(1, 3), (step == 5) ? 4 : 7 + tb_rb(2, 6),
               3, 1'b1, code, period);
        // P = 65,536 for one frame only: a minimum frame of 32 cells is 2,097,152 clocks.
        tb_wait_commits((step == 5) ? 1 : 3);
      end
      cfg_bit_period = 16'd3;
      cfg_frame_len  = 11'd6;
    end
    // NRZ-S and NRZ-M once more from idle, at the shortest period.
    tb_wait_idle();
    tb_draw();
    tb_cfg(1'b1, tb_rw(0), 4, 6, 2, 1'b1, 2, 2);
    tb_wait_frames(2);
    tb_wait_idle();
    tb_draw();
    tb_cfg(1'b1, tb_rw(0), 3, 9, 2, 1'b1, 1, 2);
    tb_wait_frames(2);
    tb_end_check();
    for (code = 0; code < 4; code = code + 1) begin
      tb_require(u_rx.rx_frames_cp[5*code], $sformatf("code%0d_p2", code));
      tb_require(u_rx.rx_frames_cp[5*code+2], $sformatf("code%0d_p4", code));
      tb_require(u_rx.rx_frames_cp[5*code+3], $sformatf("code%0d_p65536", code));
      if (code != 3) begin
        tb_require(u_rx.rx_frames_cp[5*code+1], $sformatf("code%0d_p3", code));
        tb_require(u_rx.rx_frames_cp[5*code+4], $sformatf("code%0d_odd", code));
      end
    end
    tb_require(u_rx.rx_code_changes, "code_change_back_to_back");
    tb_require(u_rx.rx_clamped, "clamped_period");
  endtask

  // The codes added after ff_line_codes (Bi-phase-M, Bi-phase-S, RNRZ-L and the reserved 7),
  // with the same periods and checks; a test of its own keeps each run short.
  task automatic run_ff_line_codes_new();
    integer code;
    integer step;
    integer period;
    // Periods per code: 2, 3, 4, 5, field 1 (runs at 2), and field 0 (65,536) once; the
    // Bi-phase codes run 3 and 5 at 4 and 6. Code 7 is reserved and sent as NRZ-L.
    tb_src_mode = SRC_GAPS;
    tb_src_pct  = 50;
    for (code = 4; code < 8; code = code + 1) tb_b2_check(code);
    tb_rnrz_example_check();
    for (code = 4; code < 8; code = code + 1) begin
      // Every other code starts from idle; the others follow the last code back to back.
      if (code % 2 == 1) tb_wait_idle();
      for (step = 0; step < 6; step = step + 1) begin
        period = (step == 5) ? 0 : (step == 4) ? 1 : step + 2;
        tb_draw();
        // Code 7 (clamped) once, at P = 2. P = 65,536 runs only where TB_VERILATOR is set: in
        // Icarus three such frames take minutes.
        if ((code != 7 || step == 0) && !(step == 5 && !TB_VERILATOR)) begin
          tb_cfg(1'b1, tb_rw(0), (step == 5) ? 2 : 2 + tb_rb(1, 3), (step == 5) ? 4 : 7 + tb_rb(2, 6
                 ), 3, 1'b1, code, period);
          // P = 65,536 for one frame only: a minimum frame of 32 cells is 2,097,152 clocks.
          tb_wait_commits((step == 5) ? 1 : 3);
        end
      end
      cfg_bit_period = 16'd3;
      cfg_frame_len  = 11'd6;
    end
    tb_end_check();
    for (code = 4; code < 7; code = code + 1) begin
      tb_require(u_rx.rx_frames_cp[5*code], $sformatf("code%0d_p2", code));
      tb_require(u_rx.rx_frames_cp[5*code+2], $sformatf("code%0d_p4", code));
      if (TB_VERILATOR) tb_require(u_rx.rx_frames_cp[5*code+3], $sformatf("code%0d_p65536", code));
      if (code == 6) begin
        tb_require(u_rx.rx_frames_cp[5*code+1], $sformatf("code%0d_p3", code));
        tb_require(u_rx.rx_frames_cp[5*code+4], $sformatf("code%0d_odd", code));
      end
    end
    tb_require(u_rx.rx_code_changes, "code_change_back_to_back");
    tb_require(u_rx.rx_clamped, "clamped_period");
    tb_require(u_rx.rx_code7_frames, "code7_clamped");
    tb_require(u_rx.rx_rnrz_restarts, "rnrz_restart_from_idle");
    tb_require(u_rx.rx_rnrz_continued, "rnrz_back_to_back");
    if (!TB_VERILATOR)
      $display("INFO: P = 65,536 for codes 4 to 6 not run in this simulator (Verilator runs only)");
  endtask

  task automatic run_ff_input_gaps();
    integer round;
    tb_draw();
    tb_cfg(1'b1, tb_rw(0), 3, 14, 5, 1'b0, 0, 2);
    tb_src_mode = SRC_ALWAYS;
    tb_wait_frames(4);
    tb_src_mode = SRC_NEVER;
    tb_wait_frames(4);
    for (round = 0; round < 8; round = round + 1) begin
      tb_src_mode = SRC_GAPS;
      tb_src_pct  = (round % 4 == 0) ? 5 : (round % 4 == 1) ? 30 : (round % 4 == 2) ? 70 : 95;
      tb_draw();
      tb_cfg(1'b1, tb_rw(0), 2 + tb_rb(1, 3), 6 + tb_rb(2, 30), 5, 1'b1, tb_rb(3, 4), 2 + tb_rb(4, 4
             ));
      tb_wait_frames(6);
    end
    // Bi-phase-L at its shortest period with the input always there, then never.
    tb_draw();
    tb_cfg(1'b1, tb_rw(0), 2, 20, 5, 1'b0, 3, 2);
    tb_src_mode = SRC_ALWAYS;
    tb_wait_frames(3);
    tb_src_mode = SRC_NEVER;
    tb_wait_frames(3);
    tb_src_mode = SRC_GAPS;
    tb_src_pct  = 50;
    tb_wait_frames(3);
    tb_end_check();
    tb_require(u_rx.rx_all_fill, "all_fill_frame");
    tb_require(u_rx.rx_all_data, "all_data_frame");
    tb_require(u_rx.rx_mixed, "mixed_frame");
    tb_require(tb_src_waits, "byte_waiting");
  endtask

  task automatic run_ff_sync_lengths();
    integer sync_len;
    integer complement;
    // The specification's example: S = 3 and 0x00FAF320 begin FA F3 20, complemented 05 0C DF.
    tb_cfg(1'b1, 32'h00fa_f320, 3, 8, 2, 1'b1, 0, 2);
    tb_wait_commits(1);
    if (u_rx.nx_sync != 32'h0005_0cdf) tb_fail("sync_example_complement");
    tb_wait_commits(1);
    if (u_rx.nx_sync != 32'h00fa_f320) tb_fail("sync_example");
    tb_src_mode = SRC_GAPS;
    tb_src_pct  = 60;
    for (sync_len = 2; sync_len <= 4; sync_len = sync_len + 1) begin
      for (complement = 0; complement < 2; complement = complement + 1) begin
        // Patterns with every bit used, the unused high bytes set as well.
        tb_draw();
        tb_cfg(1'b1, (complement == 0) ? 32'hfaf3_2047 : tb_rw(0) | 32'h8000_0001, sync_len,
               sync_len + 4 + tb_rb(1, 4), 3, complement[0], tb_rb(2, 4), 2 + tb_rb(3, 3));
        tb_wait_frames(5);
      end
    end
    tb_end_check();
    tb_require(u_rx.rx_sync_len_seen[2], "sync_len_2");
    tb_require(u_rx.rx_sync_len_seen[3], "sync_len_3");
    tb_require(u_rx.rx_sync_len_seen[4], "sync_len_4");
    tb_require(u_rx.rx_complemented, "complemented_sync");
  endtask

  task automatic run_ff_frame_lengths();
    integer sync_len;
    tb_src_mode = SRC_GAPS;
    tb_src_pct  = 50;
    for (sync_len = 2; sync_len <= 4; sync_len = sync_len + 1) begin
      tb_draw();
      tb_cfg(1'b1, tb_rw(0), sync_len, sync_len + 2, 4, 1'b1, tb_rb(1, 4), 2);
      tb_wait_commits(3);
    end
    // 1,024 words: 1,021 data slots with sync length 2.
    tb_draw();
    tb_cfg(1'b1, tb_rw(0), 2, 1024, 4, 1'b1, 1, 2);
    tb_wait_commits(2);
    tb_draw();
    tb_cfg(1'b1, tb_rw(0), 4, 1024, 4, 1'b0, 3, 2);
    tb_wait_commits(1);
    // Subframe length 1: every frame has ID 0, and its sync complemented.
    tb_draw();
    tb_cfg(1'b1, tb_rw(0), 2, 5, 1, 1'b1, 0, 2);
    tb_wait_commits(4);
    // Subframe length 256: the full ID cycle and its wrap.
    tb_draw();
    tb_cfg(1'b1, tb_rw(0), 2, 4, 256, 1'b1, 2, 2);
    tb_wait_commits(260);
    tb_end_check();
    tb_require(u_rx.rx_min_frames[2], "min_frame_s2");
    tb_require(u_rx.rx_min_frames[3], "min_frame_s3");
    tb_require(u_rx.rx_min_frames[4], "min_frame_s4");
    tb_require(u_rx.rx_max_frames, "frame_1024");
    tb_require(u_rx.rx_sub1_frames, "subframe_len_1");
    tb_require(u_rx.rx_sub256_wraps, "subframe_len_256_wrap");
    tb_require(u_rx.rx_id_wraps, "id_wrap");
  endtask

  // Changes one field to a new value; field 8 changes all of them.
  task automatic tb_change_field(input integer field);
    reg [31:0] value;
    value = tb_word();
    if (field == 0 || field == 8) cfg_sync_pattern = cfg_sync_pattern ^ (value | 32'h1);
    if (field == 1 || field == 8)
      cfg_sync_len = (cfg_sync_len == 3'd4) ? 3'd2 : cfg_sync_len + 3'd1;
    if (field == 2 || field == 8)
      cfg_frame_len = (cfg_frame_len > 11'd12) ? 11'd6 : cfg_frame_len + 11'd3;
    if (field == 3 || field == 8)
      cfg_subframe_len = (cfg_subframe_len > 9'd5) ? 9'd2 : cfg_subframe_len + 9'd2;
    if (field == 4 || field == 8) cfg_sync_complement = !cfg_sync_complement;
    if (field == 5 || field == 8) cfg_fill = cfg_fill ^ (value[15:8] | 8'h01);
    if (field == 6 || field == 8)
      cfg_line_code = {1'b0, cfg_line_code[1:0] + 2'd1 + {1'b0, value[16]}};
    if (field == 7 || field == 8)
      cfg_bit_period = (cfg_bit_period > 16'd5) ? 16'd2 : cfg_bit_period + 16'd1;
    if (field < 8) tb_cov_field[field] = tb_cov_field[field] + 1;
  endtask

  task automatic run_ff_config_change();
    integer field;
    integer when;
    integer due;
    reg     reached;
    tb_src_mode = SRC_GAPS;
    tb_src_pct  = 50;
    tb_draw();
    tb_cfg(1'b1, tb_rw(0), 3, 8, 3, 1'b1, 1, 3);
    tb_wait_frames(1);
    for (field = 0; field <= 8; field = field + 1) begin
      // One clock before the commit edge (seen there), at it (seen at the next frame's), after.
      for (when = 0; when < 3; when = when + 1) begin
        tb_wait_due(4);
        due = u_rx.rx_commit_due;
        tb_wait_edge(due + when - 1, reached);
        if (!reached) tb_fail("tb_commit_edge_passed");
        tb_change_field(field);
        tb_cov_when[when] = tb_cov_when[when] + 1;
        tb_wait_commits(1);
        tb_edges(1 + tb_below(3));
      end
      // Also changed at a random point of a frame.
      tb_edges(tb_below(40));
      tb_change_field(field);
      tb_wait_commits(2);
    end
    tb_end_check();
    for (field = 0; field < 8; field = field + 1) tb_require(tb_cov_field[field], "field_change");
    tb_require(tb_cov_when[0], "change_before_commit");
    tb_require(tb_cov_when[1], "change_at_commit");
    tb_require(tb_cov_when[2], "change_after_commit");
    tb_require(u_rx.rx_code_changes, "code_change_back_to_back");
  endtask

  task automatic run_ff_config_clamp();
    integer step;
    integer clamped_before;
    tb_src_mode = SRC_GAPS;
    tb_src_pct  = 50;
    for (step = 0; step < 26; step = step + 1) begin
      tb_draw();
      tb_cfg(1'b1, tb_rw(0), 3, 9, 4, 1'b1, tb_rb(1, 3), 2 + tb_rb(2, 3));
      case (step)
        0:       cfg_sync_len = 3'd0;
        1:       cfg_sync_len = 3'd1;
        2:       cfg_sync_len = 3'd5;
        3:       cfg_sync_len = 3'd6;
        4:       cfg_sync_len = 3'd7;
        5:       cfg_frame_len = 11'd0;
        6:       cfg_frame_len = 11'd4;
        7:       cfg_frame_len = 11'd1025;
        8:       cfg_frame_len = 11'd2047;
        9: begin
          cfg_sync_len  = 3'd7;
          cfg_frame_len = 11'd5;
        end
        10:      cfg_subframe_len = 9'd0;
        11:      cfg_subframe_len = 9'd257;
        12:      cfg_subframe_len = 9'd511;
        13:      cfg_bit_period = 16'd1;
        14: begin
          cfg_bit_period = 16'd1;
          cfg_line_code  = 3'd1;
        end
        15: begin
          cfg_bit_period = 16'd1;
          cfg_line_code  = 3'd2;
        end
        16: begin
          cfg_bit_period = 16'd1;
          cfg_line_code  = 3'd3;
        end
        17: begin
          cfg_bit_period = 16'd3;
          cfg_line_code  = 3'd3;
        end
        18: begin
          cfg_bit_period = 16'd5;
          cfg_line_code  = 3'd3;
        end
        19: begin
          cfg_bit_period = 16'd7;
          cfg_line_code  = 3'd3;
        end
        20: begin
          // Every field out of range at once.
          cfg_sync_len     = 3'd0;
          cfg_frame_len    = 11'd1;
          cfg_subframe_len = 9'd0;
          cfg_bit_period   = 16'd1;
          cfg_line_code    = 3'd3;
        end
        21: begin
          cfg_sync_len     = 3'd6;
          cfg_frame_len    = 11'd2000;
          cfg_subframe_len = 9'd300;
          cfg_bit_period   = 16'd3;
          cfg_line_code    = 3'd3;
        end
        22:      cfg_frame_len = 11'd5;  // S + 2 exactly with S = 3: legal, not clamped
        23: begin
          // Bi-phase-L at 65,535 runs at 65,536: one minimum frame.
          cfg_sync_len   = 3'd2;
          cfg_frame_len  = 11'd4;
          cfg_bit_period = 16'd65535;
          cfg_line_code  = 3'd3;
        end
        24:      cfg_bit_period = 16'd2;  // legal control
        default: cfg_subframe_len = 9'd256;  // legal control
      endcase
      clamped_before = u_rx.rx_clamped;
      tb_wait_commits(1);
      if (step == 23) cfg_bit_period = 16'd2;
      tb_wait_commits(1);
      tb_wait_frames(1);
      if ((step < 22 || step == 23) && u_rx.rx_clamped == clamped_before) begin
        $display("ERROR: step %0d: no clamped frame", step);
        tb_fail("clamp_flag");
      end
    end
    tb_end_check();
  endtask

  task automatic run_ff_enable();
    integer round;
    integer due;
    integer stops;
    integer end_edge;
    reg     reached;
    tb_src_mode = SRC_GAPS;
    tb_src_pct  = 50;
    tb_draw();
    tb_cfg(1'b1, tb_rw(0), 2, 7, 5, 1'b1, 2, 2);
    tb_wait_frames(1);
    for (round = 0; round < 12; round = round + 1) begin
      if (round % 3 == 0) begin
        tb_draw();
        tb_cfg(1'b1, tb_rw(0), 2 + tb_rb(1, 3), 6 + tb_rb(2, 6), 5, 1'b1, tb_rb(3, 4), 2 + tb_rb(
               4, 3));
      end
      // A pulse of enable low that misses the commit edge does nothing.
      tb_wait_due(8);
      due   = u_rx.rx_commit_due;
      stops = u_rx.rx_enable_stops;
      tb_wait_edge(due - 4 + tb_below(2), reached);
      cfg_enable = 1'b0;
      tb_edge();
      cfg_enable   = 1'b1;
      tb_cov_pulse = tb_cov_pulse + 1;
      tb_wait_commits(1);
      if (u_rx.rx_enable_stops != stops) tb_fail("enable_pulse_stopped");
      // Enable low at the commit edge: the frame completes, then idle, then ID 0 again.
      tb_wait_due(8);
      due = u_rx.rx_commit_due;
      tb_wait_edge(due - 1, reached);
      cfg_enable = 1'b0;
      tb_edge();
      end_edge = u_rx.cu_end;
      case (round % 4)
        // High again at once: seen high at the idle edge itself, three idle clocks.
        0: cfg_enable = 1'b1;
        // High again so that the first edge that sees it is the idle edge.
        1: begin
          tb_wait_edge(end_edge - 1, reached);
          cfg_enable = 1'b1;
        end
        // Low at the idle edge, high one clock later.
        2: begin
          tb_wait_edge(end_edge, reached);
          cfg_enable = 1'b1;
        end
        default: begin
          tb_wait_edge(end_edge + 5 + tb_below(20), reached);
          cfg_enable = 1'b1;
        end
      endcase
      tb_wait_frames(1);
      if (u_rx.rx_enable_stops != stops + 1) tb_fail("enable_low_no_stop");
      tb_wait_frames(1);
      if (round % 4 < 2 && u_rx.rx_last_idle_gap != 3) begin
        $display("ERROR: %0d idle clocks, expected 3", u_rx.rx_last_idle_gap);
        tb_fail("idle_gap");
      end
    end
    tb_end_check();
    if (u_rx.rx_min_idle_gap != 3) tb_fail("min_idle_gap");
    tb_require(u_rx.rx_enable_stops, "enable_low_at_commit");
    tb_require(u_rx.rx_idle_commits, "restart_from_idle");
    tb_require(tb_cov_pulse, "enable_pulse");
  endtask

  task automatic tb_random_cfg(input integer max_period);
    integer        roll;
    reg     [31:0] value;
    roll  = tb_below(100);
    value = tb_word();
    tb_draw();
    tb_cfg(tb_rb(1, 100) < 93 ? 1'b1 : 1'b0, tb_rw(0), 2 + tb_rb(2, 3), 4 + tb_rb(3, 40), 1 + tb_rb(
           4, 9), value[0], tb_rb(5, 8), 2 + tb_below(max_period - 1));
    // Now and then out of range, the longest frame or a longer period.
    value = tb_word();
    if (roll < 5) cfg_sync_len = value[2:0];
    else if (roll < 10) cfg_frame_len = value[10:0];
    else if (roll < 12) cfg_frame_len = 11'd1024;
    else if (roll < 16) cfg_subframe_len = value[8:0];
    else if (roll < 20) cfg_bit_period = 16'd1;
    else if (roll < 24) cfg_bit_period = 16'd9 + {11'd0, value[4:0]} + {12'd0, value[8:5]};
    else if (roll < 30) cfg_subframe_len = 9'd1;
  endtask

  task automatic run_ff_reset();
    integer round;
    tb_src_mode = SRC_GAPS;
    for (round = 0; round < 70; round = round + 1) begin
      tb_src_pct = tb_below(100);
      tb_random_cfg(5);
      if (cfg_frame_len > 11'd60) cfg_frame_len = 11'd60;
      if (round % 10 == 9) cfg_enable = 1'b0;
      else cfg_enable = 1'b1;
      tb_edges(tb_below(8 * 2 * 40));
      tb_reset_pulse((round % 5 == 4) ? 0 : 1 + tb_below(4));
      // A frame after the reset, so that restart, ID 0 and counters from 0 are checked.
      if (round % 4 == 0) begin
        cfg_enable = 1'b1;
        tb_wait_frames(2);
      end
    end
    cfg_enable = 1'b1;
    tb_wait_frames(3);
    tb_end_check();
    $display("INFO: %0d resets, %0d within one clock", u_rx.rx_resets, tb_cov_short_reset);
    tb_require(u_rx.rx_reset_in_slot[0], "reset_in_sync");
    tb_require(u_rx.rx_reset_in_slot[1], "reset_in_id");
    tb_require(u_rx.rx_reset_in_slot[2], "reset_in_data");
    tb_require(u_rx.rx_reset_in_slot[3], "reset_idle");
    tb_require(u_rx.rx_data_lost, "byte_lost_in_reset");
    tb_require(tb_cov_short_reset, "reset_within_clock");
  endtask

  task automatic run_ff_random();
    integer round;
    tb_src_mode = SRC_GAPS;
    for (round = 0; round < 400; round = round + 1) begin
      tb_src_pct = tb_below(100);
      if (tb_below(10) == 0) tb_src_mode = SRC_ALWAYS;
      else if (tb_below(10) == 0) tb_src_mode = SRC_NEVER;
      else tb_src_mode = SRC_GAPS;
      tb_random_cfg(6);
      // Settings change at a random clock of the frame, also across its commit edge.
      tb_edges(tb_below(600));
    end
    // frames_sent saturates at 65,535: short frames at P = 2, back to back, 4.2 million clocks.
    // Only in the Verilator runs (ff_random, ff_xinit): in Icarus this phase alone takes minutes.
`ifdef VERILATOR
    tb_draw();
    tb_cfg(1'b1, tb_rw(0), 2, 4, 7, 1'b1, 0, 2);
    tb_src_mode = SRC_GAPS;
    tb_src_pct  = 50;
    while (!(u_rx.rx_sent_saturated >= 2)) tb_edge();
`endif
    tb_end_check();
    tb_require(u_rx.rx_code_changes, "code_change_back_to_back");
`ifdef VERILATOR
    tb_require(u_rx.rx_sent_saturated, "frames_sent_saturated");
`else
    $display("INFO: frames_sent saturation not run in this simulator (Verilator runs only)");
`endif
    tb_require(u_rx.rx_frames_cp[4] + u_rx.rx_frames_cp[9] + u_rx.rx_frames_cp[14],
               "odd_period_nrz");
    tb_require(u_rx.rx_clamped, "clamped");
    for (int code = 0; code < 7; code++)
      tb_require(u_rx.rx_frames_code[code], $sformatf("random_code%0d", code));
    tb_require(u_rx.rx_code7_frames, "random_code7_clamped");
    tb_require(u_rx.rx_rnrz_resumed, "rnrz_after_other_code");
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    rst_n               = 1'b0;
    in_valid            = 1'b0;
    in_data             = 8'h00;
    cfg_enable          = 1'b0;
    cfg_sync_pattern    = 32'h0;
    cfg_sync_len        = 3'd2;
    cfg_frame_len       = 11'd4;
    cfg_subframe_len    = 9'd1;
    cfg_sync_complement = 1'b0;
    cfg_fill            = 8'h00;
    cfg_line_code       = 3'd0;
    cfg_bit_period      = 16'd2;
    tb_finished         = 1'b0;
    tb_cycle            = 0;
    tb_src_mode         = SRC_NEVER;
    tb_src_pct          = 0;
    tb_src_index        = 0;
    tb_src_taken        = 0;
    tb_src_waits        = 0;
    tb_cap_armed        = 1'b0;
    tb_cap_count        = 0;
    tb_cap_line         = 32'd0;
    tb_cells_armed      = 1'b0;
    tb_cells_count      = 0;
    tb_cells_line       = 24'd0;
    tb_cov_pulse        = 0;
    tb_cov_short_reset  = 0;
    for (int i = 0; i < 8; i++) tb_cov_field[i] = 0;
    for (int i = 0; i < 3; i++) tb_cov_when[i] = 0;
    tb_cycle_limit = 100000;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    // Fixed default seed per test; ff_xinit repeats ff_random's stimulus.
    if (tb_test == "ff_line_codes") begin
      tb_seed        = 21;
      tb_cycle_limit = 9500000;
    end else if (tb_test == "ff_line_codes_new") begin
      tb_seed        = 30;
      tb_cycle_limit = 8000000;
    end else if (tb_test == "ff_input_gaps") begin
      tb_seed        = 22;
      tb_cycle_limit = 100000;
    end else if (tb_test == "ff_sync_lengths") begin
      tb_seed        = 23;
      tb_cycle_limit = 100000;
    end else if (tb_test == "ff_frame_lengths") begin
      tb_seed        = 24;
      tb_cycle_limit = 200000;
    end else if (tb_test == "ff_config_change") begin
      tb_seed        = 25;
      tb_cycle_limit = 200000;
    end else if (tb_test == "ff_config_clamp") begin
      tb_seed        = 26;
      tb_cycle_limit = 2600000;
    end else if (tb_test == "ff_enable") begin
      tb_seed        = 27;
      tb_cycle_limit = 100000;
    end else if (tb_test == "ff_reset") begin
      tb_seed        = 28;
      tb_cycle_limit = 300000;
    end else if (tb_test == "ff_random" || tb_test == "ff_xinit") begin
      tb_seed        = 29;
      tb_cycle_limit = 6000000;
    end else begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d", tb_test, tb_seed);
    tb_rng     = tb_next(tb_seed ^ 32'h1234_5678);
    tb_src_rng = tb_next(tb_seed ^ 32'h0bad_cafe);

    // Power-on reset: low for five edges, released between edges.
    repeat (5) tb_edge();
    #3;
    rst_n = 1'b1;

    if (tb_test == "ff_line_codes") run_ff_line_codes();
    else if (tb_test == "ff_line_codes_new") run_ff_line_codes_new();
    else if (tb_test == "ff_input_gaps") run_ff_input_gaps();
    else if (tb_test == "ff_sync_lengths") run_ff_sync_lengths();
    else if (tb_test == "ff_frame_lengths") run_ff_frame_lengths();
    else if (tb_test == "ff_config_change") run_ff_config_change();
    else if (tb_test == "ff_config_clamp") run_ff_config_clamp();
    else if (tb_test == "ff_enable") run_ff_enable();
    else if (tb_test == "ff_reset") run_ff_reset();
    else if (tb_test == "ff_random" || tb_test == "ff_xinit") run_ff_random();
    else tb_fail("unknown_test");
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
