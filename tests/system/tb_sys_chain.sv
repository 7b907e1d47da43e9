// tb_sys_chain.sv: the whole chain: events -> fast_payload -> line alone -> pcm_bit_sync (the
// payload's bit clock goes nowhere) -> pcm_frame_sync (out_clk to pcm_clk, out_data to pcm_data,
// NRZ-L) -> packet parser on the delivered words -> fast_expander on the codes. Every recovered
// count must lie within its code's step of the count the counter bank's model generated; every
// dump's packets must arrive. All seven line codes, the bit synchronizer programmed at the line's
// rate or 1 % off it. +test=sys_chain.
module tb_sys_chain;
  import fc_ref_pkg::*;
  // Real arithmetic on the increment is intended.
  /* verilator lint_off REALCVT */

  localparam integer NUM_CH = 16;
  localparam integer ADDR_W = 10;
  localparam integer PKT_LEN = NUM_CH + 8;
  localparam integer DUMP_RING = 128;
  localparam integer BEAT_RING = 4096;
  localparam [7:0] FILL = 8'h5A;
  localparam [31:0] PATTERN = 32'h00FA_F320;
  localparam integer SYNC_WORDS = 3;
  localparam integer HALF = 10;
  // Bit synchronizer: its specification's test-plan settings and lock target in bit times.
  localparam [3:0] BS_KP = 4'd3;
  localparam [3:0] BS_KI = 4'd8;
  localparam [1:0] BS_WINDOW = 2'd1;
  localparam [7:0] BS_LOCK_COUNT = 8'd26;
  localparam [7:0] BS_UNLOCK_COUNT = 8'd16;
  localparam [7:0] BS_DROPOUT = 8'd128;
  localparam integer BS_LOCK_BITS = 256;
  // Icarus runs three of the seven rounds, four dumps each (Verilator: seven rounds of six).
`ifdef VERILATOR
  localparam integer FULL_SET = 1;
`else
  localparam integer FULL_SET = 0;
`endif

  // ---------------------------------------------------------------- payload
  reg               clk;
  reg               rst_n;
  wire [NUM_CH-1:0] ev_in;
  reg               cb_enable;
  reg  [      23:0] intv_len;
  reg  [       4:0] avg_len;
  reg  [ADDR_W-1:0] burst_base;
  reg  [ADDR_W-1:0] avg_base;
  reg               enable;
  reg               cfg_enable;
  reg  [      10:0] frame_len;
  reg  [       8:0] subframe_len;
  reg  [       2:0] line_code;
  reg  [      15:0] bit_period;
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

  fast_payload #(
      .NUM_CH(NUM_CH),
      .ADDR_W(ADDR_W)
  ) u_payload (
      .clk                (clk),
      .rst_n              (rst_n),
      .ev_in              (ev_in),
      .cb_enable          (cb_enable),
      .intv_strobe        (1'b0),
      .intv_len           (intv_len),
      .avg_len            (avg_len),
      .burst_base         (burst_base),
      .avg_base           (avg_base),
      .enable             (enable),
      .cfg_enable         (cfg_enable),
      .cfg_sync_pattern   (PATTERN),
      .cfg_sync_len       (3'(SYNC_WORDS)),
      .cfg_frame_len      (frame_len),
      .cfg_subframe_len   (subframe_len),
      .cfg_sync_complement(1'b0),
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

  pl_event_model #(
      .NUM_CH     (NUM_CH),
      .QUEUE_DEPTH(DUMP_RING)
  ) u_ev (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (cb_enable),
      .intv_strobe(1'b0),
      .intv_len   (intv_len),
      .avg_len    (avg_len),
      .burst_base (16'(burst_base)),
      .avg_base   (16'(avg_base)),
      .ev_in      (ev_in)
  );

  // ---------------------------------------------------------------- bit synchronizer
  reg  [31:0] bs_inc;
  wire        bs_strobe;
  wire        bs_bit;
  wire        bs_clk;
  wire        bs_data;
  wire        bs_lock;
  wire [15:0] bs_lock_losses;
  wire [31:0] bs_freq_offset;

  pcm_bit_sync u_bit_sync (
      .clk             (clk),
      .rst_n           (rst_n),
      .line_in         (line_out),
      .restart         (1'b0),
      .cfg_line_code   (line_code),
      .cfg_nco_inc     (bs_inc),
      .cfg_kp_shift    (BS_KP),
      .cfg_ki_shift    (BS_KI),
      .cfg_lock_window (BS_WINDOW),
      .cfg_lock_count  (BS_LOCK_COUNT),
      .cfg_unlock_count(BS_UNLOCK_COUNT),
      .cfg_dropout_bits(BS_DROPOUT),
      .out_strobe      (bs_strobe),
      .out_bit         (bs_bit),
      .out_clk         (bs_clk),
      .out_data        (bs_data),
      .stat_lock       (bs_lock),
      .stat_lock_losses(bs_lock_losses),
      .stat_freq_offset(bs_freq_offset)
  );

  // ---------------------------------------------------------------- frame synchronizer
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
  reg         restart;

  pcm_frame_sync u_sync (
      .clk                (clk),
      .rst_n              (rst_n),
      .pcm_clk            (bs_clk),
      .pcm_data           (bs_data),
      .restart            (restart),
      .cfg_sync_pattern   (PATTERN),
      .cfg_sync_len       (3'(SYNC_WORDS)),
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
      .cfg_sf_id_pos      (10'(SYNC_WORDS)),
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

  pl_packet_parser #(.NUM_CH(NUM_CH)) u_pp ();

  // ---------------------------------------------------------------- expander
  reg         code_valid;
  wire        code_ready;
  reg  [ 7:0] code_byte;
  reg  [ 1:0] code_mode;
  reg         code_last;
  reg  [ 7:0] code_tag;
  reg         rule_mid;
  wire        count_valid;
  wire [15:0] count_value;
  wire [ 3:0] count_step;
  wire        count_error;
  wire        count_last;
  wire [ 7:0] count_tag;

  fast_expander u_expander (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_valid (code_valid),
      .code_ready (code_ready),
      .code_byte  (code_byte),
      .code_mode  (code_mode),
      .code_last  (code_last),
      .code_tag   (code_tag),
      .rule_mid   (rule_mid),
      .count_valid(count_valid),
      .count_ready(1'b1),
      .count_value(count_value),
      .count_step (count_step),
      .count_error(count_error),
      .count_last (count_last),
      .count_tag  (count_tag)
  );

  // ---------------------------------------------------------------- testbench state
  string tb_test;
  integer tb_seed;
  integer tb_edge;
  integer tb_cycle_limit;
  reg tb_finished;
  reg [31:0] tb_rng;
  integer tb_enable_edge;  // dumps reported from this edge on are the payload's
  integer tb_dump_base;  // model dumps before this round
  integer tb_pkt_base;
  integer tb_pkt_checked;
  integer tb_jobs_found;
  integer tb_next_dump;  // next model dump expected on the line
  reg tb_next_avg;
  // Beats to the expander: code, mode, model count; and those accepted, with their rule.
  integer bt_wr;
  integer bt_rd;
  integer bt_done;
  reg [7:0] bt_code[0:BEAT_RING-1];
  reg [1:0] bt_mode[0:BEAT_RING-1];
  integer bt_count[0:BEAT_RING-1];
  reg bt_rule[0:BEAT_RING-1];
  integer tb_counts_checked;
  integer tb_total_counts;
  integer tb_total_packets;
  integer tb_max_step;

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

  initial clk = 1'b0;
  always #HALF clk = ~clk;

  always @(posedge clk) begin : watchdog
    tb_edge = tb_edge + 1;
    if (tb_edge > tb_cycle_limit) begin
      $display("ERROR: edge %0d: test cycle limit %0d reached", tb_edge, tb_cycle_limit);
      tb_fail("watchdog");
    end
  end

  // ---------------------------------------------------------------- synchronizer words
  // The words after the sync and the ID of each delivered frame are the line's data slots:
  // packets and fill, parsed by the marker rule ("Packet layout").
  always @(posedge clk) begin : words
    if (rst_n && out_valid === 1'b1 && {22'd0, out_word_index} > SYNC_WORDS) begin
      u_pp.pp_byte(out_word, tb_edge);
      if (u_pp.pp_junk != 0) tb_fail("junk_between_packets");
    end
  end

  // Each whole packet: its dump by sequence number and kind, in order, none missing; its codes
  // to the expander with the model's words.
  always @(negedge clk) begin : packets
    integer       packet;
    integer       dump;
    integer       slot;
    integer       ch;
    integer       seq;
    reg     [7:0] flags;
    while (tb_pkt_checked < u_pp.pp_packets) begin
      packet = tb_pkt_checked;
      flags  = u_pp.pp_header(packet, 1);
      seq    = {16'd0, u_pp.pp_header(packet, 2), u_pp.pp_header(packet, 3)};
      dump   = tb_next_dump;
      slot   = dump % DUMP_RING;
      if (dump >= u_ev.md_dumps || u_ev.md_q_seq[slot] != seq || flags[7] != tb_next_avg) begin
        $display("ERROR: edge %0d: packet kind %0d seq %0d, expected kind %0d of dump seq %0d",
                 tb_edge, flags[7], seq, tb_next_avg, u_ev.md_q_seq[slot]);
        tb_fail("packet_order");
      end
      if (u_pp.pp_trailer(packet, 1) != 8'h00 || u_pp.pp_header(packet, 4) != 8'h00) begin
        $display("ERROR: edge %0d: packet seq %0d flags %02h drops %0d", tb_edge, seq,
                 u_pp.pp_trailer(packet, 1), u_pp.pp_header(packet, 4));
        tb_fail("packet_flags");
      end
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        bt_code[bt_wr%BEAT_RING]  = u_pp.pp_code(packet, ch);
        bt_mode[bt_wr%BEAT_RING]  = flags[7] ? REF_MODE_16TO8 : REF_MODE_14TO8;
        bt_count[bt_wr%BEAT_RING] = flags[7] ? u_ev.md_q_sum[slot][ch] : u_ev.md_q_burst[slot][ch];
        bt_wr                     = bt_wr + 1;
      end
      if (!tb_next_avg && u_ev.md_q_avg[slot]) begin
        tb_next_avg = 1'b1;
      end else begin
        tb_next_avg  = 1'b0;
        tb_next_dump = tb_next_dump + 1;
      end
      tb_pkt_checked   = tb_pkt_checked + 1;
      tb_total_packets = tb_total_packets + 1;
    end
  end

  // ---------------------------------------------------------------- expander driver and check
  always @(posedge clk) begin : expander_in
    if (!rst_n) begin
      code_valid <= 1'b0;
    end else begin
      if (code_valid && code_ready) begin
        bt_rule[bt_rd%BEAT_RING] = rule_mid;
        bt_rd                    = bt_rd + 1;
      end
      if (bt_rd < bt_wr) begin
        code_valid <= 1'b1;
        code_byte  <= bt_code[bt_rd%BEAT_RING];
        code_mode  <= bt_mode[bt_rd%BEAT_RING];
        code_last  <= 1'b0;
        code_tag   <= 8'(bt_rd);
        rule_mid   <= tb_below(2) == 1;
      end else begin
        code_valid <= 1'b0;
      end
    end
  end

  // The count, against the model's word: floor <= word < floor + 2^step; mid-step within half a
  // step either side ("Reconstruction").
  always @(posedge clk) begin : expander_out
    integer slot;
    integer value;
    integer span;
    integer low;
    integer word;
    if (rst_n && count_valid === 1'b1) begin
      slot  = bt_done % BEAT_RING;
      value = {16'd0, count_value};
      span  = 1 << count_step;
      word  = bt_count[slot];
      low   = bt_rule[slot] ? value - span / 2 : value;
      if (count_error !== 1'b0 || count_tag !== 8'(bt_done) || word < low ||
          word >= low + span) begin
        $display(
            "ERROR: edge %0d: code %02h mode %0d rule %0d: count %0d step %0d error %b, model word %0d",
            tb_edge, bt_code[slot], bt_mode[slot], bt_rule[slot], value, count_step, count_error,
            word);
        tb_fail("count_outside_step");
      end
      if ({28'd0, count_step} > tb_max_step) tb_max_step = {28'd0, count_step};
      bt_done           = bt_done + 1;
      tb_counts_checked = tb_counts_checked + 1;
    end
  end

  // ---------------------------------------------------------------- rounds
  task automatic tb_tick();
    @(posedge clk);
    #2;
  endtask

  task automatic run_round(input integer code, input integer period, input integer words,
                           input real offset);
    integer interval;
    integer ch;
    integer guard;
    integer dumps;
    integer frame_clocks;
    // Every block from reset, the payload held off until the synchronizer is locked, so that
    // the parser starts between packets.
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    line_code    = code[2:0];
    bit_period   = period[15:0];
    bs_inc       = $rtoi(4294967296.0 / $itor(period) * (1.0 + offset) + 0.5);
    frame_len    = words[10:0];
    subframe_len = 9'd4;
    burst_base   = ADDR_W'(tb_below(1 << ADDR_W));
    avg_base     = burst_base + ADDR_W'(2 * NUM_CH);
    // A line that carries every packet: T x D >= 2 x PKT_LEN ("Line rate and drops").
    interval     = (16 * PKT_LEN * period * words) / (words - SYNC_WORDS - 1) + 64;
    if (interval < 28 * NUM_CH + 32) interval = 28 * NUM_CH + 32;
    intv_len = interval[23:0];
    avg_len  = 5'(1 + tb_below(4));
    enable   = 1'b0;
    u_pp.pp_restart();
    bt_rd   = bt_wr;
    bt_done = bt_wr;
    rst_n   = 1'b1;
    repeat (4) @(negedge clk);
    cfg_enable = 1'b1;
    guard      = 0;
    // The bit synchronizer's lock target, then the frame synchronizer's.
    while (stat_state !== 2'd2 && guard < (BS_LOCK_BITS + 20 * 8 * words) * period) begin
      tb_tick();
      guard = guard + 1;
    end
    if (stat_state !== 2'd2) tb_fail("no_lock");
    // Jobs only for the dumps reported from here on.
    enable         = 1'b1;
    tb_enable_edge = tb_edge + 1;
    tb_dump_base   = u_ev.md_dumps;
    tb_next_dump   = u_ev.md_dumps;
    tb_next_avg    = 1'b0;
    tb_pkt_base    = u_pp.pp_packets;
    tb_pkt_checked = u_pp.pp_packets;
    cb_enable      = 1'b1;
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      if (ch % 4 == 0) u_ev.gen_periodic(ch, 2, 2, 1 + tb_below(4));
      else if (ch % 4 == 1) u_ev.gen_idle(ch);
      else u_ev.gen_random(ch, 1, 3, 1, 10 + tb_below(800));
    end
    dumps = (FULL_SET != 0) ? 6 : 4;
    while (u_ev.md_dumps < tb_dump_base + dumps) tb_tick();
    u_ev.gen_all_idle();
    cb_enable    = 1'b0;
    // The last dump's packets through the FIFO, the line and the synchronizer.
    frame_clocks = 8 * period * words;
    guard        = 0;
    while ((busy !== 1'b0 || tb_next_dump < tb_dump_base + dumps) && guard < 40 * frame_clocks)
    begin
      tb_tick();
      guard = guard + 1;
    end
    repeat (2 * frame_clocks) tb_tick();
    while (bt_done < bt_wr) tb_tick();
    $display(
        "PERF sys_chain code=%0d P=%0d offset=%0.2f%% L=%0d T=%0d N=%0d packets=%0d/%0d counts=%0d bs_losses=%0d fs_losses=%0d",
        code, period, offset * 100.0, words, interval, avg_len, u_pp.pp_packets - tb_pkt_base,
        tb_u16(packets_sent), tb_counts_checked, tb_u16(bs_lock_losses), tb_u16(stat_lock_losses));
    if (!bs_lock || bs_lock_losses != 16'd0) tb_fail("bit_lock_lost");
    if (tb_next_dump < tb_dump_base + dumps) tb_fail("packets_missing");
    if (u_pp.pp_packets - tb_pkt_base != tb_u16(packets_sent)) tb_fail("packets_missing");
    if (packets_dropped != 16'd0 || collisions != 16'd0 || overrun_count != 16'd0)
      tb_fail("drop_collision_or_overrun");
    if (stat_lock_losses != 16'd0) tb_fail("lock_lost");
    tb_total_counts   = tb_total_counts + tb_counts_checked;
    tb_counts_checked = 0;
  endtask

  function integer tb_u16(input [15:0] value);
    tb_u16 = {16'd0, value};
  endfunction

  initial begin : main
    tb_finished       = 1'b0;
    tb_edge           = 0;
    tb_cycle_limit    = 2000000;
    rst_n             = 1'b0;
    restart           = 1'b0;
    cb_enable         = 1'b0;
    intv_len          = 24'd0;
    avg_len           = 5'd1;
    burst_base        = '0;
    avg_base          = ADDR_W'(2 * NUM_CH);
    enable            = 1'b0;
    cfg_enable        = 1'b0;
    frame_len         = 11'd64;
    subframe_len      = 9'd4;
    line_code         = 3'd0;
    bit_period        = 16'd8;
    bs_inc            = 32'h2000_0000;
    code_valid        = 1'b0;
    code_byte         = 8'd0;
    code_mode         = 2'd0;
    code_last         = 1'b0;
    code_tag          = 8'd0;
    rule_mid          = 1'b0;
    bt_wr             = 0;
    bt_rd             = 0;
    bt_done           = 0;
    tb_counts_checked = 0;
    tb_total_counts   = 0;
    tb_total_packets  = 0;
    tb_max_step       = 0;
    tb_pkt_checked    = 0;
    tb_next_dump      = 0;
    tb_next_avg       = 1'b0;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    if (tb_test != "sys_chain") begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    tb_seed = 63;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d", tb_test, tb_seed);
    tb_rng = tb_next(tb_seed ^ 32'h1234_5678);
    u_ev.gen_seed(tb_seed);
    u_pp.pp_set_fill(FILL, 1'b1);
    repeat (4) @(negedge clk);
    // Every code; NRZ and RNRZ-L from f_clk/8, Bi-phase from f_clk/16 (even periods); the bit
    // synchronizer at 0, +1 % (programmed faster, only below the code's fastest rate) or -1 %.
    if (FULL_SET == 0) $display("INFO: Icarus runs NRZ-M, Bi-phase-L and RNRZ-L only");
    if (FULL_SET != 0) run_round(0, 8, 32, -0.01);
    run_round(1, 9, 48, 0.01);
    if (FULL_SET != 0) run_round(2, 10, 40, 0.0);
    run_round(3, 16, 32, -0.01);
    if (FULL_SET != 0) run_round(4, 18, 40, 0.01);
    if (FULL_SET != 0) run_round(5, 20, 32, 0.0);
    run_round(6, 9, 48, 0.01);
    if (tb_total_packets == 0 || tb_total_counts == 0) tb_fail("nothing_checked");
    if (!tb_finished) begin
      $display("INFO: %0d packets and %0d counts checked, largest step %0d", tb_total_packets,
               tb_total_counts, tb_max_step);
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
