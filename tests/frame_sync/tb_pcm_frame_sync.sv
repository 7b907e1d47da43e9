// tb_pcm_frame_sync.sv: self-checking top-level testbench of pcm_frame_sync. A stream generator
// (NRZ-L, NRZ-M, NRZ-S, RNRZ-L after IRIG 106 Telemetry Standards, Chapter 4) drives pcm_clk and
// pcm_data at random phase with jitter; a clocked model of the specification's frame state
// machine, fed with the driven line levels, predicts every output and status port at every clock
// edge, and the scoreboard compares. Names no signal inside the design. +test=<name>, +seed=<n>.

// verilator coverage_off
module tb_pcm_frame_sync #(
    // Bits of fs_random_data; 0 takes the simulator's default run length.
    parameter integer RANDOM_BITS = 0
);
  // The model computes in integers from port values of every width, and the driver's delays may
  // come out zero; both are intended.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off ZERODLY */

  // clk period in time period_units; the bit clock is placed on this grid with one-unit resolution.
  localparam integer CLK_UNITS = 20;
  localparam integer QUEUE_SIZE = 65536;
  localparam integer DRV_RING = 256;
  localparam integer HIST_SIZE = 128;
  localparam integer ST_SEARCH = 0;
  localparam integer ST_CHECK = 1;
  localparam integer ST_LOCK = 2;
  localparam integer ST_FLYWHEEL = 3;
  // Event latency: the event of a bit is loaded at E+5, its decode is taken at E+1.
  localparam integer EVENT_EDGE = 5;
  localparam integer DECODE_EDGE = 1;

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

  // ---------------------------------------------------------------- testbench state
  string         tb_test;
  reg            tb_debug;
  integer        tb_seed;
  integer        tb_cycle_limit;
  integer        tb_ber_bits;
  integer        tb_random_bits;
  // fs_random_data or one of the long build's further runs of it.
  reg            tb_random_test;
  integer        tb_counter_slips;
  reg            tb_finished;
  integer        tb_edges;
  // One generator per process, so that both simulators draw the same numbers.
  reg     [31:0] tb_gen_rng;
  reg     [31:0] tb_drv_rng;

  // Generator: logical bits waiting for the driver, oldest at tb_q_head.
  reg            tb_q_bit            [0:QUEUE_SIZE-1];
  integer        tb_q_head;
  integer        tb_q_count;
  // Bits put into the queue since time 0 (the driver's bit number of the next one).
  integer        tb_gen_count;
  integer        tb_gen_ber_ppm;
  integer        tb_gen_flips;
  // The last 32 bits put, for the pattern-free random stream.
  reg     [31:0] tb_gen_window;
  // Frame builder: the words of the next frame and its sequence number.
  reg     [ 7:0] tb_fr_word          [        0:1023];
  integer        tb_fr_seq;
  integer        tb_fr_id_pos;
  integer        tb_fr_id_val;
  // The generator's view of the geometry (what the test configured).
  integer        tb_g_s;
  integer        tb_g_n;
  reg     [31:0] tb_g_pattern;
  integer        tb_last_sync_end;

  // Driver knobs and state.
  integer        tb_tx_period;
  integer        tb_tx_jitter;
  integer        tb_tx_code;
  // The generator's RNRZ-L randomizer, stages 1 to 15 in bits 0 to 14.
  reg     [14:0] tb_tx_rz;
  reg            tb_tx_invert;
  reg            tb_tx_level;
  reg            tb_drv_hold;
  reg            tb_drv_hold_high;
  reg            tb_drv_busy;
  time           tb_drv_next_nom;
  // Driven bits: line level and edge E, by bit number modulo DRV_RING.
  reg            tb_dr_level         [  0:DRV_RING-1];
  integer        tb_dr_e             [  0:DRV_RING-1];
  integer        tb_dr_count;

  // ---------------------------------------------------------------- model state
  // Sampled configuration.
  integer        md_s;
  integer        md_n;
  integer        md_l;
  integer        md_f;
  integer        md_ts;
  integer        md_tc;
  integer        md_tl;
  integer        md_c;
  integer        md_w;
  integer        md_polcfg;
  integer        md_code;
  reg            md_slip;
  integer        md_sfmode;
  integer        md_idpos;
  integer        md_m;
  integer        md_sfk;
  reg     [31:0] md_pattern;
  // Decoder and history of decoded bits, by bit number modulo HIST_SIZE (zeros after reset).
  reg            md_hist             [ 0:HIST_SIZE-1];
  // The 32 bits ending at each bit, newest in bit 0, by bit number modulo HIST_SIZE.
  reg     [31:0] md_win_at           [ 0:HIST_SIZE-1];
  reg            md_prev_level;
  // The block's RNRZ-L derandomizer as the specification gives it: the raw levels of every bit
  // taken, stages 1 to 15 in bits 0 to 14, all ones after reset.
  reg     [14:0] md_dz;
  integer        md_dec_n;
  integer        md_evt_n;
  integer        md_evt_edge         [  0:DRV_RING-1];
  integer        md_drop_until;
  integer        md_last_event_bit;
  integer        md_rel_edges;
  // Bits taken into the window since reset or restart (saturating): the search test needs 8 x S.
  integer        md_fill;
  // Frame state machine.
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
  // The frame in delivery (the latest decided frame).
  reg            md_cur_dlv;
  reg            md_cur_found;
  integer        md_cur_err;
  reg            md_cur_inv;
  reg            md_cur_comp;
  integer        md_cur_num;
  integer        md_cur_sfidx;
  reg            md_cur_sflock;
  // Subframe unit.
  integer        md_sf_index;
  integer        md_sf_run;
  reg            md_sf_lock;
  // Counters.
  integer        md_frames_locked;
  integer        md_lock_losses;
  integer        md_slips;
  // Expected port values after the edge just processed.
  reg            ex_valid;
  reg     [ 7:0] ex_word;
  integer        ex_index;
  reg            ex_start;
  integer        ex_num;
  integer        ex_sfidx;
  reg            ex_sflock;
  reg            ex_found;
  integer        ex_err;
  reg            ex_inv;
  reg            ex_stat_sflock;
  // Records for the tests' own checks: the bit of the latest transition of each kind, counts
  // of transitions [from][to], slips by kind, deliveries.
  integer        md_trans            [           0:3] [0:3];
  integer        md_last_to          [           0:3];
  integer        md_last_check_entry;
  integer        md_last_lock_entry;
  integer        md_early_slips;
  integer        md_late_slips;
  integer        md_alt_switches;
  integer        md_check_restarts;
  integer        md_words;
  integer        md_frames_found;
  integer        md_frames_fly;
  integer        md_sf_lock_rises;
  integer        md_sf_lock_falls;
  integer        md_restarts_in      [           0:3];
  integer        md_resets_in        [           0:3];
  integer        md_restart_mid_dlv;
  // Events with the window not yet full whose search test would have hit the zero-padded or
  // stale window, and the bit of the latest such event.
  integer        md_fill_skips;
  integer        md_last_fill_skip;
  // The test result of one chosen bit: the state it was tested in and whether it hit.
  integer        tb_watch_bit;
  integer        md_watch_state;
  reg            md_watch_hit;
  // Random bits keep at least this many errors more than this from the pattern and complement.
  integer        tb_gen_guard;
  // Scoreboard.
  integer        sb_checked_words;
  integer        sb_checked_edges;
  reg            sb_content_check;
  integer        sb_content_words;
  integer        sb_frame_seq;

  // ---------------------------------------------------------------- functions
  function [31:0] tb_next(input [31:0] state);
    reg [31:0] value;
    value   = state;
    value   = value ^ (value << 13);
    value   = value ^ (value >> 17);
    value   = value ^ (value << 5);
    tb_next = value;
  endfunction

  function integer tb_below(input integer limit);
    tb_gen_rng = tb_next(tb_gen_rng);
    if (limit < 1) tb_below = 0;
    else tb_below = {1'b0, tb_gen_rng[30:0]} % limit;
  endfunction

  function integer tb_drv_below(input integer limit);
    tb_drv_rng = tb_next(tb_drv_rng);
    if (limit < 1) tb_drv_below = 0;
    else tb_drv_below = {1'b0, tb_drv_rng[30:0]} % limit;
  endfunction

  // Data word k of frame seq: depends on seq modulo 256 only, which word S carries.
  function [7:0] tb_data_word(input integer seq, input integer k);
    reg [31:0] mix;
    mix          = (seq & 255) * 32'h9E37_79B1 + k * 32'h85EB_CA6B + 32'h1234_5677;
    mix          = mix ^ (mix >> 15);
    tb_data_word = mix[7:0] ^ mix[23:16];
  endfunction

  function integer tb_clamp_s(input integer value);
    if (value < 1) tb_clamp_s = 1;
    else if (value > 4) tb_clamp_s = 4;
    else tb_clamp_s = value;
  endfunction

  function integer tb_clamp_n(input integer value, input integer sync_words);
    if (value < sync_words + 1) tb_clamp_n = sync_words + 1;
    else if (value > 1024) tb_clamp_n = 1024;
    else tb_clamp_n = value;
  endfunction

  function integer tb_at_least_one(input integer value);
    tb_at_least_one = (value < 1) ? 1 : value;
  endfunction

  function string tb_state_name(input integer state);
    case (state)
      ST_SEARCH:   tb_state_name = "SEARCH";
      ST_CHECK:    tb_state_name = "CHECK";
      ST_LOCK:     tb_state_name = "LOCK";
      ST_FLYWHEEL: tb_state_name = "FLYWHEEL";
      default:     tb_state_name = "?";
    endcase
  endfunction

  task automatic tb_fail(input string reason);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: FAIL %s %s", tb_test, reason);
      $fatal(1);
    end
  endtask

  // One step of the RNRZ-L randomizer, 1 + x^14 + x^15 (IRIG 106 Telemetry Standards, Chapter 4):
  // {state, bit out}.
  // The line bit is the input XOR stages 14 and 15; it shifts into stage 1.
  function [15:0] tb_rz_step(input [14:0] state, input reg value);
    reg line_bit;
    line_bit   = value ^ state[13] ^ state[14];
    tb_rz_step = {state[13:0], line_bit, line_bit};
  endfunction

  // ---------------------------------------------------------------- model functions
  // err_norm of the window ending at bit m: bit m - i against pattern bit i.
  function integer md_err_norm(input integer m);
    reg [31:0] mask;
    mask        = (md_l >= 32) ? 32'hFFFF_FFFF : ((32'd1 << md_l) - 32'd1);
    md_err_norm = $countones((md_win_at[m%HIST_SIZE] ^ md_pattern) & mask);
  endfunction

  // Bit n of the decoded history, and the window ending at it.
  task automatic md_put_bit(input integer n, input reg value);
    md_hist[n%HIST_SIZE]   = value;
    md_win_at[n%HIST_SIZE] = {md_win_at[(n+HIST_SIZE-1)%HIST_SIZE][30:0], value};
  endtask

  function [7:0] md_tap(input integer m);
    integer       i;
    reg     [7:0] value;
    for (i = 0; i < 8; i = i + 1) value[i] = md_hist[(m-8*md_s-i+HIST_SIZE*1024)%HIST_SIZE];
    md_tap = value;
  endfunction

  // Hit in the held polarity with tolerance tol: {hit, comp form, errors}.
  function [7:0] md_hit(input integer err_norm, input reg pol, input integer tol);
    integer err_true;
    integer err_cmp;
    err_true = pol ? (md_l - err_norm) : err_norm;
    err_cmp  = md_l - err_true;
    if (err_true <= tol) md_hit = {1'b1, 1'b0, err_true[5:0]};
    else if (md_sfmode == 2 && err_cmp <= tol) md_hit = {1'b1, 1'b1, err_cmp[5:0]};
    else md_hit = {1'b0, 1'b0, err_true[5:0]};
  endfunction

  // Search hit with t_s: {hit, polarity of the hit}.
  function [1:0] md_search(input integer err_norm);
    integer err_comp;
    reg     pol;
    reg     hit;
    err_comp = md_l - err_norm;
    if (md_sfmode == 2) begin
      pol = (md_polcfg == 1);
      hit = (err_norm <= md_ts) || (err_comp <= md_ts);
    end else if (md_polcfg == 0) begin
      pol = 1'b0;
      hit = err_norm <= md_ts;
    end else if (md_polcfg == 1) begin
      pol = 1'b1;
      hit = err_comp <= md_ts;
    end else if (err_norm <= md_ts) begin
      pol = 1'b0;
      hit = 1'b1;
    end else begin
      pol = 1'b1;
      hit = err_comp <= md_ts;
    end
    md_search = {hit, pol};
  endfunction

  task automatic md_sample_cfg();
    md_s = tb_clamp_s(cfg_sync_len);
    md_n = tb_clamp_n(cfg_frame_len, md_s);
    md_l = 8 * md_s;
    md_f = 8 * md_n;
    md_ts = cfg_search_tol;
    md_tc = cfg_check_tol;
    md_tl = cfg_lock_tol;
    md_c = tb_at_least_one(cfg_check_frames);
    md_w = tb_at_least_one(cfg_flywheel_frames);
    md_polcfg = cfg_polarity;
    // Codes 3, 4, 5 and 7 are read as NRZ-L.
    md_code    = (cfg_line_code == 3'd1 || cfg_line_code == 3'd2 || cfg_line_code == 3'd6) ?
        cfg_line_code : 0;
    md_slip = cfg_slip_window;
    md_sfmode = (cfg_sf_mode == 2'd3) ? 0 : cfg_sf_mode;
    md_idpos = cfg_sf_id_pos;
    md_m = (cfg_subframe_len < 1) ? 1 : ((cfg_subframe_len > 256) ? 256 : cfg_subframe_len);
    md_sfk = tb_at_least_one(cfg_sf_check_frames);
    md_pattern = cfg_sync_pattern;
  endtask

  task automatic md_goto(input integer new_state, input integer bit_num);
    if (new_state != md_state) begin
      md_trans[md_state][new_state] = md_trans[md_state][new_state] + 1;
      md_last_to[new_state]         = bit_num;
    end
    md_state = new_state;
  endtask

  task automatic md_enter_search();
    md_alt_valid = 1'b0;
    md_late_wait = 1'b0;
    md_cur_dlv   = 1'b0;
    md_sf_index  = 0;
    md_sf_run    = 0;
    if (md_sf_lock) md_sf_lock_falls = md_sf_lock_falls + 1;
    md_sf_lock = 1'b0;
  endtask

  task automatic md_set_sf_lock(input reg value);
    if (value && !md_sf_lock) md_sf_lock_rises = md_sf_lock_rises + 1;
    if (!value && md_sf_lock) md_sf_lock_falls = md_sf_lock_falls + 1;
    md_sf_lock = value;
  endtask

  // A frame's sync decided: delivered or not, its fields, the subframe unit's decision step.
  task automatic md_new_frame(input reg deliver, input reg found, input integer errors,
                              input reg comp);
    reg     prev_dlv;
    integer pred;
    prev_dlv   = md_cur_dlv;
    md_cur_dlv = deliver;
    if (deliver) begin
      md_cur_num   = prev_dlv ? ((md_cur_num + 1) % 65536) : 0;
      md_cur_found = found;
      md_cur_err   = errors;
      md_cur_inv   = md_pol;
      md_cur_comp  = comp;
      if (found) begin
        md_frames_found = md_frames_found + 1;
        if (md_frames_locked < 65535) md_frames_locked = md_frames_locked + 1;
      end else begin
        md_frames_fly = md_frames_fly + 1;
      end
      pred = (md_sf_index >= md_m - 1) ? 0 : md_sf_index + 1;
      if (md_sfmode == 1) begin
        md_sf_index = pred;
      end else if (md_sfmode == 2) begin
        if (found && comp) begin
          md_set_sf_lock(md_sf_run == 1 && pred == 0);
          md_sf_run   = 1;
          md_sf_index = 0;
        end else if (found && md_sf_run == 1 && pred == 0) begin
          md_set_sf_lock(1'b0);
          md_sf_run   = 0;
          md_sf_index = pred;
        end else begin
          md_sf_index = pred;
        end
      end
    end
  endtask

  task automatic md_deliver(input integer m);
    integer       k;
    reg     [7:0] word;
    k        = ((md_fb / 8) - md_s + md_n) % md_n;
    word     = md_tap(m) ^ {8{md_cur_inv}};
    ex_valid = 1'b1;
    ex_word  = word;
    ex_index = k;
    ex_start = (k == 0);
    if (k == 0) begin
      md_cur_sfidx  = md_sf_index;
      md_cur_sflock = md_sf_lock;
    end
    ex_num    = md_cur_num;
    ex_sfidx  = md_cur_sfidx;
    ex_sflock = md_cur_sflock;
    ex_found  = md_cur_found;
    ex_err    = md_cur_err;
    ex_inv    = md_cur_inv;
    md_words  = md_words + 1;
    if (md_sfmode == 1 && k == md_idpos) begin
      if (md_sf_run != 0 && word == md_sf_index) begin
        if (md_sf_run < 7) md_sf_run = md_sf_run + 1;
      end else begin
        md_sf_run = (word < md_m) ? 1 : 0;
        if (word < md_m) md_sf_index = word;
      end
      md_set_sf_lock(md_sf_run >= md_sfk);
    end
  endtask

  // The event of bit m, in the order of the transition table.
  task automatic md_event(input integer m);
    integer       err_norm;
    reg     [1:0] search;
    err_norm = md_err_norm(m);
    search   = md_search(err_norm);
    // The search test runs only on a window of 8 x S bits all taken since reset or restart.
    if (md_fill < 64) md_fill = md_fill + 1;
    if (md_fill < md_l) begin
      if (search[1]) begin
        md_fill_skips     = md_fill_skips + 1;
        md_last_fill_skip = m;
      end
      search = 2'b00;
    end
    if (tb_debug)
      $display(
          "DEBUG: edge %0d bit %0d %s fb %0d err_norm %0d",
          tb_edges,
          m,
          tb_state_name(
              md_state
          ),
          md_fb,
          err_norm
      );
    if (m == tb_watch_bit) begin
      md_watch_state = md_state;
      md_watch_hit   = 1'b0;
    end
    if (md_state == ST_SEARCH) begin
      if (search[1]) begin
        md_goto(ST_CHECK, m);
        md_last_check_entry = m;
        md_fb               = md_l - 1;
        md_hits             = 0;
        md_pol              = search[0];
        md_alt_valid        = 1'b0;
      end
      if (m == tb_watch_bit) md_watch_hit = search[1];
    end else begin
      md_event_framed(m, err_norm, search);
    end
  endtask

  // The event of bit m in CHECK, LOCK or FLYWHEEL: the position advances, then the table.
  task automatic md_event_framed(input integer m, input integer err_norm, input [1:0] search);
    reg [7:0] test;
    md_fb = (md_fb + 1) % md_f;
    if (md_alt_valid) md_alt_fb = (md_alt_fb + 1) % md_f;
    if (md_fb % 8 == 7 && md_cur_dlv) md_deliver(m);
    case (md_state)
      ST_CHECK: begin
        if (md_fb == md_l - 1) begin
          test = md_hit(err_norm, md_pol, md_tc);
          if (m == tb_watch_bit) md_watch_hit = test[7];
          if (test[7]) begin
            if (md_hits + 1 == md_c) begin
              md_goto(ST_LOCK, m);
              md_last_lock_entry = m;
              md_alt_valid       = 1'b0;
              md_new_frame(1'b1, 1'b1, test[5:0], test[6]);
            end else begin
              md_hits      = md_hits + 1;
              md_alt_valid = 1'b0;
            end
          end else if (md_alt_valid) begin
            md_fb           = md_alt_fb;
            md_hits         = 0;
            md_pol          = md_alt_pol;
            md_alt_valid    = 1'b0;
            md_alt_switches = md_alt_switches + 1;
          end else if (search[1]) begin
            md_hits             = 0;
            md_pol              = search[0];
            md_check_restarts   = md_check_restarts + 1;
            md_last_check_entry = m;
          end else begin
            md_goto(ST_SEARCH, m);
            md_enter_search();
            md_sample_cfg();
          end
        end else if (!md_alt_valid && search[1]) begin
          md_alt_valid = 1'b1;
          md_alt_fb    = md_l - 1;
          md_alt_pol   = search[0];
        end
      end
      ST_LOCK: begin
        test = md_hit(err_norm, md_pol, md_tl);
        if (m == tb_watch_bit) md_watch_hit = test[7];
        if (!md_slip) begin
          if (md_fb == md_l - 1) begin
            if (test[7]) begin
              md_new_frame(1'b1, 1'b1, test[5:0], test[6]);
            end else begin
              md_goto(ST_FLYWHEEL, m);
              md_misses = 1;
              md_new_frame(1'b1, 1'b0, test[5:0], 1'b0);
            end
          end
        end else begin
          if (md_fb == md_l - 2) begin
            md_early_hit  = test[7];
            md_early_err  = test[5:0];
            md_early_comp = test[6];
          end else if (md_fb == md_l - 1) begin
            if (test[7]) begin
              md_new_frame(1'b1, 1'b1, test[5:0], test[6]);
            end else if (md_early_hit) begin
              md_fb          = md_l;
              md_slips       = (md_slips < 65535) ? md_slips + 1 : md_slips;
              md_early_slips = md_early_slips + 1;
              md_new_frame(1'b1, 1'b1, md_early_err, md_early_comp);
            end else begin
              md_late_wait  = 1'b1;
              md_ontime_err = test[5:0];
            end
          end else if (md_fb == md_l && md_late_wait) begin
            md_late_wait = 1'b0;
            if (test[7]) begin
              md_fb         = md_l - 1;
              md_slips      = (md_slips < 65535) ? md_slips + 1 : md_slips;
              md_late_slips = md_late_slips + 1;
              md_new_frame(1'b1, 1'b1, test[5:0], test[6]);
            end else begin
              md_goto(ST_FLYWHEEL, m);
              md_misses = 1;
              md_new_frame(1'b1, 1'b0, md_ontime_err, 1'b0);
            end
          end
        end
      end
      ST_FLYWHEEL: begin
        if (md_fb == md_l - 1) begin
          test = md_hit(err_norm, md_pol, md_tl);
          if (m == tb_watch_bit) md_watch_hit = test[7];
          if (test[7]) begin
            md_goto(ST_LOCK, m);
            md_misses = 0;
            md_new_frame(1'b1, 1'b1, test[5:0], test[6]);
          end else if (md_misses < md_w) begin
            md_misses = md_misses + 1;
            md_new_frame(1'b1, 1'b0, test[5:0], 1'b0);
          end else begin
            md_goto(ST_SEARCH, m);
            md_new_frame(1'b0, 1'b0, 0, 1'b0);
            md_lock_losses = (md_lock_losses < 65535) ? md_lock_losses + 1 : md_lock_losses;
            md_enter_search();
            md_sample_cfg();
          end
        end
      end
      default: tb_fail("model_state");
    endcase
  endtask

  task automatic md_reset();
    integer i;
    md_state         = ST_SEARCH;
    md_fb            = 0;
    md_hits          = 0;
    md_misses        = 0;
    md_pol           = 1'b0;
    md_alt_valid     = 1'b0;
    md_alt_fb        = 0;
    md_alt_pol       = 1'b0;
    md_early_hit     = 1'b0;
    md_early_err     = 0;
    md_early_comp    = 1'b0;
    md_late_wait     = 1'b0;
    md_ontime_err    = 0;
    md_cur_dlv       = 1'b0;
    md_cur_found     = 1'b0;
    md_cur_err       = 0;
    md_cur_inv       = 1'b0;
    md_cur_comp      = 1'b0;
    md_cur_num       = 0;
    md_cur_sfidx     = 0;
    md_cur_sflock    = 1'b0;
    md_sf_index      = 0;
    md_sf_run        = 0;
    md_sf_lock       = 1'b0;
    md_frames_locked = 0;
    md_lock_losses   = 0;
    md_slips         = 0;
    md_prev_level    = 1'b0;
    md_dz            = 15'h7FFF;
    for (i = 0; i < HIST_SIZE; i = i + 1) begin
      md_hist[i]   = 1'b0;
      md_win_at[i] = 32'd0;
    end
    ex_valid       = 1'b0;
    ex_word        = 8'd0;
    ex_index       = 0;
    ex_start       = 1'b0;
    ex_num         = 0;
    ex_sfidx       = 0;
    ex_sflock      = 1'b0;
    ex_found       = 1'b0;
    ex_err         = 0;
    ex_inv         = 1'b0;
    ex_stat_sflock = 1'b0;
    md_rel_edges   = 0;
    md_drop_until  = -1;
    md_fill        = 0;
  endtask

  // ---------------------------------------------------------------- clock
  initial clk = 1'b0;
  always #(CLK_UNITS / 2) clk = ~clk;

  // ---------------------------------------------------------------- scoreboard and model
  // At each edge: first compare the ports (loaded at the edge before) with the model's values for
  // that edge, then advance the model by this edge.
  always @(posedge clk) begin : model_step
    integer i;
    tb_edges = tb_edges + 1;
    // rst_n clears the outputs at once, before this edge.
    if (!rst_n) begin
      md_reset();
      md_dec_n          = tb_dr_count;
      md_evt_n          = tb_dr_count;
      md_last_event_bit = tb_dr_count - 1;
    end
    if (tb_edges > 3 && !tb_finished) begin
      sb_checked_edges = sb_checked_edges + 1;
      if (stat_state !== md_state[1:0]) begin
        $display("ERROR: edge %0d: stat_state %0d, model %s (last event bit %0d)", tb_edges,
                 stat_state, tb_state_name(md_state), md_last_event_bit);
        tb_fail("state_mismatch");
      end
      if (out_valid !== ex_valid) begin
        $display("ERROR: edge %0d: out_valid %b, model %b (last event bit %0d)", tb_edges,
                 out_valid, ex_valid, md_last_event_bit);
        tb_fail("valid_mismatch");
      end
      if (out_frame_start !== (ex_valid && ex_start)) begin
        $display("ERROR: edge %0d: out_frame_start %b, model %b", tb_edges, out_frame_start,
                 ex_valid && ex_start);
        tb_fail("frame_start_mismatch");
      end
      if (stat_frames_locked !== md_frames_locked[15:0] || stat_lock_losses !==
          md_lock_losses[15:0] || stat_slips !== md_slips[15:0]) begin
        $display("ERROR: edge %0d: counters locked %0d losses %0d slips %0d, model %0d %0d %0d",
                 tb_edges, stat_frames_locked, stat_lock_losses, stat_slips, md_frames_locked,
                 md_lock_losses, md_slips);
        tb_fail("counter_mismatch");
      end
      if (stat_sf_lock !== ex_stat_sflock) begin
        $display("ERROR: edge %0d: stat_sf_lock %b, model %b", tb_edges, stat_sf_lock,
                 ex_stat_sflock);
        tb_fail("sf_lock_mismatch");
      end
      if (ex_valid) begin
        sb_checked_words = sb_checked_words + 1;
        if (out_word !== ex_word || out_word_index !== ex_index[9:0] ||
            out_frame_num !== ex_num[15:0] || out_sf_index !== ex_sfidx[7:0] ||
            out_sf_lock !== ex_sflock || out_sync_found !== ex_found ||
            out_sync_errors !== ex_err[5:0] || out_inverted !== ex_inv) begin
          $display("ERROR: edge %0d: word %h index %0d num %0d sf %0d/%b found %b err %0d inv %b",
                   tb_edges, out_word, out_word_index, out_frame_num, out_sf_index, out_sf_lock,
                   out_sync_found, out_sync_errors, out_inverted);
          $display("ERROR:   model  %h index %0d num %0d sf %0d/%b found %b err %0d inv %b",
                   ex_word, ex_index, ex_num, ex_sfidx, ex_sflock, ex_found, ex_err, ex_inv);
          tb_fail("word_mismatch");
        end
        if (sb_content_check && ex_found) tb_content(ex_index, ex_word);
      end
    end
    // Advance the model by this edge.
    if (rst_n) begin
      ex_valid       = 1'b0;
      ex_start       = 1'b0;
      ex_stat_sflock = md_sf_lock;
      if (md_rel_edges < 4) md_rel_edges = md_rel_edges + 1;
      // rst_n seen high at edges 1 and 2 releases the internal reset at edge 2; the first edge
      // after the release samples the configuration.
      if (md_rel_edges == 3) md_sample_cfg();
      if (md_rel_edges >= 3) begin
        if (restart) begin
          md_restarts_in[md_state] = md_restarts_in[md_state] + 1;
          if (md_cur_dlv) md_restart_mid_dlv = md_restart_mid_dlv + 1;
          md_goto(ST_SEARCH, md_last_event_bit);
          md_enter_search();
          md_sample_cfg();
          md_drop_until = tb_edges + 3;
          md_fill       = 0;
        end
        // Events whose edge passed without an armed block are never processed.
        while (md_evt_n < md_dec_n && md_evt_edge[md_evt_n%DRV_RING] < tb_edges) begin
          md_last_event_bit = md_evt_n;
          md_evt_n          = md_evt_n + 1;
        end
        if (md_evt_n < md_dec_n && md_evt_edge[md_evt_n%DRV_RING] == tb_edges) begin
          if (tb_edges > md_drop_until) md_event(md_evt_n);
          md_last_event_bit = md_evt_n;
          md_evt_n          = md_evt_n + 1;
        end
        // The decode of the bit whose E+1 is this edge, with the line code as loaded now.
        if (md_dec_n < tb_dr_count && tb_dr_e[md_dec_n%DRV_RING] + DECODE_EDGE == tb_edges) begin
          i = md_dec_n % DRV_RING;
          case (md_code)
            1:       md_put_bit(md_dec_n, tb_dr_level[i] ^ md_prev_level);
            2:       md_put_bit(md_dec_n, ~(tb_dr_level[i] ^ md_prev_level));
            6:       md_put_bit(md_dec_n, tb_dr_level[i] ^ md_dz[13] ^ md_dz[14]);
            default: md_put_bit(md_dec_n, tb_dr_level[i]);
          endcase
          // The derandomizer takes the raw level of every bit, whatever the code.
          md_dz          = {md_dz[13:0], tb_dr_level[i]};
          md_prev_level  = tb_dr_level[i];
          md_evt_edge[i] = tb_dr_e[i] + EVENT_EDGE;
          md_dec_n       = md_dec_n + 1;
        end
      end
      // A bit driven while the block was not armed is never taken.
      while (md_dec_n < tb_dr_count && tb_dr_e[md_dec_n%DRV_RING] + DECODE_EDGE <= tb_edges) begin
        md_evt_edge[md_dec_n%DRV_RING] = -100;
        md_put_bit(md_dec_n, 1'b0);
        md_dec_n = md_dec_n + 1;
      end
    end
    if (tb_edges > tb_cycle_limit && !tb_finished) begin
      $display("ERROR: edge %0d: test cycle limit %0d reached", tb_edges, tb_cycle_limit);
      tb_fail("watchdog");
    end
  end

  // Content of a found frame against the generator's rule: sync words the pattern or its
  // complement, word S the sequence number, the rest the data function of it.
  task automatic tb_content(input integer index, input [7:0] word);
    reg [7:0] sync_word;
    if (index < tb_g_s) begin
      sync_word = tb_g_pattern[8*(tb_g_s-1-index)+:8];
      if (word != sync_word && word != ~sync_word) begin
        $display("ERROR: edge %0d: sync word %0d is %h, pattern %h", tb_edges, index, word,
                 sync_word);
        tb_fail("content_sync");
      end
    end else if (index == tb_g_s) begin
      sb_frame_seq = word;
    end else if (index != tb_fr_id_pos && word != tb_data_word(sb_frame_seq, index)) begin
      $display("ERROR: edge %0d: word %0d of frame seq %0d is %h, generated %h", tb_edges, index,
               sb_frame_seq, word, tb_data_word(sb_frame_seq, index));
      tb_fail("content_data");
    end
    sb_content_words = sb_content_words + 1;
  endtask

  // ---------------------------------------------------------------- driver
  // Bit clock of period tb_tx_period period_units with a random start phase and a jitter of up to
  // tb_tx_jitter period_units on each transition; data changes at the falling edge. A rise never lands
  // on a clk edge, so that E, the first edge after it, is known exactly.
  function time tb_off_edge(input time value);
    if (value % CLK_UNITS == CLK_UNITS / 2) tb_off_edge = value + 1;
    else tb_off_edge = value;
  endfunction

  initial begin : driver
    time    t_rise;
    time    t_fall;
    time    t_nom;
    reg     logical;
    reg     level;
    integer half;
    pcm_clk     = 1'b0;
    pcm_data    = 1'b0;
    tb_drv_busy = 1'b0;
    // The main process sets the queue up at time 0.
    @(negedge clk);
    forever begin
      while (tb_q_count == 0 || tb_drv_hold) begin
        tb_drv_busy = 1'b0;
        @(negedge clk);
      end
      tb_drv_busy = 1'b1;
      half        = tb_tx_period / 2;
      logical     = tb_q_bit[tb_q_head];
      tb_q_head   = (tb_q_head + 1) % QUEUE_SIZE;
      tb_q_count  = tb_q_count - 1;
      case (tb_tx_code)
        1:       level = tb_tx_level ^ logical;
        2:       level = ~(tb_tx_level ^ logical);
        6: begin
          {tb_tx_rz, level} = tb_rz_step(tb_tx_rz, logical);
        end
        default: level = logical;
      endcase
      tb_tx_level = level;
      pcm_data    = level ^ tb_tx_invert;
      t_nom       = tb_drv_next_nom;
      if (t_nom < $time + half) t_nom = $time + half;
      t_rise = t_nom + tb_drv_below(2 * tb_tx_jitter + 1) - tb_tx_jitter;
      if (t_rise < $time + half - tb_tx_jitter) t_rise = $time + half - tb_tx_jitter;
      t_rise = tb_off_edge(t_rise);
      #(t_rise - $time);
      pcm_clk = 1'b1;
      tb_dr_level[tb_dr_count%DRV_RING] = level ^ tb_tx_invert;
      tb_dr_e[tb_dr_count%DRV_RING] = tb_edges + 1;
      tb_dr_count = tb_dr_count + 1;
      t_fall = t_rise + half + tb_drv_below(2 * tb_tx_jitter + 1) - tb_tx_jitter;
      #(t_fall - $time);
      while (tb_drv_hold_high) @(negedge clk);
      pcm_clk         = 1'b0;
      tb_drv_next_nom = t_nom + tb_tx_period;
    end
  end

  // ---------------------------------------------------------------- generator
  task automatic gen_put(input reg value);
    reg bit_value;
    while (tb_q_count >= QUEUE_SIZE) @(negedge clk);
    bit_value = value;
    if (tb_gen_ber_ppm > 0 && tb_below(1000000) < tb_gen_ber_ppm) begin
      bit_value    = ~bit_value;
      tb_gen_flips = tb_gen_flips + 1;
    end
    tb_q_bit[(tb_q_head+tb_q_count)%QUEUE_SIZE] = bit_value;
    tb_q_count                                  = tb_q_count + 1;
    tb_gen_count                                = tb_gen_count + 1;
    tb_gen_window                               = {tb_gen_window[30:0], bit_value};
  endtask

  task automatic gen_byte(input [7:0] value);
    integer i;
    for (i = 7; i >= 0; i = i - 1) gen_put(value[i]);
  endtask

  function integer gen_popcount(input [31:0] value);
    gen_popcount = $countones(value);
  endfunction

  // Is the window of L bits within tb_gen_guard errors of the pattern or its complement?
  function reg gen_window_bad(input [31:0] window, input integer sync_bits, input [31:0] pattern);
    reg     [31:0] mask;
    integer        errors;
    mask           = (sync_bits >= 32) ? 32'hFFFF_FFFF : ((32'd1 << sync_bits) - 1);
    errors         = gen_popcount((window ^ pattern) & mask);
    gen_window_bad = (errors <= tb_gen_guard) || (sync_bits - errors <= tb_gen_guard);
  endfunction

  // Random bits with no window within the guard of the pattern or its complement ending at any
  // of them; before a sync also none ending inside it (the whole run is redrawn until so).
  task automatic gen_random_clean(input integer count, input reg before_sync);
    integer        i;
    integer        j;
    integer        tries;
    reg            value;
    reg            bad;
    reg            run_bit[0:16383];
    reg     [31:0] window;
    integer        l_bits;
    l_bits = 8 * tb_g_s;
    if (!before_sync || count > 16384) begin
      for (i = 0; i < count; i = i + 1) begin
        value = tb_below(2);
        if (gen_window_bad({tb_gen_window[30:0], value}, l_bits, tb_g_pattern)) value = ~value;
        gen_put(value);
      end
    end else begin
      bad   = 1'b1;
      tries = 0;
      while (bad) begin
        bad    = 1'b0;
        window = tb_gen_window;
        for (i = 0; i < count; i = i + 1) begin
          value = tb_below(2);
          if (gen_window_bad({window[30:0], value}, l_bits, tb_g_pattern)) value = ~value;
          if (gen_window_bad({window[30:0], value}, l_bits, tb_g_pattern)) bad = 1'b1;
          run_bit[i] = value;
          window     = {window[30:0], value};
        end
        for (j = 1; j < l_bits; j = j + 1) begin
          window = {window[30:0], tb_g_pattern[l_bits-j]};
          if (gen_window_bad(window, l_bits, tb_g_pattern)) bad = 1'b1;
        end
        tries = tries + 1;
        if (tries > 500) begin
          $display("ERROR: no clean run of %0d bits before the sync found", count);
          tb_fail("generator");
        end
      end
      for (i = 0; i < count; i = i + 1) gen_put(run_bit[i]);
    end
  endtask

  // Fills tb_fr_word with frame seq: sync, sequence number, data, the ID word if one is set.
  task automatic gen_build(input integer seq);
    integer k;
    for (k = 0; k < tb_g_n; k = k + 1) begin
      if (k < tb_g_s) tb_fr_word[k] = tb_g_pattern[8*(tb_g_s-1-k)+:8];
      else if (k == tb_g_s) tb_fr_word[k] = seq[7:0];
      else tb_fr_word[k] = tb_data_word(seq, k);
    end
    if (tb_fr_id_pos >= 0 && tb_fr_id_pos < tb_g_n) tb_fr_word[tb_fr_id_pos] = tb_fr_id_val[7:0];
  endtask

  // Emits the built frame: sync complemented if asked, sync_errors distinct sync bits flipped,
  // slip 1 drops frame bit slip_pos, slip 2 adds a bit after it.
  task automatic gen_emit(input integer sync_errors, input reg comp, input integer slip,
                          input integer slip_pos);
    integer i;
    integer pick;
    reg     flip   [0:31];
    reg     value;
    integer l_bits;
    l_bits = 8 * tb_g_s;
    for (i = 0; i < 32; i = i + 1) flip[i] = 1'b0;
    for (i = 0; i < sync_errors && i < l_bits; i = i + 1) begin
      pick = tb_below(l_bits);
      while (flip[pick]) pick = (pick + 1) % l_bits;
      flip[pick] = 1'b1;
    end
    for (i = 0; i < 8 * tb_g_n; i = i + 1) begin
      value = tb_fr_word[i/8][7-(i%8)];
      if (i < l_bits) value = value ^ comp ^ flip[i];
      if (i == l_bits - 1) tb_last_sync_end = tb_gen_count;
      if (!(slip == 1 && i == slip_pos)) gen_put(value);
      if (slip == 2 && i == slip_pos) gen_put(tb_below(2));
    end
    tb_fr_seq = tb_fr_seq + 1;
  endtask

  task automatic gen_frames(input integer count, input integer sync_errors);
    integer i;
    for (i = 0; i < count; i = i + 1) begin
      gen_build(tb_fr_seq);
      gen_emit(sync_errors, 1'b0, 0, 0);
    end
  endtask

  // ---------------------------------------------------------------- test helpers
  task automatic tb_set_cfg(input [31:0] pattern, input integer sync_len, input integer frame_len,
                            input integer check_frames, input integer flywheel);
    @(negedge clk);
    cfg_sync_pattern    = pattern;
    cfg_sync_len        = sync_len[2:0];
    cfg_frame_len       = frame_len[10:0];
    cfg_check_frames    = check_frames[2:0];
    cfg_flywheel_frames = flywheel[3:0];
    tb_g_s              = tb_clamp_s(sync_len);
    tb_g_n              = tb_clamp_n(frame_len, tb_g_s);
    tb_g_pattern        = pattern;
  endtask

  task automatic tb_set_tol(input integer search_tol, input integer check_tol,
                            input integer lock_tol);
    @(negedge clk);
    cfg_search_tol = search_tol[2:0];
    cfg_check_tol  = check_tol[2:0];
    cfg_lock_tol   = lock_tol[2:0];
  endtask

  task automatic tb_restart(input integer cycles);
    @(negedge clk);
    restart = 1'b1;
    repeat (cycles) @(negedge clk);
    restart = 1'b0;
  endtask

  // Waits until the driver has sent every queued bit and the model has taken its event.
  task automatic tb_drain();
    while (md_last_event_bit < tb_gen_count - 1 && !tb_finished) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  task automatic tb_wait_bit(input integer bit_num);
    while (md_last_event_bit < bit_num && !tb_finished) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic tb_expect(input reg condition, input string what);
    if (!condition) begin
      $display("ERROR: edge %0d: %s", tb_edges, what);
      tb_fail(what);
    end
  endtask

  task automatic tb_bit_period(input integer period_units);
    tb_tx_period = period_units;
  endtask

  // ---------------------------------------------------------------- tests
  localparam [31:0] PAT32 = 32'hFE6B_2840;
  localparam [31:0] PAT24 = 32'h00FA_F320;
  localparam [31:0] PAT16 = 32'h0000_EB90;
  localparam [31:0] PAT8 = 32'h0000_00E4;

  function [31:0] tb_pattern_for(input integer sync_words);
    case (sync_words)
      1:       tb_pattern_for = PAT8;
      2:       tb_pattern_for = PAT16;
      3:       tb_pattern_for = PAT24;
      default: tb_pattern_for = PAT32;
    endcase
  endfunction

  // One acquisition: restart into the given geometry, a clean prefix of random length, frames;
  // LOCK must come at the first sync's last bit + C x F.
  task automatic tb_acquire_one(input integer sync_words, input integer frame_words,
                                input integer check_frames, input integer extra_frames);
    integer n0;
    integer predicted;
    integer frame_bits;
    tb_set_cfg(tb_pattern_for(sync_words), sync_words, frame_words, check_frames, 3);
    tb_restart(1);
    frame_bits = 8 * tb_g_n;
    gen_random_clean(8 + tb_below(frame_bits), 1'b1);
    gen_build(tb_fr_seq);
    gen_emit(0, 1'b0, 0, 0);
    n0 = tb_last_sync_end;
    gen_frames(check_frames + extra_frames, 0);
    predicted = n0 + check_frames * frame_bits;
    tb_drain();
    tb_expect(md_last_check_entry == n0, "acquire_first_match_not_at_sync");
    $display("PERF fs_acquire S=%0d N=%0d C=%0d lock_bit=%0d predicted=%0d", tb_g_s, tb_g_n,
             check_frames, md_last_lock_entry, predicted);
    tb_expect(md_last_lock_entry == predicted, "lock_not_at_predicted_bit");
    tb_expect(md_state == ST_LOCK, "acquire_not_locked");
  endtask

  task automatic run_fs_acquire();
    integer c_frames;
    integer s_words;
    sb_content_check = 1'b1;
    for (c_frames = 1; c_frames <= 7; c_frames = c_frames + 1)
      tb_acquire_one(4, 12 + tb_below(40), c_frames, 2);
    for (s_words = 1; s_words <= 4; s_words = s_words + 1) begin
      tb_acquire_one(s_words, s_words + 1, 3, 3);
      tb_acquire_one(s_words, s_words + 2 + tb_below(60), 1 + tb_below(7), 2);
    end
    tb_acquire_one(2, 1024, 3, 1);
    tb_acquire_one(4, 1024, 1, 1);
  endtask

  task automatic tb_base_cfg(input integer sync_words, input integer frame_words);
    @(negedge clk);
    cfg_polarity        = 2'd0;
    cfg_line_code       = 3'd0;
    cfg_slip_window     = 1'b0;
    cfg_sf_mode         = 2'd0;
    cfg_sf_id_pos       = 10'd0;
    cfg_subframe_len    = 9'd1;
    cfg_sf_check_frames = 3'd3;
    tb_tx_code          = 0;
    tb_tx_invert        = 1'b0;
    tb_fr_id_pos        = -1;
    tb_set_cfg(tb_pattern_for(sync_words), sync_words, frame_words, 3, 3);
    tb_set_tol(0, 0, 0);
  endtask

  // Gets to LOCK on a clean stream in the current configuration.
  task automatic tb_lock_up();
    tb_restart(1);
    gen_random_clean(8 + tb_below(64), 1'b1);
    gen_frames(md_c + 2, 0);
    tb_drain();
    tb_expect(md_state == ST_LOCK, "lock_up_failed");
  endtask

  // The sync ending at the generator's next sync end is watched: the model records the state it
  // was tested in and the test's result, and the test compares with what the tolerance says.
  task automatic tb_watch_next(input integer sync_errors);
    gen_build(tb_fr_seq);
    tb_watch_bit = tb_gen_count + 8 * tb_g_s - 1;
    gen_emit(sync_errors, 1'b0, 0, 0);
  endtask

  task automatic tb_expect_watch(input integer state, input reg hit, input string what);
    tb_wait_bit(tb_watch_bit);
    if (md_watch_state != state || md_watch_hit != hit) begin
      $display("ERROR: bit %0d tested in %s hit %b, expected %s hit %b", tb_watch_bit,
               tb_state_name(md_watch_state), md_watch_hit, tb_state_name(state), hit);
      tb_fail(what);
    end
  endtask

  task automatic run_fs_tolerance_edges();
    integer tol;
    integer extra;
    sb_content_check = 1'b0;
    tb_base_cfg(4, 24);
    for (tol = 0; tol <= 7; tol = tol + 1) begin
      for (extra = 0; extra <= 1; extra = extra + 1) begin
        // SEARCH: t_s + extra errors in the first sync, after random bits kept clear of it.
        tb_set_tol(tol, 7, 7);
        tb_restart(1);
        tb_gen_guard = tol + 1;
        gen_random_clean(40 + tb_below(100), 1'b1);
        tb_gen_guard = 0;
        tb_watch_next(tol + extra);
        gen_frames(1, 0);
        tb_expect_watch(ST_SEARCH, extra == 0, "search_tolerance_edge");
        tb_drain();
        // CHECK: a clean first match, then t_c + extra errors at the check.
        tb_set_tol(0, tol, 7);
        tb_restart(1);
        gen_random_clean(40 + tb_below(100), 1'b1);
        gen_frames(1, 0);
        tb_watch_next(tol + extra);
        gen_frames(1, 0);
        tb_expect_watch(ST_CHECK, extra == 0, "check_tolerance_edge");
        tb_drain();
        // LOCK: t_l + extra errors in a sync while locked.
        tb_set_tol(0, 0, tol);
        tb_lock_up();
        tb_watch_next(tol + extra);
        gen_frames(1, 0);
        tb_expect_watch(ST_LOCK, extra == 0, "lock_tolerance_edge");
        tb_drain();
        tb_expect(md_state == ST_LOCK, "lock_not_regained");
      end
    end
    $display("PERF fs_tolerance_edges t=0..7 in SEARCH, CHECK and LOCK: t hits, t+1 misses");
  endtask

  task automatic run_fs_flywheel();
    integer round;
    integer flywheel;
    integer misses;
    integer count_before;
    sb_content_check = 1'b1;
    tb_base_cfg(2, 10);
    for (round = 0; round < 4; round = round + 1) begin
      flywheel = (round == 0) ? 1 : ((round == 1) ? 15 : 1 + tb_below(15));
      tb_set_cfg(PAT16, 2, 8 + tb_below(20), 3, flywheel);
      tb_set_tol(0, 0, 1 + tb_below(3));
      tb_lock_up();
      // W misses (some corrupted beyond t_l, some replaced by random bits) are held, then a hit.
      count_before = md_trans[ST_FLYWHEEL][ST_SEARCH];
      for (misses = 0; misses < flywheel; misses = misses + 1)
      gen_frames(1, md_tl + 1 + tb_below(4));
      gen_frames(2, 0);
      tb_drain();
      tb_expect(md_trans[ST_FLYWHEEL][ST_SEARCH] == count_before, "flywheel_w_misses_lost_lock");
      tb_expect(md_state == ST_LOCK, "flywheel_hit_not_lock");
      // W + 1 misses: SEARCH at the last one's sync.
      for (misses = 0; misses <= flywheel; misses = misses + 1)
      gen_frames(1, md_tl + 1 + tb_below(4));
      tb_drain();
      $display("PERF fs_flywheel W=%0d search_bit=%0d predicted=%0d", flywheel,
               md_last_to[ST_SEARCH], tb_last_sync_end);
      tb_expect(md_trans[ST_FLYWHEEL][ST_SEARCH] == count_before + 1, "flywheel_not_exhausted");
      tb_expect(md_last_to[ST_SEARCH] == tb_last_sync_end, "flywheel_exhausted_late");
      gen_frames(5, 0);
      tb_drain();
    end
  endtask

  task automatic run_fs_slip();
    integer round;
    integer count_before;
    integer pos;
    sb_content_check = 1'b0;
    tb_base_cfg(2, 16);
    @(negedge clk);
    cfg_slip_window = 1'b1;
    tb_set_tol(0, 0, 1);
    tb_lock_up();
    for (round = 0; round < 8; round = round + 1) begin
      count_before = md_slips;
      pos          = 8 * tb_g_s + tb_below(8 * (tb_g_n - tb_g_s));
      gen_build(tb_fr_seq);
      gen_emit(0, 1'b0, 1 + (round % 2), pos);
      // In the later rounds the realigned sync carries an error within t_l: the frame is found
      // with the errors of the slipped position.
      gen_frames(1, (round >= 4) ? 1 : 0);
      gen_frames(1, 0);
      tb_drain();
      tb_expect(md_slips == count_before + 1, "slip_not_counted");
      tb_expect(md_trans[ST_LOCK][ST_FLYWHEEL] == 0, "slip_lost_lock");
    end
    $display("PERF fs_slip window_on slips=%0d early=%0d late=%0d lock_losses=%0d", md_slips,
             md_early_slips, md_late_slips, md_lock_losses);
    tb_expect(md_early_slips > 0 && md_late_slips > 0, "slip_kinds");
    // Early and late both hitting, on time missing: pattern 0xAA lets the window two bits
    // apart match; early wins.
    tb_set_cfg(32'h0000_AAAA, 2, 12, 3, 3);
    tb_lock_up();
    count_before = md_early_slips;
    gen_build(tb_fr_seq);
    gen_emit(0, 1'b0, 1, 8 * 12 - 1);
    // The word after the next sync continues the alternation, so the late window hits too.
    gen_build(tb_fr_seq);
    tb_fr_word[2] = 8'hAA;
    gen_emit(0, 1'b0, 0, 0);
    gen_frames(2, 0);
    tb_drain();
    tb_expect(md_early_slips == count_before + 1, "early_late_both_not_early");
    // Window off: a slip goes to FLYWHEEL, then SEARCH and relock.
    tb_set_cfg(PAT16, 2, 16, 3, 2);
    @(negedge clk);
    cfg_slip_window = 1'b0;
    tb_lock_up();
    count_before = md_lock_losses;
    gen_build(tb_fr_seq);
    gen_emit(0, 1'b0, 2, 40);
    gen_frames(8, 0);
    tb_drain();
    tb_expect(md_lock_losses == count_before + 1, "slip_off_no_loss");
    tb_expect(md_state == ST_LOCK, "slip_off_no_relock");
  endtask

  task automatic run_fs_false_sync();
    integer frame_bits;
    integer true_end;
    integer k;
    sb_content_check = 1'b0;
    tb_base_cfg(2, 20);
    frame_bits = 8 * tb_g_n;
    // A false match before the first true sync, with the true sync inside the false frame.
    tb_restart(1);
    gen_random_clean(30, 1'b1);
    gen_byte(8'hEB);
    gen_byte(8'h90);
    gen_random_clean(37, 1'b1);
    gen_frames(1, 0);
    true_end = tb_last_sync_end;
    gen_frames(4, 0);
    tb_drain();
    $display("PERF fs_false_sync alternate lock_bit=%0d predicted=%0d", md_last_lock_entry,
             true_end + 3 * frame_bits);
    tb_expect(md_last_lock_entry == true_end + 3 * frame_bits, "alternate_not_taken");
    // Two false matches inside one frame before the true sync: one frame late.
    tb_restart(1);
    gen_random_clean(30, 1'b1);
    gen_byte(8'hEB);
    gen_byte(8'h90);
    gen_random_clean(21, 1'b1);
    gen_byte(8'hEB);
    gen_byte(8'h90);
    gen_random_clean(17, 1'b1);
    gen_frames(1, 0);
    true_end = tb_last_sync_end;
    gen_frames(5, 0);
    tb_drain();
    $display("PERF fs_false_sync two_false lock_bit=%0d predicted=%0d", md_last_lock_entry,
             true_end + 4 * frame_bits);
    tb_expect(md_last_lock_entry == true_end + 4 * frame_bits, "two_false_not_one_late");
    // The check misses at the predicted bit (t_c = 0, two errors) but the search test hits
    // there (t_s = 2): CHECK starts again from that bit, and lock comes C frames after it.
    tb_base_cfg(4, 20);
    tb_set_tol(2, 0, 0);
    tb_restart(1);
    k = md_check_restarts;
    gen_random_clean(30, 1'b1);
    gen_frames(1, 0);
    gen_frames(1, 2);
    true_end = tb_last_sync_end;
    gen_frames(4, 0);
    tb_drain();
    $display("PERF fs_false_sync search_hit_at_predicted lock_bit=%0d predicted=%0d",
             md_last_lock_entry, true_end + 3 * 8 * tb_g_n);
    tb_expect(md_check_restarts == k + 1, "no_check_restart_at_predicted");
    tb_expect(md_last_lock_entry == true_end + 3 * 8 * tb_g_n, "restart_lock_not_at_bit");
    tb_base_cfg(2, 20);
    // A false match repeating at the frame length locks on it (it is a sync by every test).
    tb_restart(1);
    gen_random_clean(30, 1'b1);
    for (k = 0; k < 6; k = k + 1) begin
      gen_build(tb_fr_seq);
      tb_fr_word[6] = 8'hEB;
      tb_fr_word[7] = 8'h90;
      gen_emit(3, 1'b0, 0, 0);
    end
    tb_drain();
    tb_expect(md_state == ST_LOCK, "false_repeat_no_lock");
  endtask

  task automatic run_fs_polarity();
    integer mode;
    sb_content_check = 1'b1;
    for (mode = 0; mode < 4; mode = mode + 1) begin
      tb_base_cfg(3, 14);
      tb_tx_invert = (mode != 3);
      @(negedge clk);
      cfg_polarity = (mode == 0) ? 2'd2 : ((mode == 1) ? 2'd0 : ((mode == 2) ? 2'd1 : 2'd3));
      if (mode == 3) begin
        // Complemented-sync mode reads auto as normal: a normal stream locks normal.
        cfg_sf_mode      = 2'd2;
        cfg_subframe_len = 9'd4;
      end
      tb_restart(1);
      gen_random_clean(50, 1'b1);
      gen_frames(6, 0);
      tb_drain();
      if (mode == 1)
        tb_expect(md_trans[ST_SEARCH][ST_CHECK] == 0 || md_state != ST_LOCK,
                  "fixed_normal_found_inverted");
      else tb_expect(md_state == ST_LOCK, "polarity_no_lock");
      if (mode == 0 || mode == 2) tb_expect(md_cur_inv == 1'b1, "not_inverted");
      if (mode == 3) tb_expect(md_cur_inv == 1'b0, "comp_mode_auto_not_normal");
    end
  endtask

  task automatic run_fs_line_codes();
    integer code;
    integer rate;
    integer period_units;
    sb_content_check = 1'b1;
    for (rate = 0; rate < 5; rate = rate + 1) begin
      period_units = (rate == 0) ? 100 : ((rate == 1) ? 120 : ((rate == 2) ? 150 : ((rate == 3) ? 400 :
                                                                              2000)));
      // Every code: 3, 4, 5 and 7 sent as NRZ-L; RNRZ-L joined mid-stream (the randomizer keeps
      // its state from round to round, the block's register has taken the other codes' levels).
      for (code = 0; code < 8; code = code + 1) begin
        tb_base_cfg(2, (rate == 4) ? 6 : 16);
        tb_bit_period(period_units);
        tb_tx_code = (code == 1 || code == 2 || code == 6) ? code : 0;
        @(negedge clk);
        cfg_line_code = code[2:0];
        tb_restart(1);
        gen_random_clean(20, 1'b1);
        gen_frames((rate == 4) ? 5 : 8, 0);
        tb_drain();
        tb_expect(md_state == ST_LOCK, "line_code_no_lock");
      end
    end
    tb_bit_period(100);
    run_rnrzl_cases();
  endtask

  // RNRZ-L: from the start state after reset (decoded from the first bit: the first sync, at
  // once, is a match), joined mid-stream after reset (up to 15 bits wrong, then lock), inverted
  // with auto polarity (words complemented back, out_inverted).
  task automatic run_rnrzl_cases();
    integer round;
    integer start_bit;
    for (round = 0; round < 3; round = round + 1) begin
      tb_base_cfg(4, 24);
      tb_tx_code = 6;
      @(negedge clk);
      cfg_line_code = 3'd6;
      if (round == 2) begin
        cfg_polarity = 2'd2;
        tb_tx_invert = 1'b1;
      end
      tb_rz_state(round == 0);
      tb_reset_pulse(1'b0);
      start_bit = tb_gen_count;
      gen_frames(6, 0);
      tb_drain();
      $display(
          "PERF fs_line_codes RNRZ-L %s: first match bit %0d (stream from bit %0d), lock bit %0d",
          (round == 0) ? "from the start state" : ((round == 1) ? "joined mid-stream" : "inverted, auto polarity"),
          md_last_check_entry, start_bit, md_last_lock_entry);
      tb_expect(md_state == ST_LOCK, "rnrzl_no_lock");
      if (round == 0) tb_expect(md_last_check_entry == start_bit + 31, "rnrzl_first_sync_missed");
      if (round == 2) tb_expect(md_cur_inv == 1'b1, "rnrzl_not_inverted");
    end
    tb_tx_invert = 1'b0;
  endtask

  // The generator's randomizer: the start state (all ones), or a random state of a stream that
  // runs already.
  task automatic tb_rz_state(input reg start);
    tb_tx_rz = start ? 15'h7FFF : tb_below(32767) + 1;
  endtask

  // The generator's randomizer against the worked example of the shared wrappers'
  // specification: 32 zeros from the start state give 0x0002000C, bit 0 first (MSB).
  task automatic tb_check_randomizer();
    reg     [14:0] state;
    reg     [31:0] line_bits;
    reg            line_bit;
    integer        k;
    state = 15'h7FFF;
    for (k = 0; k < 32; k = k + 1) begin
      {state, line_bit} = tb_rz_step(state, 1'b0);
      line_bits[31-k]   = line_bit;
    end
    if (line_bits != 32'h0002_000C) begin
      $display("ERROR: randomizer gives %h for 32 zeros, the example %h", line_bits, 32'h0002_000C);
      tb_fail("randomizer_model");
    end
  endtask

  task automatic run_fs_bit_errors(input integer bits_each);
    integer rate;
    integer ppm;
    integer start;
    integer flips0;
    integer found0;
    integer fly0;
    integer losses0;
    sb_content_check = 1'b0;
    for (rate = 0; rate < 3; rate = rate + 1) begin
      tb_base_cfg(4, 32 + tb_below(32));
      @(negedge clk);
      cfg_slip_window = rate[0];
      cfg_polarity    = 2'd2;
      // At the highest rate tight tolerances, so that syncs are missed and flywheel, lock loss
      // and reacquisition come under random errors too.
      if (rate == 2) tb_set_tol(tb_below(2), tb_below(2), tb_below(2));
      else tb_set_tol(1 + tb_below(3), 2 + tb_below(3), 3 + tb_below(5));
      tb_set_cfg(PAT32, 4, tb_g_n, 3, 4);
      tb_restart(1);
      ppm            = (rate == 0) ? 100 : ((rate == 1) ? 1000 : 10000);
      flips0         = tb_gen_flips;
      found0         = md_frames_found;
      fly0           = md_frames_fly;
      losses0        = md_lock_losses;
      tb_gen_ber_ppm = ppm;
      start          = tb_gen_count;
      while (tb_gen_count - start < bits_each) gen_frames(1, 0);
      tb_gen_ber_ppm = 0;
      tb_drain();
      $display(
          "PERF fs_bit_errors ber=%0d/1e6 bits=%0d flipped=%0d found_frames=%0d flywheel_frames=%0d lock_losses=%0d words_checked=%0d",
          ppm, tb_gen_count - start, tb_gen_flips - flips0, md_frames_found - found0,
          md_frames_fly - fly0, md_lock_losses - losses0, sb_checked_words);
    end
  endtask

  task automatic run_fs_subframe_id();
    integer round;
    integer fly_before;
    integer k_frames;
    integer sub_len;
    integer frame;
    integer id_pos;
    sb_content_check = 1'b1;
    for (round = 0; round < 6; round = round + 1) begin
      k_frames = (round % 3 == 0) ? 1 : ((round % 3 == 1) ? 3 : 7);
      sub_len  = (round < 2) ? 2 : ((round < 4) ? 256 : 1 + tb_below(20));
      tb_base_cfg(2, 12);
      id_pos           = (round % 3 == 0) ? 2 : ((round % 3 == 1) ? 11 : 5);
      // An ID at word S takes the place of the sequence number the content check reads.
      sb_content_check = (id_pos != 2);
      @(negedge clk);
      cfg_sf_mode         = 2'd1;
      cfg_sf_id_pos       = id_pos[9:0];
      cfg_subframe_len    = sub_len[8:0];
      cfg_sf_check_frames = k_frames[2:0];
      tb_fr_id_pos        = id_pos;
      tb_fr_id_val        = tb_below(sub_len);
      tb_restart(1);
      gen_random_clean(20, 1'b1);
      for (frame = 0; frame < 12 + k_frames; frame = frame + 1) begin
        gen_build(tb_fr_seq);
        gen_emit(0, 1'b0, 0, 0);
        tb_fr_id_val = (tb_fr_id_val + 1) % sub_len;
      end
      tb_drain();
      tb_expect(md_sf_lock == 1'b1, "sf_id_no_lock");
      // A bad ID drops it (in some rounds one at or above M, which is no ID at all); the count
      // from there gives it back.
      if (sub_len < 256 && round % 2 == 0) begin
        gen_build(tb_fr_seq);
        tb_fr_word[id_pos] = sub_len + tb_below(256 - sub_len);
        gen_emit(0, 1'b0, 0, 0);
      end
      tb_fr_id_val = (tb_fr_id_val + 3) % sub_len;
      for (frame = 0; frame < 10; frame = frame + 1) begin
        gen_build(tb_fr_seq);
        gen_emit(0, 1'b0, 0, 0);
        tb_fr_id_val = (tb_fr_id_val + 1) % sub_len;
      end
      tb_drain();
      tb_expect(md_sf_lock == 1'b1, "sf_id_no_relock");
      // Two missing syncs in a row (W = 3): the flywheel frames are delivered, the prediction and
      // their IDs count on, the lock holds.
      fly_before = md_frames_fly;
      for (frame = 0; frame < 2; frame = frame + 1) begin
        gen_build(tb_fr_seq);
        gen_emit(3, 1'b0, 0, 0);
        tb_fr_id_val = (tb_fr_id_val + 1) % sub_len;
      end
      for (frame = 0; frame < 4; frame = frame + 1) begin
        gen_build(tb_fr_seq);
        gen_emit(0, 1'b0, 0, 0);
        tb_fr_id_val = (tb_fr_id_val + 1) % sub_len;
      end
      tb_drain();
      tb_expect(md_frames_fly >= fly_before + 2, "sf_id_no_flywheel_frames");
      tb_expect(md_sf_lock == 1'b1, "sf_id_lost_at_flywheel");
    end
    // ID in word 0 (the first sync byte, 0x00 here) with M = 1.
    tb_base_cfg(2, 12);
    tb_set_cfg(32'h0000_00E4, 2, 12, 3, 3);
    @(negedge clk);
    cfg_sf_mode      = 2'd1;
    cfg_sf_id_pos    = 10'd0;
    cfg_subframe_len = 9'd1;
    tb_restart(1);
    gen_random_clean(20, 1'b1);
    gen_frames(10, 0);
    tb_drain();
    tb_expect(md_sf_lock == 1'b1, "sf_id_word0_no_lock");
    tb_fr_id_pos = -1;
  endtask

  task automatic run_fs_subframe_comp();
    integer round;
    integer sub_len;
    integer frame;
    sb_content_check = 1'b1;
    for (round = 0; round < 4; round = round + 1) begin
      sub_len = (round == 0) ? 1 : ((round == 1) ? 2 : 3 + tb_below(6));
      tb_base_cfg(2, 10);
      @(negedge clk);
      cfg_sf_mode      = 2'd2;
      cfg_subframe_len = sub_len[8:0];
      cfg_lock_tol     = 3'd1;
      tb_restart(1);
      gen_random_clean(20, 1'b1);
      for (frame = 0; frame < 4 + 3 * sub_len; frame = frame + 1) begin
        gen_build(tb_fr_seq);
        gen_emit(0, (frame % sub_len) == 0, 0, 0);
      end
      tb_drain();
      tb_expect(md_sf_lock == 1'b1, "sf_comp_no_lock");
      if (sub_len > 2) begin
        // A missing mark drops it, with a flywheel frame in between the next ones.
        for (frame = 0; frame < 2 * sub_len; frame = frame + 1) begin
          gen_build(tb_fr_seq);
          gen_emit((frame == 1) ? 6 : 0, (frame % sub_len) == 0 && frame != 0, 0, 0);
        end
        tb_drain();
        tb_expect(md_sf_lock_falls > 0, "sf_comp_no_loss");
        // A mark out of place.
        for (frame = 0; frame < 3 * sub_len; frame = frame + 1) begin
          gen_build(tb_fr_seq);
          gen_emit(0, (frame % sub_len) == 0 || frame == 2 * sub_len + 1, 0, 0);
        end
        tb_drain();
      end
    end
  endtask

  task automatic run_fs_restart();
    integer round;
    integer wait_bits;
    integer offset;
    integer sync_end;
    integer bit_edge;
    sb_content_check = 1'b0;
    tb_base_cfg(2, 14);
    tb_set_tol(1, 1, 2);
    for (round = 0; round < 24; round = round + 1) begin
      tb_restart(1);
      gen_random_clean(20, 1'b1);
      gen_frames(8, (round % 5 == 4) ? 5 : 0);
      // Restart at a random point of the stream: in SEARCH, CHECK, LOCK or FLYWHEEL.
      wait_bits = tb_below(8 * tb_g_n * 6);
      tb_wait_bit(tb_gen_count - 8 * tb_g_n * 8 + wait_bits);
      repeat (tb_below(5)) @(negedge clk);
      if (round % 6 == 5) begin
        // Restart held for many bits, with a new configuration.
        tb_set_cfg(tb_pattern_for(1 + tb_below(4)), 1 + tb_below(4), 8 + tb_below(10), 3, 3);
        tb_restart(50 + tb_below(200));
      end else begin
        tb_restart(1 + tb_below(3));
      end
      tb_drain();
    end
    // Bits in flight: a restart at edge E + offset of a sync's last bit. From E + 2 to E + 5
    // the bit is never tested; at E + 1 it is the first bit taken after the restart, so it is an
    // event in SEARCH but no search (the window is not full); at E + 6 it hits before it.
    tb_base_cfg(4, 16);
    for (offset = 1; offset <= 6; offset = offset + 1) begin
      tb_restart(1);
      gen_random_clean(40, 1'b1);
      gen_frames(1, 0);
      sync_end = tb_last_sync_end;
      gen_random_clean(100, 1'b0);
      tb_watch_bit   = sync_end;
      md_watch_state = -1;
      while (tb_dr_count <= sync_end) @(negedge clk);
      bit_edge = tb_dr_e[sync_end%DRV_RING];
      tb_expect(tb_edges < bit_edge + offset, "restart_offset_setup");
      while (tb_edges < bit_edge + offset - 1) @(negedge clk);
      restart = 1'b1;
      @(negedge clk);
      restart = 1'b0;
      tb_drain();
      if (offset == 1)
        tb_expect(md_watch_state == ST_SEARCH && !md_watch_hit, "restart_first_bit_searched");
      else if (offset == 6)
        tb_expect(md_watch_state == ST_SEARCH && md_watch_hit, "restart_bit_not_tested");
      else tb_expect(md_watch_state == -1, "restart_bit_in_flight_tested");
    end
    tb_watch_bit = -1;
    // Restart in FLYWHEEL, in the frame after a missing sync, and in CHECK, between checks.
    tb_base_cfg(2, 14);
    tb_set_tol(0, 0, 0);
    tb_lock_up();
    gen_frames(1, 4);
    gen_frames(2, 0);
    tb_wait_bit(tb_last_sync_end - 16 * tb_g_n + 20);
    tb_expect(md_state == ST_FLYWHEEL, "restart_flywheel_setup");
    tb_restart(1);
    tb_drain();
    tb_restart(1);
    gen_random_clean(20, 1'b1);
    gen_frames(2, 0);
    tb_wait_bit(tb_last_sync_end - 30);
    tb_expect(md_state == ST_CHECK, "restart_check_setup");
    tb_restart(1);
    tb_drain();
  endtask

  task automatic run_fs_config();
    integer round;
    sb_content_check = 1'b0;
    tb_base_cfg(2, 14);
    tb_lock_up();
    // Every field changed while locked: no effect until the next search.
    for (round = 0; round < 10; round = round + 1) begin
      @(negedge clk);
      cfg_sync_pattern    = tb_next(tb_below(1 << 30));
      cfg_sync_len        = tb_below(8);
      cfg_frame_len       = tb_below(2048);
      cfg_search_tol      = tb_below(8);
      cfg_check_tol       = tb_below(8);
      cfg_lock_tol        = tb_below(8);
      cfg_check_frames    = tb_below(8);
      cfg_flywheel_frames = tb_below(16);
      cfg_polarity        = tb_below(4);
      cfg_line_code       = tb_below(8);
      cfg_slip_window     = tb_below(2);
      cfg_sf_mode         = tb_below(4);
      cfg_sf_id_pos       = tb_below(1024);
      cfg_subframe_len    = tb_below(512);
      cfg_sf_check_frames = tb_below(8);
      gen_frames(1, 0);
    end
    tb_drain();
    tb_expect(md_state == ST_LOCK, "config_change_broke_lock");
    // Out-of-range values clamped at the sample: each tried once, with a stream that fits.
    for (round = 0; round < 8; round = round + 1) begin
      tb_base_cfg(2, 14);
      case (round)
        0: tb_set_cfg(PAT8, 0, 14, 3, 3);
        1: tb_set_cfg(PAT32, 7, 14, 3, 3);
        2: tb_set_cfg(PAT16, 2, 1, 3, 3);
        3: tb_set_cfg(PAT16, 2, 2000, 3, 3);
        4: tb_set_cfg(PAT16, 2, 14, 0, 3);
        5: tb_set_cfg(PAT16, 2, 14, 3, 0);
        6: begin
          @(negedge clk);
          cfg_subframe_len    = 9'd0;
          cfg_sf_mode         = 2'd1;
          cfg_sf_id_pos       = 10'd2;
          cfg_sf_check_frames = 3'd0;
          tb_fr_id_pos        = 2;
          tb_fr_id_val        = 0;
        end
        default: begin
          @(negedge clk);
          cfg_subframe_len = 9'd300;
          cfg_sf_mode      = 2'd3;
          cfg_line_code    = 3'd3;
        end
      endcase
      tb_restart(1);
      gen_random_clean(20, 1'b1);
      gen_frames((round == 3) ? 4 : 8, 0);
      if (round == 5) gen_frames(2, 7);
      tb_drain();
      tb_fr_id_pos = -1;
    end
  endtask

  task automatic tb_reset_pulse(input reg clock_high);
    tb_drv_hold      = 1'b1;
    tb_drv_hold_high = clock_high;
    if (clock_high) while (!pcm_clk) #1;
    else while (tb_drv_busy) #1;
    // Asserted and released between clk edges, never at one.
    repeat (1 + tb_below(3)) @(negedge clk);
    #(1 + tb_below(CLK_UNITS / 2 - 2));
    md_resets_in[md_state] = md_resets_in[md_state] + 1;
    if (tb_debug) $display("DEBUG: reset at edge %0d, %0d bits driven", tb_edges, tb_dr_count);
    rst_n = 1'b0;
    repeat (3 + tb_below(5)) @(negedge clk);
    #(1 + tb_below(CLK_UNITS / 2 - 2));
    rst_n = 1'b1;
    repeat (12) @(negedge clk);
    tb_drv_hold_high = 1'b0;
    tb_drv_hold      = 1'b0;
  endtask

  task automatic run_fs_reset();
    integer round;
    sb_content_check = 1'b0;
    tb_base_cfg(2, 12);
    tb_set_tol(1, 1, 2);
    for (round = 0; round < 16; round = round + 1) begin
      tb_restart(1);
      gen_random_clean(20, 1'b1);
      gen_frames(10, (round % 4 == 3) ? 4 : 0);
      tb_wait_bit(tb_gen_count - 8 * tb_g_n * 10 + tb_below(8 * tb_g_n * 9));
      tb_reset_pulse(round % 3 == 2);
      tb_expect(stat_frames_locked == 0 && stat_slips == 0 && stat_lock_losses == 0,
                "reset_counters");
      tb_drain();
    end
    // Reset in FLYWHEEL, in the frame after a missing sync.
    tb_set_tol(0, 0, 0);
    tb_lock_up();
    gen_frames(1, 4);
    gen_frames(3, 0);
    tb_wait_bit(tb_last_sync_end - 24 * tb_g_n + 20);
    tb_expect(md_state == ST_FLYWHEEL, "reset_flywheel_setup");
    tb_reset_pulse(1'b0);
    tb_drain();
    // Relock: the scoreboard holds the first frame after it to number 0, as at every word.
    tb_lock_up();
  endtask

  task automatic run_fs_random_data(input integer bits);
    sb_content_check = 1'b0;
    tb_base_cfg(4, 64);
    @(negedge clk);
    cfg_polarity = 2'd2;
    tb_restart(1);
    gen_random_clean(bits, 1'b0);
    tb_drain();
    $display("PERF fs_random_data bits=%0d check_entries=%0d (target 0)", bits,
             md_trans[ST_SEARCH][ST_CHECK]);
    tb_expect(md_trans[ST_SEARCH][ST_CHECK] == 0, "random_data_left_search");
  endtask

  // A pattern within the search tolerance of all zeros (only its last two bits set, t_s = 2):
  // after reset the window is zeros, after a restart it holds zeros received before it, so any
  // window that is not yet 8 x S bits since then would match. The stream starts with the sync at
  // once, so the first bit at which the window is full is the sync's last bit, and CHECK must be
  // entered there and nowhere before.
  task automatic tb_window_case(input integer sync_words, input reg by_reset);
    integer n0;
    integer start_bit;
    integer skips0;
    integer entries0;
    integer frame_words;
    frame_words = 2 * sync_words + 4;
    tb_base_cfg(sync_words, frame_words);
    if (by_reset) begin
      tb_set_cfg(32'h0000_0003, sync_words, frame_words, 3, 3);
      tb_set_tol(2, 0, 0);
      tb_reset_pulse(1'b0);
    end else begin
      // Zeros into the window under a pattern far from them, then the restart takes the new one.
      tb_set_cfg(PAT32, 4, 32, 3, 3);
      tb_restart(1);
      repeat (40) gen_put(1'b0);
      tb_drain();
      tb_expect(md_state == ST_SEARCH, "window_zeros_matched_far_pattern");
      tb_set_cfg(32'h0000_0003, sync_words, frame_words, 3, 3);
      tb_set_tol(2, 0, 0);
      tb_restart(1);
    end
    skips0    = md_fill_skips;
    entries0  = md_trans[ST_SEARCH][ST_CHECK];
    start_bit = tb_gen_count;
    gen_frames(5, 0);
    n0 = start_bit + 8 * tb_g_s - 1;
    tb_drain();
    $display(
        "PERF fs_window_fill S=%0d after %s: check_bit=%0d predicted=%0d lock_bit=%0d predicted=%0d skipped=%0d",
        tb_g_s, by_reset ? "reset" : "restart", md_last_check_entry, n0, md_last_lock_entry,
        n0 + 3 * 8 * tb_g_n, md_fill_skips - skips0);
    // The zero-padded windows did match before the sync: the rule was exercised.
    tb_expect(md_fill_skips - skips0 == 8 * tb_g_s - 1, "window_case_not_exercised");
    tb_expect(md_trans[ST_SEARCH][ST_CHECK] == entries0 + 1, "window_extra_check_entry");
    tb_expect(md_last_check_entry == n0, "window_check_not_at_sync");
    tb_expect(md_last_lock_entry == n0 + 3 * 8 * tb_g_n, "window_lock_not_at_bit");
    tb_expect(md_state == ST_LOCK, "window_no_lock");
  endtask

  task automatic run_fs_window_fill();
    integer s_words;
    sb_content_check = 1'b1;
    for (s_words = 1; s_words <= 4; s_words = s_words + 1) begin
      tb_window_case(s_words, 1'b1);
      tb_window_case(s_words, 1'b0);
    end
  endtask

  task automatic run_fs_counters(input integer slips);
    integer k;
    sb_content_check = 1'b0;
    // Shortest frames (S = 1, N = 2), a slip in every frame: slips and frames locked saturate.
    tb_base_cfg(1, 2);
    tb_set_cfg(32'h0000_00E4, 1, 2, 1, 1);
    @(negedge clk);
    cfg_slip_window = 1'b1;
    tb_lock_up();
    for (k = 0; k < slips; k = k + 1) begin
      gen_build(tb_fr_seq);
      gen_emit(0, 1'b0, 1 + (k % 2), 12);
    end
    gen_frames(3, 0);
    tb_drain();
    $display("PERF fs_counters slips=%0d frames_locked=%0d", md_slips, md_frames_locked);
    if (slips >= 65535) tb_expect(md_slips == 65535 && md_frames_locked == 65535, "not_saturated");
    // Lock losses past a few counts.
    for (k = 0; k < 4; k = k + 1) begin
      gen_frames(3, 0);
      gen_frames(3, 4);
      gen_frames(3, 0);
    end
    tb_drain();
    tb_expect(md_lock_losses >= 4, "lock_losses");
  endtask

  // ---------------------------------------------------------------- main
  initial begin : main
    integer i;
    integer j;
    tb_finished         = 1'b0;
    tb_edges            = 0;
    tb_q_head           = 0;
    tb_q_count          = 0;
    tb_gen_count        = 0;
    tb_gen_ber_ppm      = 0;
    tb_gen_flips        = 0;
    tb_gen_window       = 32'd0;
    tb_fr_seq           = 0;
    tb_fr_id_pos        = -1;
    tb_fr_id_val        = 0;
    tb_last_sync_end    = 0;
    tb_watch_bit        = -1;
    md_watch_state      = -1;
    md_watch_hit        = 1'b0;
    tb_gen_guard        = 0;
    tb_tx_period        = 5 * CLK_UNITS;
    tb_tx_jitter        = 2;
    tb_tx_code          = 0;
    tb_tx_invert        = 1'b0;
    tb_tx_level         = 1'b0;
    tb_tx_rz            = 15'h7FFF;
    tb_drv_hold         = 1'b0;
    tb_drv_hold_high    = 1'b0;
    tb_dr_count         = 0;
    md_dec_n            = 0;
    md_evt_n            = 0;
    md_last_event_bit   = -1;
    md_last_check_entry = -1;
    md_last_lock_entry  = -1;
    for (i = 0; i < 4; i = i + 1) begin
      for (j = 0; j < 4; j = j + 1) md_trans[i][j] = 0;
      md_last_to[i]     = -1;
      md_restarts_in[i] = 0;
      md_resets_in[i]   = 0;
    end
    md_early_slips     = 0;
    md_late_slips      = 0;
    md_alt_switches    = 0;
    md_check_restarts  = 0;
    md_words           = 0;
    md_frames_found    = 0;
    md_frames_fly      = 0;
    md_sf_lock_rises   = 0;
    md_sf_lock_falls   = 0;
    md_restart_mid_dlv = 0;
    md_fill_skips      = 0;
    md_last_fill_skip  = -1;
    sb_checked_words   = 0;
    sb_checked_edges   = 0;
    sb_content_check   = 1'b0;
    sb_content_words   = 0;
    sb_frame_seq       = 0;
    md_reset();
    md_state            = ST_SEARCH;
    rst_n               = 1'b0;
    restart             = 1'b0;
    cfg_sync_pattern    = PAT32;
    cfg_sync_len        = 3'd4;
    cfg_frame_len       = 11'd32;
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
    tb_g_s              = 4;
    tb_g_n              = 32;
    tb_g_pattern        = PAT32;
    tb_cycle_limit      = 1000000;
    tb_random_test      = 1'b0;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    // Fixed default seed per test; fs_xinit repeats fs_bit_errors' stimulus.
    if (tb_test == "fs_acquire") begin
      tb_seed        = 41;
      tb_cycle_limit = 3000000;
    end else if (tb_test == "fs_tolerance_edges") begin
      tb_seed        = 42;
      tb_cycle_limit = 2000000;
    end else if (tb_test == "fs_flywheel") begin
      tb_seed = 43;
    end else if (tb_test == "fs_slip") begin
      tb_seed = 44;
    end else if (tb_test == "fs_false_sync") begin
      tb_seed = 45;
    end else if (tb_test == "fs_polarity") begin
      tb_seed = 46;
    end else if (tb_test == "fs_line_codes") begin
      tb_seed        = 47;
      tb_cycle_limit = 2000000;
    end else if (tb_test == "fs_bit_errors" || tb_test == "fs_xinit") begin
      tb_seed        = 48;
      tb_cycle_limit = 6000000;
    end else if (tb_test == "fs_subframe_id") begin
      tb_seed = 49;
    end else if (tb_test == "fs_subframe_comp") begin
      tb_seed = 50;
    end else if (tb_test == "fs_restart") begin
      tb_seed = 51;
    end else if (tb_test == "fs_config") begin
      tb_seed = 52;
    end else if (tb_test == "fs_reset") begin
      tb_seed = 53;
    end else if (tb_test == "fs_random_data") begin
      tb_seed        = 54;
      tb_cycle_limit = 60000000;
      tb_random_test = 1'b1;
      // The full run's further quarters, each on its own seed (the long build only).
    end else if (tb_test == "fs_random_data_2") begin
      tb_seed        = 60;
      tb_random_test = 1'b1;
    end else if (tb_test == "fs_random_data_3") begin
      tb_seed        = 61;
      tb_random_test = 1'b1;
    end else if (tb_test == "fs_random_data_4") begin
      tb_seed        = 62;
      tb_random_test = 1'b1;
    end else if (tb_test == "fs_counters") begin
      tb_seed        = 55;
      tb_cycle_limit = 12000000;
    end else if (tb_test == "fs_window_fill") begin
      tb_seed = 56;
    end else begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    tb_debug = $test$plusargs("debug");
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d", tb_test, tb_seed);
    tb_gen_rng      = tb_next(tb_seed ^ 32'h1234_5678);
    tb_drv_rng      = tb_next(tb_seed ^ 32'h0bad_cafe);
    // Random bit-clock phase against clk.
    tb_drv_next_nom = 40 * CLK_UNITS + tb_drv_below(tb_tx_period);

    // Run lengths: Verilator's as long as fit in about 20 s; Icarus runs about ten times slower.
`ifdef VERILATOR
    tb_ber_bits      = 200000;
    tb_random_bits   = 500000;
    tb_counter_slips = 65540;
`else
    tb_ber_bits      = 25000;
    tb_random_bits   = 100000;
    tb_counter_slips = 2000;
`endif
    // The test plan's full run is a build of its own (a parameter), so that the short runs stay.
    if (RANDOM_BITS > 0) tb_random_bits = RANDOM_BITS;
    // About 5.1 clocks a bit at the bench's shortest bit period, with margin.
    if (tb_random_test && 6 * tb_random_bits + 1000000 > tb_cycle_limit)
      tb_cycle_limit = 6 * tb_random_bits + 1000000;
    tb_check_randomizer();
    repeat (5) @(posedge clk);
    #3;
    rst_n = 1'b1;
    repeat (8) @(negedge clk);

    if (tb_test == "fs_acquire") run_fs_acquire();
    else if (tb_test == "fs_tolerance_edges") run_fs_tolerance_edges();
    else if (tb_test == "fs_flywheel") run_fs_flywheel();
    else if (tb_test == "fs_slip") run_fs_slip();
    else if (tb_test == "fs_false_sync") run_fs_false_sync();
    else if (tb_test == "fs_polarity") run_fs_polarity();
    else if (tb_test == "fs_line_codes") run_fs_line_codes();
    else if (tb_test == "fs_bit_errors" || tb_test == "fs_xinit") run_fs_bit_errors(tb_ber_bits);
    else if (tb_random_test) run_fs_random_data(tb_random_bits);
    else if (tb_test == "fs_counters") run_fs_counters(tb_counter_slips);
    else if (tb_test == "fs_subframe_id") run_fs_subframe_id();
    else if (tb_test == "fs_subframe_comp") run_fs_subframe_comp();
    else if (tb_test == "fs_restart") run_fs_restart();
    else if (tb_test == "fs_config") run_fs_config();
    else if (tb_test == "fs_reset") run_fs_reset();
    else if (tb_test == "fs_window_fill") run_fs_window_fill();
    else tb_fail("unknown_test");
    if (!tb_finished) begin
      $display("INFO: %0d edges checked, %0d words checked, %0d by content", sb_checked_edges,
               sb_checked_words, sb_content_words);
      tb_expect(sb_checked_words > 0 || tb_random_test, "no_words_checked");
    end
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
