// tb_sys_bitsync.sv: fast_frame_formatter's line alone through pcm_bit_sync into pcm_frame_sync
// (out_clk to pcm_clk, out_data to pcm_data, NRZ-L there; no bit clock passed), in all seven line
// codes, the bit synchronizer programmed at the formatter's rate and up to 1 % off it. Every data
// byte the formatter takes must come out of the frame synchronizer, once locked, in its frame and
// slot, in order. +test=sys_bitsync, +seed=<n>.
module tb_sys_bitsync;
  // Real arithmetic on the increment is intended.
  /* verilator lint_off REALCVT */

  localparam integer FRAME_RING = 64;
  localparam integer MAX_WORDS = 1024;
  localparam integer ROUND_FRAMES = 30;
  localparam [7:0] FILL = 8'h5A;
  // Bit synchronizer settings of its specification's test plan.
  localparam [3:0] KP_DEFAULT = 4'd3;
  localparam [3:0] KI_DEFAULT = 4'd8;
  localparam [1:0] WINDOW_DEFAULT = 2'd1;
  localparam [7:0] LOCK_COUNT_DEFAULT = 8'd26;
  localparam [7:0] UNLOCK_COUNT_DEFAULT = 8'd16;
  localparam [7:0] DROPOUT_DEFAULT = 8'd128;
  // Its lock target: within 256 bit times of the first bit.
  localparam integer BS_LOCK_BITS = 256;
`ifdef VERILATOR
  localparam integer FULL_SET = 1;
`else
  localparam integer FULL_SET = 0;
`endif

  // ---------------------------------------------------------------- ports
  reg         clk;
  reg         rst_n;
  reg         in_valid;
  wire        in_ready;
  reg  [ 7:0] in_data;
  reg         ff_enable;
  reg  [31:0] pattern;
  reg  [ 2:0] sync_len;
  reg  [10:0] frame_len;
  reg  [ 8:0] subframe_len;
  reg  [ 2:0] line_code;
  reg  [15:0] bit_period;
  wire        line_out;
  wire        ff_bit_clk;
  wire        ff_bit_strobe;
  wire        frame_start;
  wire [ 7:0] frame_id;
  wire        frame_clamped;
  wire [ 9:0] fill_count;
  wire [15:0] frames_sent;
  reg  [31:0] bs_inc;
  wire        bs_strobe;
  wire        bs_bit;
  wire        bs_clk;
  wire        bs_data;
  wire        bs_lock;
  wire [15:0] bs_lock_losses;
  wire [31:0] bs_freq_offset;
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

  fast_frame_formatter u_formatter (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_valid           (in_valid),
      .in_ready           (in_ready),
      .in_data            (in_data),
      .cfg_enable         (ff_enable),
      .cfg_sync_pattern   (pattern),
      .cfg_sync_len       (sync_len),
      .cfg_frame_len      (frame_len),
      .cfg_subframe_len   (subframe_len),
      .cfg_sync_complement(1'b0),
      .cfg_fill           (FILL),
      .cfg_line_code      (line_code),
      .cfg_bit_period     (bit_period),
      .line_out           (line_out),
      .bit_clk            (ff_bit_clk),
      .bit_strobe         (ff_bit_strobe),
      .frame_start        (frame_start),
      .frame_id           (frame_id),
      .frame_clamped      (frame_clamped),
      .fill_count         (fill_count),
      .frames_sent        (frames_sent)
  );

  // The line only: the formatter's bit clock goes nowhere.
  pcm_bit_sync u_bit_sync (
      .clk             (clk),
      .rst_n           (rst_n),
      .line_in         (line_out),
      .restart         (1'b0),
      .cfg_line_code   (line_code),
      .cfg_nco_inc     (bs_inc),
      .cfg_kp_shift    (KP_DEFAULT),
      .cfg_ki_shift    (KI_DEFAULT),
      .cfg_lock_window (WINDOW_DEFAULT),
      .cfg_lock_count  (LOCK_COUNT_DEFAULT),
      .cfg_unlock_count(UNLOCK_COUNT_DEFAULT),
      .cfg_dropout_bits(DROPOUT_DEFAULT),
      .out_strobe      (bs_strobe),
      .out_bit         (bs_bit),
      .out_clk         (bs_clk),
      .out_data        (bs_data),
      .stat_lock       (bs_lock),
      .stat_lock_losses(bs_lock_losses),
      .stat_freq_offset(bs_freq_offset)
  );

  pcm_frame_sync u_sync (
      .clk                (clk),
      .rst_n              (rst_n),
      .pcm_clk            (bs_clk),
      .pcm_data           (bs_data),
      .restart            (1'b0),
      .cfg_sync_pattern   (pattern),
      .cfg_sync_len       (sync_len),
      .cfg_frame_len      (frame_len),
      .cfg_search_tol     (3'd0),
      .cfg_check_tol      (3'd0),
      .cfg_lock_tol       (3'd1),
      .cfg_check_frames   (3'd3),
      .cfg_flywheel_frames(4'd3),
      .cfg_polarity       (2'd0),
      .cfg_line_code      (3'd0),
      .cfg_slip_window    (1'b0),
      .cfg_sf_mode        (2'd1),
      .cfg_sf_id_pos      ({7'd0, sync_len}),
      .cfg_subframe_len   (subframe_len),
      .cfg_sf_check_frames(3'd3),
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

  // ---------------------------------------------------------------- testbench state
  string         tb_test;
  integer        tb_seed;
  integer        tb_cycle;
  integer        tb_cycle_limit;
  reg            tb_finished;
  reg     [31:0] tb_rng;
  reg     [31:0] tb_src_rng;
  // Source: the next byte, never the fill byte; percent of slots offered.
  reg     [ 7:0] tb_src_next;
  integer        tb_src_pct;
  integer        tb_src_gap;
  // Formatter side: each frame's ID and every data slot (byte or fill) as sent.
  integer        tb_ff_frames;
  integer        tb_ff_slot;
  reg     [ 7:0] tb_ff_id            [0:FRAME_RING-1];
  reg     [ 7:0] tb_ff_word          [0:FRAME_RING-1] [0:MAX_WORDS-1];
  reg            tb_ff_fill          [0:FRAME_RING-1] [0:MAX_WORDS-1];
  integer        tb_ff_taken;
  // Bit synchronizer: the cycle of its lock, the cycle the line started.
  integer        tb_bs_lock_cycle;
  integer        tb_line_cycle;
  // Frame synchronizer side: the formatter frame being delivered, bytes checked.
  integer        tb_rx_frame;
  integer        tb_rx_prev_frame;
  integer        tb_rx_bytes;
  integer        tb_rx_frames;
  integer        tb_rx_fill;
  integer        tb_first_lock_frame;
  integer        tb_total_bytes;
  integer        tb_total_frames;
  integer        tb_rounds;
  integer        tb_s;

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

  // ---------------------------------------------------------------- clock and watchdog
  initial clk = 1'b0;
  always #10 clk = ~clk;

  always @(posedge clk) begin
    tb_cycle = tb_cycle + 1;
    if (tb_cycle > tb_cycle_limit && !tb_finished) begin
      $display("ERROR: cycle %0d: test cycle limit %0d reached", tb_cycle, tb_cycle_limit);
      tb_fail("watchdog");
    end
  end

  always @(posedge clk) if (rst_n && bs_lock && tb_bs_lock_cycle < 0) tb_bs_lock_cycle = tb_cycle;

  // ---------------------------------------------------------------- source
  // Offers the next byte after a gap: none mostly, sometimes longer than a word, so that some
  // slots get fill. The byte and in_valid hold until taken.
  always @(posedge clk) begin : source
    reg [31:0] draw;
    if (!rst_n) begin
      in_valid <= 1'b0;
      tb_src_gap = 0;
    end else if (in_valid && in_ready) begin
      in_valid <= 1'b0;
      tb_src_next = (tb_src_next + 8'd1 == FILL) ? tb_src_next + 8'd2 : tb_src_next + 8'd1;
      tb_src_rng = tb_next(tb_src_rng);
      draw = tb_src_rng;
      tb_src_gap  = ({1'b0, draw[30:0]} % 100 < tb_src_pct) ? 0 :
          {24'd0, draw[31:24]} % (24 * {16'd0, bit_period});
    end else if (!in_valid) begin
      if (tb_src_gap > 0) begin
        tb_src_gap = tb_src_gap - 1;
      end else begin
        in_valid <= 1'b1;
        in_data  <= tb_src_next;
      end
    end
  end

  // ---------------------------------------------------------------- formatter monitor
  // frame_start and in_ready as they stand before each edge: a new frame's record, then its
  // data slots in the order the handshakes decide them (slot S + 1 first).
  always @(posedge clk) begin : ff_monitor
    integer slot;
    if (rst_n) begin
      if (frame_start) begin
        tb_ff_frames                      = tb_ff_frames + 1;
        tb_ff_id[tb_ff_frames%FRAME_RING] = frame_id;
        tb_ff_slot                        = 0;
      end
      if (in_ready) begin
        slot = tb_s + 1 + tb_ff_slot;
        if (tb_ff_frames < 1 || slot >= MAX_WORDS) tb_fail("ff_slot_outside_frame");
        tb_ff_fill[tb_ff_frames%FRAME_RING][slot] = !in_valid;
        tb_ff_word[tb_ff_frames%FRAME_RING][slot] = in_valid ? in_data : FILL;
        if (in_valid) tb_ff_taken = tb_ff_taken + 1;
        tb_ff_slot = tb_ff_slot + 1;
      end
    end
  end

  // ---------------------------------------------------------------- frame synchronizer monitor
  // Word 0 of a delivered frame belongs to the formatter frame started last: it comes out 8S + 8
  // bits after that frame's start, plus the bit synchronizer's delay of a few bits, before the
  // next one starts (a frame is S + 2 words at least).
  always @(posedge clk) begin : rx_monitor
    reg     [7:0] expected;
    reg     [7:0] sync_word;
    integer       k;
    if (rst_n && out_valid) begin
      k = {22'd0, out_word_index};
      if (k == 0) begin
        tb_rx_prev_frame = tb_rx_frame;
        tb_rx_frame      = tb_ff_frames;
        tb_rx_frames     = tb_rx_frames + 1;
        if (tb_first_lock_frame < 0) tb_first_lock_frame = tb_rx_frame;
        if (out_frame_num != 16'd0 && tb_rx_frame != tb_rx_prev_frame + 1) begin
          $display("ERROR: cycle %0d: delivered frame %0d follows %0d: a frame was lost", tb_cycle,
                   tb_rx_frame, tb_rx_prev_frame);
          tb_fail("frame_lost");
        end
        if (!out_sync_found || out_sync_errors != 6'd0) begin
          $display("ERROR: cycle %0d: frame %0d: sync found %b with %0d errors on a clean line",
                   tb_cycle, tb_rx_frame, out_sync_found, out_sync_errors);
          tb_fail("sync_not_clean");
        end
      end
      if (k < tb_s) begin
        sync_word = pattern[8*(tb_s-1-k)+:8];
        if (out_word != sync_word) begin
          $display("ERROR: cycle %0d: sync word %0d %h, pattern %h", tb_cycle, k, out_word,
                   sync_word);
          tb_fail("sync_word");
        end
      end else if (k == tb_s) begin
        if (out_word != tb_ff_id[tb_rx_frame%FRAME_RING]) begin
          $display("ERROR: cycle %0d: ID word %h, formatter sent %h", tb_cycle, out_word,
                   tb_ff_id[tb_rx_frame%FRAME_RING]);
          tb_fail("id_word");
        end
      end else begin
        expected = tb_ff_word[tb_rx_frame%FRAME_RING][k];
        if (out_word != expected) begin
          $display("ERROR: cycle %0d: frame %0d slot %0d: %h, formatter sent %h (%s)", tb_cycle,
                   tb_rx_frame, k, out_word, expected,
                   tb_ff_fill[tb_rx_frame%FRAME_RING][k] ? "fill" : "data");
          tb_fail("data_mismatch");
        end
        if (tb_ff_fill[tb_rx_frame%FRAME_RING][k]) tb_rx_fill = tb_rx_fill + 1;
        else tb_rx_bytes = tb_rx_bytes + 1;
      end
    end
  end

  // ---------------------------------------------------------------- rounds
  // The bit synchronizer programmed at the formatter's rate times (1 + offset).
  task automatic run_round(input integer code, input integer period, input real offset,
                           input integer sync_words, input integer words, input integer sub_len);
    integer frame_bits;
    integer lock_frames;
    real    inc_real;
    // Every block from reset, so that the formatter's first frame has ID 0.
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    tb_s = sync_words;
    line_code = code[2:0];
    bit_period = period[15:0];
    sync_len = sync_words[2:0];
    frame_len = words[10:0];
    subframe_len = sub_len[8:0];
    pattern      = (sync_words == 2) ? 32'h0000_EB90 :
        ((sync_words == 3) ? 32'h00FA_F320 : 32'hFE6B_2840);
    inc_real = 4294967296.0 / $itor(period) * (1.0 + offset) + 0.5;
    bs_inc = $rtoi(inc_real);
    tb_ff_frames = 0;
    tb_ff_slot = 0;
    tb_ff_taken = 0;
    tb_rx_frame = -1;
    tb_rx_prev_frame = -1;
    tb_rx_bytes = 0;
    tb_rx_frames = 0;
    tb_rx_fill = 0;
    tb_first_lock_frame = -1;
    tb_bs_lock_cycle = -1;
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    ff_enable     = 1'b1;
    tb_line_cycle = tb_cycle;
    while (tb_ff_frames < ROUND_FRAMES && !tb_finished) @(negedge clk);
    // The frames in flight come out before the end of the next one.
    while (tb_ff_frames < ROUND_FRAMES + 1 && !tb_finished) @(negedge clk);
    repeat (16 * period) @(negedge clk);
    ff_enable   = 1'b0;
    // Frames within which the frame synchronizer must deliver: the bit synchronizer's lock
    // target, then the frame synchronizer's check frames, plus one, plus the frame in progress.
    frame_bits  = 8 * words;
    lock_frames = (BS_LOCK_BITS + frame_bits - 1) / frame_bits + 3 + 2;
    $display(
        "PERF sys_bitsync code=%0d P=%0d offset=%0.2f%% S=%0d N=%0d bs_lock_bits=%0d first_delivered_frame=%0d (limit %0d) frames=%0d/%0d data_bytes=%0d fill=%0d bs_losses=%0d fs_losses=%0d freq_term=%0.3f%%",
        code, period, offset * 100.0, sync_words, words,
        (tb_bs_lock_cycle - tb_line_cycle) / period, tb_first_lock_frame, lock_frames,
        tb_rx_frames, tb_ff_frames, tb_rx_bytes, tb_rx_fill, bs_lock_losses, stat_lock_losses,
        $itor($signed(bs_freq_offset)) / $itor(bs_inc) * 100.0);
    if (tb_bs_lock_cycle < 0 || (tb_bs_lock_cycle - tb_line_cycle) / period > BS_LOCK_BITS + 8)
      tb_fail("bit_sync_no_lock_in_time");
    if (tb_first_lock_frame < 0 || tb_first_lock_frame > lock_frames) tb_fail("no_lock_in_time");
    // Every frame from the first delivered one on came out, the last perhaps in part.
    if (tb_rx_frames < tb_ff_frames - tb_first_lock_frame) tb_fail("frames_missing");
    if (tb_rx_bytes == 0) tb_fail("no_data_checked");
    if (stat_lock_losses != 16'd0) tb_fail("frame_lock_lost");
    if (bs_lock_losses != 16'd0 || !bs_lock) tb_fail("bit_lock_lost");
    tb_total_bytes  = tb_total_bytes + tb_rx_bytes;
    tb_total_frames = tb_total_frames + tb_rx_frames;
    tb_rounds       = tb_rounds + 1;
  endtask

  // Every code at its fastest rate or a slower one, the bit synchronizer at 0, +1 % and -1 %
  // (Icarus: one offset per code, in turn).
  task automatic run_sys_bitsync();
    integer code;
    integer pick;
    integer period;
    integer sync_words;
    real    offset;
    for (code = 0; code < 7; code = code + 1) begin
      for (pick = 0; pick < 3; pick = pick + 1) begin
        if (FULL_SET != 0 || pick == code % 3) begin
          offset = (pick == 0) ? 0.0 : ((pick == 1) ? 0.01 : -0.01);
          // The increment's clamp is the code's fastest rate: programmed faster than the
          // formatter only below it.
          if (code >= 3 && code <= 5) period = ((pick == 1) ? 18 : 16) + 2 * tb_below(3);
          else period = ((pick == 1) ? 9 : 8) + tb_below(6);
          sync_words = 2 + tb_below(3);
          run_round(code, period, offset, sync_words, sync_words + 2 + tb_below(20), 2 + tb_below(6
                    ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------- main
  initial begin : main
    tb_finished      = 1'b0;
    tb_cycle         = 0;
    tb_cycle_limit   = 6000000;
    rst_n            = 1'b0;
    in_valid         = 1'b0;
    in_data          = 8'd0;
    ff_enable        = 1'b0;
    pattern          = 32'h0000_EB90;
    sync_len         = 3'd2;
    frame_len        = 11'd16;
    subframe_len     = 9'd4;
    line_code        = 3'd0;
    bit_period       = 16'd8;
    bs_inc           = 32'h2000_0000;
    tb_src_next      = 8'd0;
    tb_src_pct       = 80;
    tb_ff_frames     = 0;
    tb_ff_slot       = 0;
    tb_s             = 2;
    tb_rx_frame      = -1;
    tb_bs_lock_cycle = -1;
    tb_line_cycle    = 0;
    tb_total_bytes   = 0;
    tb_total_frames  = 0;
    tb_rounds        = 0;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    if (tb_test != "sys_bitsync") begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    tb_seed = 67;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d", tb_test, tb_seed);
    if (FULL_SET == 0)
      $display("INFO: Icarus runs one bit synchronizer offset per code (Verilator all three)");
    tb_rng     = tb_next(tb_seed ^ 32'h1234_5678);
    tb_src_rng = tb_next(tb_seed ^ 32'h0bad_cafe);
    repeat (4) @(negedge clk);
    run_sys_bitsync();
    if (!tb_finished) begin
      $display("INFO: %0d rounds, %0d frames and %0d data bytes checked", tb_rounds,
               tb_total_frames, tb_total_bytes);
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
