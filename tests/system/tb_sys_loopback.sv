// tb_sys_loopback.sv: fast_frame_formatter into pcm_frame_sync (line_out to pcm_data, bit_clk
// to pcm_clk), NRZ-L, NRZ-M and NRZ-S at bit periods of 5 clocks and more, sync 2 to 4 words,
// subframe by ID word or by complemented sync, bit errors injected into the line's syncs.
// Every data byte the formatter takes must come out of the synchronizer, once it is locked, in
// its frame and slot, in order. +test=sys_loopback, +seed=<n>.
module tb_sys_loopback;

  localparam integer FRAME_RING = 64;
  localparam integer MAX_WORDS = 1024;
  // Frames sent per round, and the frames from the first sync within which lock must come
  // (the check frames, plus one, plus the frames an error may cost).
  localparam integer ROUND_FRAMES = 40;
  localparam integer LOCK_FRAMES = 8;
  localparam [7:0] FILL = 8'h5A;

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
  reg         sync_complement;
  reg  [ 2:0] line_code;
  reg  [15:0] bit_period;
  wire        line_out;
  wire        bit_clk;
  wire        bit_strobe;
  wire        frame_start;
  wire [ 7:0] frame_id;
  wire        frame_clamped;
  wire [ 9:0] fill_count;
  wire [15:0] frames_sent;
  reg         tb_flip;
  wire        pcm_data;
  reg         restart;
  reg  [ 2:0] search_tol;
  reg  [ 2:0] check_tol;
  reg  [ 2:0] lock_tol;
  reg  [ 1:0] sf_mode;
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
      .cfg_sync_complement(sync_complement),
      .cfg_fill           (FILL),
      .cfg_line_code      (line_code),
      .cfg_bit_period     (bit_period),
      .line_out           (line_out),
      .bit_clk            (bit_clk),
      .bit_strobe         (bit_strobe),
      .frame_start        (frame_start),
      .frame_id           (frame_id),
      .frame_clamped      (frame_clamped),
      .fill_count         (fill_count),
      .frames_sent        (frames_sent)
  );

  // The channel: the line, with the cells the injector picks inverted.
  assign pcm_data = line_out ^ tb_flip;

  pcm_frame_sync u_sync (
      .clk                (clk),
      .rst_n              (rst_n),
      .pcm_clk            (bit_clk),
      .pcm_data           (pcm_data),
      .restart            (restart),
      .cfg_sync_pattern   (pattern),
      .cfg_sync_len       (sync_len),
      .cfg_frame_len      (frame_len),
      .cfg_search_tol     (search_tol),
      .cfg_check_tol      (check_tol),
      .cfg_lock_tol       (lock_tol),
      .cfg_check_frames   (3'd3),
      .cfg_flywheel_frames(4'd3),
      .cfg_polarity       (2'd0),
      .cfg_line_code      (line_code),
      .cfg_slip_window    (1'b0),
      .cfg_sf_mode        (sf_mode),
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
  reg     [31:0] tb_err_rng;
  // Source: the next byte, never the fill byte; percent of slots offered.
  reg     [ 7:0] tb_src_next;
  integer        tb_src_pct;
  integer        tb_src_gap;
  // Formatter side: each frame's ID, sync form and every data slot (byte or fill) as sent.
  integer        tb_ff_frames;
  integer        tb_ff_slot;
  reg     [ 7:0] tb_ff_id            [0:FRAME_RING-1];
  reg     [ 7:0] tb_ff_word          [0:FRAME_RING-1] [0:MAX_WORDS-1];
  reg            tb_ff_fill          [0:FRAME_RING-1] [0:MAX_WORDS-1];
  integer        tb_ff_taken;
  // Injector: the cell within the frame, flips planned for this frame, errors knob.
  integer        tb_cell;
  integer        tb_flips_left;
  integer        tb_err_pct;
  integer        tb_bad_pct;
  reg            tb_flip_cell        [          0:31];
  // Synchronizer side: the formatter frame being delivered, bytes checked, lock seen.
  integer        tb_rx_frame;
  integer        tb_rx_prev_frame;
  integer        tb_rx_bytes;
  integer        tb_rx_frames;
  integer        tb_rx_fill;
  integer        tb_rx_flywheel;
  integer        tb_rx_errored;
  integer        tb_first_lock_frame;
  integer        tb_first_sync_frame;
  integer        tb_round_bytes;
  integer        tb_total_bytes;
  integer        tb_total_frames;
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

  function integer tb_err_below(input integer limit);
    tb_err_rng = tb_next(tb_err_rng);
    if (limit < 1) tb_err_below = 0;
    else tb_err_below = {1'b0, tb_err_rng[30:0]} % limit;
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

  // ---------------------------------------------------------------- source
  // Offers a byte in a share of the data slots; the byte and in_valid hold until taken.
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

  // ---------------------------------------------------------------- error injector
  // Each cell is counted at its bit_strobe, seen one edge after the cell starts; its flip is
  // applied from there to the next cell's, around the rising edge of bit_clk the receiver
  // samples on (H >= 2 clocks into the cell). Only sync cells but the last are flipped, so that
  // a flip decoded in NRZ-M or NRZ-S (two bit errors) stays inside the sync.
  always @(posedge clk) begin : injector
    integer i;
    integer pick;
    integer count;
    if (!rst_n) begin
      tb_flip <= 1'b0;
      tb_cell = 0;
    end else if (bit_strobe) begin
      if (frame_start) begin
        tb_cell = 0;
        for (i = 0; i < 32; i = i + 1) tb_flip_cell[i] = 1'b0;
        count = 0;
        if (tb_err_below(100) < tb_bad_pct) count = 8 * tb_s - 1;
        else if (tb_err_below(100) < tb_err_pct) count = 1;
        for (i = 0; i < count; i = i + 1) begin
          pick               = tb_err_below(8 * tb_s - 1);
          tb_flip_cell[pick] = 1'b1;
        end
      end else begin
        tb_cell = tb_cell + 1;
      end
      tb_flip <= (tb_cell < 8 * tb_s - 1) ? tb_flip_cell[tb_cell] : 1'b0;
    end
  end

  // ---------------------------------------------------------------- synchronizer monitor
  // Word 0 of a delivered frame belongs to the formatter frame started last: it comes out 8S + 8
  // bits after that frame's start, before the next one starts (a frame is S + 2 words at least).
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
        if (!out_sync_found) tb_rx_flywheel = tb_rx_flywheel + 1;
        else if (out_sync_errors != 6'd0) tb_rx_errored = tb_rx_errored + 1;
        if (tb_first_lock_frame < 0) tb_first_lock_frame = tb_rx_frame;
        if (out_frame_num != 16'd0 && tb_rx_frame != tb_rx_prev_frame + 1) begin
          $display("ERROR: cycle %0d: delivered frame %0d follows %0d: a frame was lost", tb_cycle,
                   tb_rx_frame, tb_rx_prev_frame);
          tb_fail("frame_lost");
        end
        if (tb_ff_frames - tb_rx_frame >= FRAME_RING) tb_fail("frame_ring_overrun");
      end
      if (k < tb_s) begin
        sync_word = pattern[8*(tb_s-1-k)+:8];
        if (out_sync_found && out_word != sync_word && out_word != ~sync_word &&
            out_sync_errors == 6'd0) begin
          $display("ERROR: cycle %0d: sync word %0d %h of a clean sync, pattern %h", tb_cycle, k,
                   out_word, sync_word);
          tb_fail("sync_word");
        end
      end else if (k == tb_s) begin
        if (out_word != tb_ff_id[tb_rx_frame%FRAME_RING]) begin
          $display("ERROR: cycle %0d: ID word %h, formatter sent %h", tb_cycle, out_word,
                   tb_ff_id[tb_rx_frame%FRAME_RING]);
          tb_fail("id_word");
        end
        if (out_sf_lock && out_sf_index != tb_ff_id[tb_rx_frame%FRAME_RING]) begin
          $display("ERROR: cycle %0d: subframe index %0d in lock, frame ID %0d", tb_cycle,
                   out_sf_index, tb_ff_id[tb_rx_frame%FRAME_RING]);
          tb_fail("sf_index");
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
  task automatic run_round(input integer code, input integer period, input integer sync_words,
                           input integer words, input reg comp, input integer sub_len);
    integer frames_at_lock;
    // Both blocks from reset, so that the formatter's first frame has ID 0.
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    tb_s = sync_words;
    line_code = {1'b0, code[1:0]};
    bit_period = period[15:0];
    sync_len = sync_words[2:0];
    frame_len = words[10:0];
    subframe_len = sub_len[8:0];
    sync_complement = comp;
    sf_mode = comp ? 2'd2 : 2'd1;
    pattern         = (sync_words == 2) ? 32'h0000_EB90 :
        ((sync_words == 3) ? 32'h00FA_F320 : 32'hFE6B_2840);
    search_tol = 3'd2;
    check_tol = 3'd2;
    lock_tol = 3'd3;
    tb_ff_frames = 0;
    tb_ff_slot = 0;
    tb_ff_taken = 0;
    tb_rx_frame = -1;
    tb_rx_prev_frame = -1;
    tb_rx_bytes = 0;
    tb_rx_frames = 0;
    tb_rx_fill = 0;
    tb_rx_flywheel = 0;
    tb_rx_errored = 0;
    tb_first_lock_frame = -1;
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    ff_enable = 1'b1;
    while (tb_ff_frames < ROUND_FRAMES && !tb_finished) @(negedge clk);
    // The frames in flight come out before the end of the next one.
    frames_at_lock = tb_ff_frames;
    while (tb_ff_frames < frames_at_lock + 1 && !tb_finished) @(negedge clk);
    repeat (16 * period) @(negedge clk);
    ff_enable = 1'b0;
    $display(
        "PERF sys_loopback code=%0d P=%0d S=%0d N=%0d comp=%0d M=%0d first_delivered_frame=%0d (limit %0d) frames=%0d/%0d errored_syncs=%0d flywheel=%0d data_bytes=%0d fill=%0d losses=%0d sf_lock=%b",
        code, period, sync_words, words, comp, sub_len, tb_first_lock_frame, LOCK_FRAMES,
        tb_rx_frames, tb_ff_frames, tb_rx_errored, tb_rx_flywheel, tb_rx_bytes, tb_rx_fill,
        stat_lock_losses, stat_sf_lock);
    if (tb_first_lock_frame < 0 || tb_first_lock_frame > LOCK_FRAMES) tb_fail("no_lock_in_time");
    // Every frame from the first delivered one on came out, the last perhaps in part.
    if (tb_rx_frames < tb_ff_frames - tb_first_lock_frame) tb_fail("frames_missing");
    if (tb_rx_bytes == 0) tb_fail("no_data_checked");
    if (stat_lock_losses != 16'd0) tb_fail("lock_lost");
    if (!stat_sf_lock && sub_len <= 8) tb_fail("no_subframe_lock");
    tb_total_bytes  = tb_total_bytes + tb_rx_bytes;
    tb_total_frames = tb_total_frames + tb_rx_frames;
  endtask

  task automatic run_sys_loopback();
    integer code;
    integer round;
    integer period;
    integer sync_words;
    for (round = 0; round < 9; round = round + 1) begin
      code       = round % 3;
      period     = (round < 3) ? 5 : ((round < 6) ? 6 + tb_below(4) : 10 + tb_below(20));
      sync_words = 2 + (round % 3 + round / 3) % 3;
      tb_err_pct = 20;
      tb_bad_pct = 5;
      run_round(code, period, sync_words, sync_words + 2 + tb_below(20), round[0], 2 + tb_below(6));
    end
  endtask

  // ---------------------------------------------------------------- main
  initial begin : main
    tb_finished     = 1'b0;
    tb_cycle        = 0;
    tb_cycle_limit  = 1500000;
    rst_n           = 1'b0;
    restart         = 1'b0;
    in_valid        = 1'b0;
    in_data         = 8'd0;
    ff_enable       = 1'b0;
    pattern         = 32'h0000_EB90;
    sync_len        = 3'd2;
    frame_len       = 11'd16;
    subframe_len    = 9'd4;
    sync_complement = 1'b0;
    line_code       = 3'd0;
    bit_period      = 16'd5;
    search_tol      = 3'd0;
    check_tol       = 3'd0;
    lock_tol        = 3'd0;
    sf_mode         = 2'd1;
    tb_flip         = 1'b0;
    tb_src_next     = 8'd0;
    tb_src_pct      = 80;
    tb_err_pct      = 0;
    tb_bad_pct      = 0;
    tb_ff_frames    = 0;
    tb_ff_slot      = 0;
    tb_s            = 2;
    tb_cell         = 0;
    tb_rx_frame     = -1;
    tb_total_bytes  = 0;
    tb_total_frames = 0;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    if (tb_test != "sys_loopback") begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    tb_seed = 61;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d", tb_test, tb_seed);
    tb_rng     = tb_next(tb_seed ^ 32'h1234_5678);
    tb_src_rng = tb_next(tb_seed ^ 32'h0bad_cafe);
    tb_err_rng = tb_next(tb_seed ^ 32'h5eed_0f0f);
    repeat (4) @(negedge clk);
    run_sys_loopback();
    if (!tb_finished) begin
      $display("INFO: %0d frames and %0d data bytes checked", tb_total_frames, tb_total_bytes);
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
