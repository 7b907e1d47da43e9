// tb_fs_frame_fsm.sv: fs_frame_fsm alone, driven with error counts. +test=fs_fsm_transitions,
// +seed=<n>. A model of the transition table ("The frame state machine", "Slip window") steers
// the counts so that every row is taken, for every C and W, both slips, alternates and restarts
// in each state, and predicts the state, word-end marks, decisions, frame fields and counters.
module tb_fs_frame_fsm;

  // verilator coverage_off
  // Expected values are computed in integers from ports of every width; intended.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam integer CYCLE_LIMIT = 3000000;
  localparam integer SEGMENTS = 105;
  localparam integer SEGMENT_EVENTS = 900;
  localparam integer ROWS = 20;
  localparam integer ST_SEARCH = 0;
  localparam integer ST_CHECK = 1;
  localparam integer ST_LOCK = 2;
  localparam integer ST_FLYWHEEL = 3;

  reg         clk;
  reg         rst_n;
  reg         restart;
  reg  [ 2:0] cfg_sync_len;
  reg  [10:0] cfg_frame_len;
  reg  [ 2:0] cfg_search_tol;
  reg  [ 2:0] cfg_check_tol;
  reg  [ 2:0] cfg_lock_tol;
  reg  [ 2:0] cfg_check_frames;
  reg  [ 3:0] cfg_flywheel_frames;
  reg  [ 1:0] cfg_polarity;
  reg         cfg_slip_window;
  reg  [ 1:0] cfg_sf_mode;
  wire        fm_cfg_load;
  wire        fm_flush;
  wire [ 1:0] fm_sync_len_m1;
  reg         co_valid;
  reg  [ 5:0] co_err_norm;
  reg  [ 5:0] co_err_comp;
  wire [ 1:0] fm_state;
  wire        fm_word_end;
  wire        fm_frame_start;
  wire        fm_dec;
  wire        fm_found;
  wire        fm_comp;
  wire [ 5:0] fm_errors;
  wire        fm_inverted;
  wire [15:0] stat_frames_locked;
  wire [15:0] stat_lock_losses;
  wire [15:0] stat_slips;

  fs_frame_fsm u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .restart            (restart),
      .cfg_sync_len       (cfg_sync_len),
      .cfg_frame_len      (cfg_frame_len),
      .cfg_search_tol     (cfg_search_tol),
      .cfg_check_tol      (cfg_check_tol),
      .cfg_lock_tol       (cfg_lock_tol),
      .cfg_check_frames   (cfg_check_frames),
      .cfg_flywheel_frames(cfg_flywheel_frames),
      .cfg_polarity       (cfg_polarity),
      .cfg_slip_window    (cfg_slip_window),
      .cfg_sf_mode        (cfg_sf_mode),
      .fm_cfg_load        (fm_cfg_load),
      .fm_flush           (fm_flush),
      .fm_sync_len_m1     (fm_sync_len_m1),
      .co_valid           (co_valid),
      .co_err_norm        (co_err_norm),
      .co_err_comp        (co_err_comp),
      .fm_state           (fm_state),
      .fm_word_end        (fm_word_end),
      .fm_frame_start     (fm_frame_start),
      .fm_dec             (fm_dec),
      .fm_found           (fm_found),
      .fm_comp            (fm_comp),
      .fm_errors          (fm_errors),
      .fm_inverted        (fm_inverted),
      .stat_frames_locked (stat_frames_locked),
      .stat_lock_losses   (stat_lock_losses),
      .stat_slips         (stat_slips)
  );

  string         tb_test;
  integer        tb_seed;
  reg            tb_finished;
  integer        tb_edges;
  reg     [31:0] tb_rng;
  // Sampled settings.
  integer        md_s;
  integer        md_l;
  integer        md_f;
  integer        md_ts;
  integer        md_tc;
  integer        md_tl;
  integer        md_c;
  integer        md_w;
  integer        md_polcfg;
  reg            md_slip;
  reg            md_comp_mode;
  // State machine.
  integer        md_state;
  integer        md_fb;
  integer        md_hits;
  integer        md_misses;
  reg            md_pol;
  reg            md_alt_valid;
  integer        md_alt_fb;
  reg            md_alt_pol;
  reg            md_early_hit;
  integer        md_early_err;
  reg            md_early_comp;
  reg            md_late_wait;
  integer        md_ontime_err;
  // Events since reset or restart (saturating): no search test before 8 x S of them.
  integer        md_fill;
  integer        md_fill_skips;
  // Latest delivered decision and counters.
  reg            md_dec;
  reg            md_found;
  reg            md_comp;
  integer        md_errors;
  reg            md_inverted;
  integer        md_locked;
  integer        md_losses;
  integer        md_slips;
  // Rows of the transition table taken, C values locked at and W values exhausted at.
  integer        md_rows       [0:ROWS-1];
  reg            md_c_seen     [     0:7];
  reg            md_w_seen     [    0:15];
  integer        md_restart_in [     0:3];
  // Steering of a segment: 0 even, 1 check hits favoured, 2 also flywheel misses favoured, so
  // that C = 7 and W = 15 are reached.
  integer        tb_bias;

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

  // Hit in the held polarity: {hit, complemented form, errors}.
  function [7:0] md_hit(input integer err_norm, input integer tol);
    integer err_true;
    integer err_cmp;
    err_true = md_pol ? md_l - err_norm : err_norm;
    err_cmp  = md_l - err_true;
    if (err_true <= tol) md_hit = {1'b1, 1'b0, err_true[5:0]};
    else if (md_comp_mode && err_cmp <= tol) md_hit = {1'b1, 1'b1, err_cmp[5:0]};
    else md_hit = {1'b0, 1'b0, err_true[5:0]};
  endfunction

  function [1:0] md_search(input integer err_norm);
    integer err_comp;
    err_comp = md_l - err_norm;
    if (md_comp_mode) md_search = {(err_norm <= md_ts) || (err_comp <= md_ts), md_polcfg == 1};
    else if (md_polcfg == 0) md_search = {err_norm <= md_ts, 1'b0};
    else if (md_polcfg == 1) md_search = {err_comp <= md_ts, 1'b1};
    else if (err_norm <= md_ts) md_search = 2'b10;
    else md_search = {err_comp <= md_ts, 1'b1};
  endfunction

  task automatic md_sample();
    md_s = (cfg_sync_len < 1) ? 1 : ((cfg_sync_len > 4) ? 4 : cfg_sync_len);
    md_l = 8 * md_s;
    md_f         = 8 * ((cfg_frame_len < md_s + 1) ? md_s + 1 :
                        ((cfg_frame_len > 1024) ? 1024 : cfg_frame_len));
    md_ts = cfg_search_tol;
    md_tc = cfg_check_tol;
    md_tl = cfg_lock_tol;
    md_c = (cfg_check_frames < 1) ? 1 : cfg_check_frames;
    md_w = (cfg_flywheel_frames < 1) ? 1 : cfg_flywheel_frames;
    md_polcfg = cfg_polarity;
    md_slip = cfg_slip_window;
    md_comp_mode = (cfg_sf_mode == 2'd2);
  endtask

  task automatic md_decide(input reg found, input integer errors, input reg comp);
    md_dec      = 1'b1;
    md_found    = found;
    md_errors   = errors;
    md_comp     = comp;
    md_inverted = md_pol;
    if (found && md_locked < 65535) md_locked = md_locked + 1;
  endtask

  task automatic md_to_search();
    md_state     = ST_SEARCH;
    md_alt_valid = 1'b0;
    md_late_wait = 1'b0;
    md_sample();
  endtask

  // One event: returns the expected {word end, frame start} of its clock.
  task automatic md_event(input integer err_norm, output reg word_end, output reg frame_start);
    reg [1:0] search;
    reg [7:0] test;
    search = md_search(err_norm);
    if (md_fill < 64) md_fill = md_fill + 1;
    if (md_fill < md_l) begin
      if (search[1]) md_fill_skips = md_fill_skips + 1;
      search = 2'b00;
    end
    word_end    = 1'b0;
    frame_start = 1'b0;
    if (md_state == ST_SEARCH) begin
      if (search[1]) begin
        md_rows[0]   = md_rows[0] + 1;
        md_state     = ST_CHECK;
        md_fb        = md_l - 1;
        md_hits      = 0;
        md_pol       = search[0];
        md_alt_valid = 1'b0;
      end else begin
        md_rows[1] = md_rows[1] + 1;
      end
    end else begin
      md_fb = (md_fb + 1) % md_f;
      if (md_alt_valid) md_alt_fb = (md_alt_fb + 1) % md_f;
      word_end    = (md_fb % 8 == 7);
      frame_start = word_end && (md_fb / 8 == md_s);
      if (md_state == ST_CHECK) begin
        if (md_fb == md_l - 1) begin
          test = md_hit(err_norm, md_tc);
          if (test[7] && md_hits + 1 == md_c) begin
            md_rows[2]      = md_rows[2] + 1;
            md_c_seen[md_c] = 1'b1;
            md_state        = ST_LOCK;
            md_alt_valid    = 1'b0;
            md_decide(1'b1, test[5:0], test[6]);
          end else if (test[7]) begin
            md_rows[3]   = md_rows[3] + 1;
            md_hits      = md_hits + 1;
            md_alt_valid = 1'b0;
          end else if (md_alt_valid) begin
            md_rows[4]   = md_rows[4] + 1;
            md_fb        = md_alt_fb;
            md_hits      = 0;
            md_pol       = md_alt_pol;
            md_alt_valid = 1'b0;
          end else if (search[1]) begin
            md_rows[5] = md_rows[5] + 1;
            md_hits    = 0;
            md_pol     = search[0];
          end else begin
            md_rows[6] = md_rows[6] + 1;
            md_to_search();
          end
        end else if (!md_alt_valid && search[1]) begin
          md_rows[7]   = md_rows[7] + 1;
          md_alt_valid = 1'b1;
          md_alt_fb    = md_l - 1;
          md_alt_pol   = search[0];
        end
      end else if (md_state == ST_LOCK) begin
        test = md_hit(err_norm, md_tl);
        if (!md_slip) begin
          if (md_fb == md_l - 1 && test[7]) begin
            md_rows[8] = md_rows[8] + 1;
            md_decide(1'b1, test[5:0], test[6]);
          end else if (md_fb == md_l - 1) begin
            md_rows[9] = md_rows[9] + 1;
            md_state   = ST_FLYWHEEL;
            md_misses  = 1;
            md_decide(1'b0, test[5:0], 1'b0);
          end
        end else if (md_fb == md_l - 2) begin
          md_rows[10]   = md_rows[10] + 1;
          md_early_hit  = test[7];
          md_early_err  = test[5:0];
          md_early_comp = test[6];
        end else if (md_fb == md_l - 1) begin
          if (test[7]) begin
            md_rows[11] = md_rows[11] + 1;
            md_decide(1'b1, test[5:0], test[6]);
          end else if (md_early_hit) begin
            md_rows[12] = md_rows[12] + 1;
            md_fb       = md_l;
            if (md_slips < 65535) md_slips = md_slips + 1;
            md_decide(1'b1, md_early_err, md_early_comp);
          end else begin
            md_rows[13]   = md_rows[13] + 1;
            md_late_wait  = 1'b1;
            md_ontime_err = test[5:0];
          end
        end else if (md_fb == md_l && md_late_wait) begin
          md_late_wait = 1'b0;
          if (test[7]) begin
            md_rows[14] = md_rows[14] + 1;
            md_fb       = md_l - 1;
            if (md_slips < 65535) md_slips = md_slips + 1;
            md_decide(1'b1, test[5:0], test[6]);
          end else begin
            md_rows[15] = md_rows[15] + 1;
            md_state    = ST_FLYWHEEL;
            md_misses   = 1;
            md_decide(1'b0, md_ontime_err, 1'b0);
          end
        end
      end else if (md_fb == md_l - 1) begin
        test = md_hit(err_norm, md_tl);
        if (test[7]) begin
          md_rows[16] = md_rows[16] + 1;
          md_state    = ST_LOCK;
          md_misses   = 0;
          md_decide(1'b1, test[5:0], test[6]);
        end else if (md_misses < md_w) begin
          md_rows[17] = md_rows[17] + 1;
          md_misses   = md_misses + 1;
          md_decide(1'b0, test[5:0], 1'b0);
        end else begin
          md_rows[18]     = md_rows[18] + 1;
          md_w_seen[md_w] = 1'b1;
          if (md_losses < 65535) md_losses = md_losses + 1;
          md_to_search();
        end
      end
    end
  endtask

  // The count the next event gets, steered by the model so that every row comes often: at a
  // test position a hit, an edge miss or a plain miss; elsewhere mostly far from the pattern.
  function integer tb_pick_count();
    integer next_fb;
    integer tol;
    integer err_true;
    integer far;
    far     = md_l / 2;
    next_fb = (md_fb + 1) % md_f;
    if (md_state == ST_SEARCH || (md_state == ST_CHECK && next_fb != md_l - 1)) begin
      if (tb_below(md_state == ST_SEARCH ? 6 : 40) != 0) tb_pick_count = far;
      else if (tb_below(4) == 0) tb_pick_count = md_l - tb_below(md_ts + 1);
      else tb_pick_count = tb_below(md_ts + 2);
    end else if (next_fb == md_l - 1 || next_fb == md_l - 2 || (next_fb == md_l && md_late_wait))
        begin
      tol = (md_state == ST_CHECK) ? md_tc : md_tl;
      case (tb_below(
          8
      ))
        0, 1, 2, 3: err_true = tb_below(tol + 1);
        4:          err_true = tol + 1;
        5:          err_true = md_l - tb_below(tol + 1);
        default:    err_true = far;
      endcase
      if (tb_bias > 0 && md_state == ST_CHECK && tb_below(10) != 0) err_true = tb_below(tol + 1);
      if (tb_bias == 2 && md_state == ST_FLYWHEEL && tb_below(30) != 0) err_true = far;
      if (tb_bias == 2 && md_state == ST_LOCK && tb_below(10) < 7) err_true = far;
      if (next_fb == md_l - 2 && tb_below(2) == 0) err_true = far;
      tb_pick_count = md_pol ? md_l - err_true : err_true;
    end else begin
      tb_pick_count = far;
    end
  endfunction

  initial clk = 1'b0;
  always #10 clk = ~clk;

  // Compares the outputs loaded at the edge before with the model, then steps the model by this
  // edge (restart first, as the block does: the event of a restart clock is not processed).
  always @(posedge clk) begin : step
    reg word_end;
    reg frame_start;
    tb_edges = tb_edges + 1;
    if (tb_edges > CYCLE_LIMIT) tb_fail("watchdog");
    if (rst_n && tb_edges > 4 && !tb_finished) begin
      if (fm_state !== md_state[1:0] || fm_dec !== md_dec || stat_frames_locked !== md_locked ||
          stat_lock_losses !== md_losses || stat_slips !== md_slips) begin
        $display("ERROR: edge %0d: state %0d dec %b counters %0d %0d %0d, model %0d %b %0d %0d %0d",
                 tb_edges, fm_state, fm_dec, stat_frames_locked, stat_lock_losses, stat_slips,
                 md_state, md_dec, md_locked, md_losses, md_slips);
        tb_fail("state_mismatch");
      end
      if (md_dec && (fm_found !== md_found || fm_errors !== md_errors || fm_comp !== md_comp ||
                     fm_inverted !== md_inverted)) begin
        $display("ERROR: edge %0d: found %b errors %0d comp %b inverted %b, model %b %0d %b %b",
                 tb_edges, fm_found, fm_errors, fm_comp, fm_inverted, md_found, md_errors, md_comp,
                 md_inverted);
        tb_fail("fields_mismatch");
      end
    end
    if (rst_n) begin
      md_dec = 1'b0;
      if (restart) begin
        md_restart_in[md_state] = md_restart_in[md_state] + 1;
        md_rows[19]             = md_rows[19] + 1;
        md_to_search();
        md_fill = 0;
      end else if (co_valid) begin
        md_event(co_err_norm, word_end, frame_start);
        if (fm_word_end !== word_end || fm_frame_start !== frame_start) begin
          $display("ERROR: edge %0d: word end %b frame start %b, model %b %b", tb_edges,
                   fm_word_end, fm_frame_start, word_end, frame_start);
          tb_fail("word_end_mismatch");
        end
      end
    end
  end

  task automatic tb_configure();
    integer sync_words;
    integer tol_max;
    @(negedge clk);
    sync_words          = 1 + tb_below(4);
    tol_max             = (sync_words == 1) ? 4 : 8;
    cfg_sync_len        = sync_words;
    // Shortest frames where flywheel runs are to be long.
    cfg_frame_len       = sync_words + 1 + ((tb_bias == 2) ? 0 : tb_below(4));
    cfg_search_tol      = tb_below(tol_max);
    cfg_check_tol       = tb_below(tol_max);
    cfg_lock_tol        = tb_below(tol_max);
    cfg_check_frames    = tb_below(8);
    cfg_flywheel_frames = tb_below(16);
    cfg_polarity        = tb_below(4);
    cfg_slip_window     = tb_below(2);
    cfg_sf_mode         = tb_below(3);
    restart             = 1'b1;
    @(negedge clk);
    restart = 1'b0;
  endtask

  task automatic run_transitions();
    integer segment;
    integer event_num;
    integer i;
    integer count;
    for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin
      // Every C and W in turn under each steering, the rest random.
      tb_bias = (segment / 15) % 3;
      tb_configure();
      @(negedge clk);
      cfg_check_frames    = 1 + segment % 7;
      cfg_flywheel_frames = 1 + segment % 15;
      restart             = 1'b1;
      @(negedge clk);
      restart = 1'b0;
      for (
          event_num = 0; event_num < SEGMENT_EVENTS * (1 + tb_bias); event_num = event_num + 1
      ) begin
        count       = tb_pick_count();
        co_valid    = 1'b1;
        co_err_norm = count;
        co_err_comp = md_l - count;
        // A restart now and then, in whatever state, sometimes in the event clock itself.
        if (tb_below(400) == 0) restart = 1'b1;
        @(negedge clk);
        co_valid = 1'b0;
        restart  = 1'b0;
        repeat (2 + tb_below(3)) @(negedge clk);
      end
    end
    for (i = 0; i < ROWS; i = i + 1) begin
      $display("INFO: row %0d taken %0d times", i, md_rows[i]);
      if (md_rows[i] == 0) tb_fail("row_not_taken");
    end
    for (i = 1; i <= 7; i = i + 1) if (!md_c_seen[i]) tb_fail("c_value_not_locked");
    for (i = 1; i <= 15; i = i + 1) if (!md_w_seen[i]) tb_fail("w_value_not_exhausted");
    for (i = 0; i < 4; i = i + 1) if (md_restart_in[i] == 0) tb_fail("restart_state_missing");
    // Search hits steered into the first 8 x S events after a restart, not taken.
    $display("INFO: %0d search hits before the window was full, not taken", md_fill_skips);
    if (md_fill_skips == 0) tb_fail("window_fill_not_tested");
  endtask

  initial begin
    integer i;
    tb_finished         = 1'b0;
    tb_edges            = 0;
    tb_bias             = 0;
    rst_n               = 1'b0;
    restart             = 1'b0;
    co_valid            = 1'b0;
    co_err_norm         = 6'd0;
    co_err_comp         = 6'd8;
    cfg_sync_len        = 3'd1;
    cfg_frame_len       = 11'd4;
    cfg_search_tol      = 3'd0;
    cfg_check_tol       = 3'd0;
    cfg_lock_tol        = 3'd0;
    cfg_check_frames    = 3'd3;
    cfg_flywheel_frames = 4'd3;
    cfg_polarity        = 2'd0;
    cfg_slip_window     = 1'b0;
    cfg_sf_mode         = 2'd0;
    md_state            = ST_SEARCH;
    md_fb               = 0;
    md_hits             = 0;
    md_misses           = 0;
    md_pol              = 1'b0;
    md_alt_valid        = 1'b0;
    md_alt_fb           = 0;
    md_alt_pol          = 1'b0;
    md_early_hit        = 1'b0;
    md_early_err        = 0;
    md_early_comp       = 1'b0;
    md_late_wait        = 1'b0;
    md_ontime_err       = 0;
    md_fill             = 0;
    md_fill_skips       = 0;
    md_dec              = 1'b0;
    md_found            = 1'b0;
    md_comp             = 1'b0;
    md_errors           = 0;
    md_inverted         = 1'b0;
    md_locked           = 0;
    md_losses           = 0;
    md_slips            = 0;
    for (i = 0; i < ROWS; i = i + 1) md_rows[i] = 0;
    for (i = 0; i < 8; i = i + 1) md_c_seen[i] = 1'b0;
    for (i = 0; i < 16; i = i + 1) md_w_seen[i] = 1'b0;
    for (i = 0; i < 4; i = i + 1) md_restart_in[i] = 0;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      tb_fail("no_test");
    end
    if (tb_test != "fs_fsm_transitions") tb_fail("unknown_test");
    tb_seed = 59;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d", tb_test, tb_seed);
    tb_rng = tb_next(tb_seed ^ 32'h1234_5678);
    md_sample();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // The first edge after the release samples the settings.
    @(posedge clk);
    md_sample();
    repeat (3) @(negedge clk);
    run_transitions();
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
