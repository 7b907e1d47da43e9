// tb_fast_compressor.sv: self-checking top-level testbench of fast_compressor.
// +test=top_exhaustive|top_corners|top_jobs|top_random|top_reset|top_xinit|top_perf, +seed=<n>.
// Expected bytes, flags and done status come from fc_ref_pkg over the memory model's contents;
// the scoreboard takes every handshake from the ports at the edge where it happens.
module tb_fast_compressor;
  import fc_ref_pkg::*;

  parameter integer ADDR_W = 10;

  `include "fc_defs.vh"

  localparam integer MEM_WORDS = 1 << ADDR_W;
  localparam integer COUNT_MAX = (1 << (ADDR_W + 1)) - 1;
  localparam integer JOB_DEPTH = 16;
  localparam integer EXP_DEPTH = 4 * MEM_WORDS;
  localparam integer OFFER_DEPTH = 512;
  localparam integer PAD_W = 32 - ADDR_W - 1;
  // rst_n rises between edges; the two-flop synchronizer releases at the 2nd edge after it and
  // job_ready's flop rises at the 3rd, so this monitor, which reads the values from before each
  // edge's update, first sees job_ready high at the 4th edge.
  localparam integer READY_EDGE = 4;
  // Longest time without a handshake while work is pending; hold-offs are at most 400 cycles.
  localparam integer STALL_LIMIT = 4000;
  // Specification targets: first byte within 20 clocks, done within 20 x N clocks.
  localparam integer PERF_FIRST_LIMIT = 20;
  localparam integer PERF_WORD_LIMIT = 20;

  // ---------------------------------------------------------------- ports
  reg               clk;
  reg               rst_n;
  reg               job_valid;
  wire              job_ready;
  reg  [       1:0] job_mode;
  reg  [ADDR_W-1:0] job_src_addr;
  reg  [ADDR_W-1:0] job_dst_addr;
  reg  [  ADDR_W:0] job_count;
  wire              done_valid;
  wire              done_illegal;
  wire              done_error;
  wire              busy;
  wire              rd_req;
  wire [ADDR_W-1:0] rd_addr;
  wire              rd_gnt;
  wire [      15:0] rd_data;
  wire              rd_valid;
  wire              wr_req;
  wire [ADDR_W-1:0] wr_addr;
  wire [       7:0] wr_data;
  wire              wr_illegal;
  wire              wr_last;
  wire              wr_gnt;
  wire [      31:0] mm_error_count;
  wire [      31:0] sk_error_count;

  fast_compressor #(
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job_mode    (job_mode),
      .job_src_addr(job_src_addr),
      .job_dst_addr(job_dst_addr),
      .job_count   (job_count),
      .done_valid  (done_valid),
      .done_illegal(done_illegal),
      .done_error  (done_error),
      .busy        (busy),
      .rd_req      (rd_req),
      .rd_addr     (rd_addr),
      .rd_gnt      (rd_gnt),
      .rd_data     (rd_data),
      .rd_valid    (rd_valid),
      .wr_req      (wr_req),
      .wr_addr     (wr_addr),
      .wr_data     (wr_data),
      .wr_illegal  (wr_illegal),
      .wr_last     (wr_last),
      .wr_gnt      (wr_gnt)
  );

  fc_mem_model #(
      .ADDR_W(ADDR_W)
  ) u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_req        (rd_req),
      .rd_addr       (rd_addr),
      .rd_gnt        (rd_gnt),
      .rd_data       (rd_data),
      .rd_valid      (rd_valid),
      .mm_error_count(mm_error_count)
  );

  fc_sink_model #(
      .ADDR_W(ADDR_W)
  ) u_sink (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_req        (wr_req),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_illegal    (wr_illegal),
      .wr_last       (wr_last),
      .wr_gnt        (wr_gnt),
      .sk_error_count(sk_error_count)
  );

  // ---------------------------------------------------------------- testbench state
  string               tb_test;
  integer              tb_seed;
  integer              tb_cycle_limit;
  reg                  tb_finished;
  reg     [      31:0] tb_rng;
  reg     [      31:0] tb_noise_rng;
  integer              tb_cycle;
  integer              tb_stall;
  reg                  tb_progress;

  // Accepted jobs, oldest first, until their done.
  reg     [       1:0] tb_job_mode         [  0:JOB_DEPTH-1];
  integer              tb_job_words        [  0:JOB_DEPTH-1];
  reg                  tb_job_transfer     [  0:JOB_DEPTH-1];
  reg                  tb_job_exp_error    [  0:JOB_DEPTH-1];
  reg                  tb_job_exp_illegal  [  0:JOB_DEPTH-1];
  integer              tb_job_writes_left  [  0:JOB_DEPTH-1];
  integer              tb_job_accept_cycle [  0:JOB_DEPTH-1];
  integer              tb_job_first_wr     [  0:JOB_DEPTH-1];
  integer              tb_job_last_wr      [  0:JOB_DEPTH-1];
  integer              tb_job_done_due     [  0:JOB_DEPTH-1];
  integer              tb_job_serial       [  0:JOB_DEPTH-1];
  integer              tb_job_head;
  integer              tb_jobs_live;
  // Jobs accepted and not finished: finished at the last write grant, or at done without transfer.
  integer              tb_unfinished;
  integer              tb_serial;

  // Expected reads and writes, in order, across the accepted jobs.
  reg     [ADDR_W-1:0] tb_er_addr          [  0:EXP_DEPTH-1];
  integer              tb_er_job           [  0:EXP_DEPTH-1];
  integer              tb_er_head;
  integer              tb_er_count;
  reg     [ADDR_W-1:0] tb_ew_addr          [  0:EXP_DEPTH-1];
  reg     [       7:0] tb_ew_byte          [  0:EXP_DEPTH-1];
  reg                  tb_ew_illegal       [  0:EXP_DEPTH-1];
  reg                  tb_ew_last          [  0:EXP_DEPTH-1];
  reg     [      15:0] tb_ew_word          [  0:EXP_DEPTH-1];
  integer              tb_ew_job           [  0:EXP_DEPTH-1];
  integer              tb_ew_head;
  integer              tb_ew_count;

  reg                  tb_rd_outstanding;
  integer              tb_words_returned;
  integer              tb_writes_posted;
  integer              tb_total_writes;
  integer              tb_done_total;
  integer              tb_dropped_jobs;
  integer              tb_mode_writes      [            0:3];
  integer              tb_release_edges;
  reg                  tb_ready_up;
  reg                  tb_ready_dc_next;
  integer              tb_reset_events;
  integer              tb_reset_seen;
  integer              tb_rd_wait;
  // Clocks from the grant edge of the read in flight; 0 at its grant edge.
  integer              tb_rd_latency;
  integer              tb_wr_wait;
  integer              tb_last_first_byte;
  integer              tb_last_done;
  integer              tb_prev_mode;

  // Cover counters.
  integer              tb_cov_rd_delay     [            0:2];  // 0, 1, at least 100 cycles
  integer              tb_cov_wr_delay     [            0:2];
  integer              tb_cov_rd_latency   [            0:2];  // 0, 1, at least 100 cycles
  integer              tb_cov_stray;
  integer              tb_cov_slot_full;
  integer              tb_cov_reject_mode;
  integer              tb_cov_reject_count;
  integer              tb_cov_empty;
  integer              tb_cov_src_wrap;
  integer              tb_cov_dst_wrap;
  integer              tb_cov_mode_change;
  integer              tb_cov_full_count;
  integer              tb_cov_rst_rd_req;
  integer              tb_cov_rst_rd_out;
  integer              tb_cov_rst_engine;
  integer              tb_cov_rst_wr_req;
  integer              tb_cov_rst_slot;
  integer              tb_cov_rst_idle;
  integer              tb_cov_rst_short;

  // Snapshot of the ports just after each edge, so a reset between edges sees the live state.
  reg     [      31:0] tb_noise_word;
  integer              tb_reset_pulses;
  reg                  tb_snap_rd_req;
  reg                  tb_snap_wr_req;

  // Descriptors waiting to be offered on the job port.
  reg     [       1:0] tb_of_mode          [0:OFFER_DEPTH-1];
  reg     [ADDR_W-1:0] tb_of_src           [0:OFFER_DEPTH-1];
  reg     [ADDR_W-1:0] tb_of_dst           [0:OFFER_DEPTH-1];
  reg     [  ADDR_W:0] tb_of_count         [0:OFFER_DEPTH-1];
  integer              tb_of_gap           [0:OFFER_DEPTH-1];
  integer              tb_of_head;
  integer              tb_of_count_live;
  integer              tb_idle_cycles;

  // Scratch of the monitor.
  integer              tb_mon_job;
  integer              tb_mon_words;
  integer              tb_mon_index;
  reg     [ADDR_W-1:0] tb_mon_addr;
  reg     [      15:0] tb_mon_word;
  reg     [       8:0] tb_mon_code;
  reg                  tb_mon_done_now;
  reg                  tb_mon_finish_now;
  reg                  tb_mon_accept_now;
  reg                  tb_mon_ready_dc;
  reg                  tb_mon_exp_ready;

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

  function [31:0] tb_noise();
    tb_noise_rng = tb_next(tb_noise_rng);
    tb_noise     = tb_noise_rng;
  endfunction

  function [ADDR_W-1:0] tb_addr(input integer value);
    integer wrapped;
    wrapped = value % MEM_WORDS;
    if (wrapped < 0) wrapped = wrapped + MEM_WORDS;
    tb_addr = wrapped[ADDR_W-1:0];
  endfunction

  function [ADDR_W:0] tb_count_field(input integer value);
    tb_count_field = value[ADDR_W:0];
  endfunction

  function integer tb_count_int(input [ADDR_W:0] value);
    tb_count_int = {{PAD_W{1'b0}}, value};
  endfunction

  function integer tb_addr_int(input [ADDR_W-1:0] value);
    tb_addr_int = {{(PAD_W + 1) {1'b0}}, value};
  endfunction

  function [1:0] tb_mode_of(input integer value);
    tb_mode_of = value[1:0];
  endfunction

  function integer tb_mode_int(input [1:0] mode);
    tb_mode_int = {30'd0, mode};
  endfunction

  function string tb_mode_name(input [1:0] mode);
    case (mode)
      FC_MODE_14TO8: tb_mode_name = "14to8";
      FC_MODE_16TO8: tb_mode_name = "16to8";
      FC_MODE_12TO8: tb_mode_name = "12to8";
      default:       tb_mode_name = "reserved";
    endcase
  endfunction

  // A word whose most significant one is drawn uniformly over all 16 positions, or zero.
  function [15:0] tb_rand_word();
    integer        width;
    reg     [31:0] value;
    width = tb_below(17);
    if (width == 0) begin
      tb_rand_word = 16'h0000;
    end else begin
      tb_rng       = tb_next(tb_rng);
      value        = (tb_rng & ((32'd1 << (width - 1)) - 32'd1)) | (32'd1 << (width - 1));
      tb_rand_word = value[15:0];
    end
  endfunction

  task automatic tb_fail(input string reason);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: FAIL %s %s", tb_test, reason);
      $fatal(1);
    end
  endtask

  task automatic tb_flush();
    tb_dropped_jobs   = tb_dropped_jobs + tb_jobs_live;
    tb_jobs_live      = 0;
    tb_unfinished     = 0;
    tb_er_count       = 0;
    tb_ew_count       = 0;
    tb_rd_outstanding = 1'b0;
    tb_words_returned = 0;
    tb_writes_posted  = 0;
    tb_ready_up       = 1'b0;
    tb_ready_dc_next  = 1'b0;
    tb_rd_wait        = 0;
    tb_wr_wait        = 0;
    tb_release_edges  = 0;
  endtask

  // ---------------------------------------------------------------- clock and reset events
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(negedge rst_n) begin
    tb_reset_events = tb_reset_events + 1;
    // Classify where the reset landed, for the reset cover points.
    if (tb_jobs_live == 0) tb_cov_rst_idle = tb_cov_rst_idle + 1;
    if (tb_snap_rd_req) tb_cov_rst_rd_req = tb_cov_rst_rd_req + 1;
    if (tb_rd_outstanding) tb_cov_rst_rd_out = tb_cov_rst_rd_out + 1;
    if (tb_words_returned > tb_writes_posted && !tb_snap_wr_req)
      tb_cov_rst_engine = tb_cov_rst_engine + 1;
    if (tb_snap_wr_req) tb_cov_rst_wr_req = tb_cov_rst_wr_req + 1;
    if (tb_unfinished >= 2) tb_cov_rst_slot = tb_cov_rst_slot + 1;
  end

  always @(posedge clk) begin
    #1;
    tb_snap_rd_req = rd_req;
    tb_snap_wr_req = wr_req;
  end

  // Control outputs are never unknown out of reset; judged when they change, which is cheaper
  // in Icarus than sampling every edge.
  always @(job_ready or done_valid or done_illegal or done_error or busy or rd_req or wr_req) begin
    if (rst_n === 1'b1 && tb_cycle > 1 &&
        ^{job_ready, done_valid, done_illegal, done_error, busy, rd_req, wr_req} === 1'bx) begin
      $display("ERROR: cycle %0d: unknown control output", tb_cycle);
      tb_fail("unknown_output");
    end
  end

  // ---------------------------------------------------------------- job port driver
  // Offers the queued descriptors in order; fields hold while valid and not ready, and carry
  // noise while job_valid is low.
  always @(posedge clk) begin
    if (job_valid && job_ready) begin
      tb_of_head       = (tb_of_head + 1) % OFFER_DEPTH;
      tb_of_count_live = tb_of_count_live - 1;
      tb_idle_cycles   = 0;
      job_valid <= 1'b0;
    end
    if (!(job_valid && !job_ready)) begin
      if (tb_of_count_live > 0 && tb_idle_cycles >= tb_of_gap[tb_of_head]) begin
        job_valid    <= 1'b1;
        job_mode     <= tb_of_mode[tb_of_head];
        job_src_addr <= tb_of_src[tb_of_head];
        job_dst_addr <= tb_of_dst[tb_of_head];
        job_count    <= tb_of_count[tb_of_head];
      end else begin
        tb_idle_cycles = tb_idle_cycles + 1;
        job_valid <= 1'b0;
        tb_noise_word = tb_noise();
        job_mode     <= tb_noise_word[1:0];
        job_src_addr <= tb_noise_word[ADDR_W+1:2];
        job_dst_addr <= tb_noise_word[2*ADDR_W+1:ADDR_W+2];
        job_count    <= tb_count_field(tb_noise() % (COUNT_MAX + 1));
      end
    end
  end

  // ---------------------------------------------------------------- monitor and scoreboard
  // Clocks are counted as rising edges: tb_cycle steps at every edge, so a handshake at edge
  // tb_cycle = A + k happened k edges after an acceptance at edge A (edge 0).
  always @(posedge clk) begin
    tb_cycle          = tb_cycle + 1;
    tb_progress       = 1'b0;
    tb_mon_done_now   = 1'b0;
    tb_mon_finish_now = 1'b0;
    tb_mon_accept_now = 1'b0;
    tb_mon_ready_dc   = tb_ready_dc_next;
    tb_ready_dc_next  = 1'b0;
    if (tb_reset_events != tb_reset_seen) begin
      tb_reset_seen = tb_reset_events;
      tb_flush();
    end
    if (mm_error_count != 0) tb_fail("memory_port_rule");
    if (sk_error_count != 0) tb_fail("write_port_rule");

    if (!rst_n) begin
      tb_release_edges = 0;
      if (tb_cycle > 1 && ({job_ready, done_valid, done_illegal, done_error, busy, rd_req,
                            wr_req, wr_illegal, wr_last} !== 9'b0 || rd_addr !== {ADDR_W{1'b0}}
                           || wr_addr !== {ADDR_W{1'b0}} || wr_data !== 8'h00)) begin
        $display("ERROR: cycle %0d: an output is not at its reset value while rst_n is low",
                 tb_cycle);
        tb_fail("reset_value");
      end
    end else begin
      tb_release_edges = tb_release_edges + 1;

      // Done and status.
      if (done_valid) begin
        tb_progress     = 1'b1;
        tb_mon_done_now = 1'b1;
        if (tb_jobs_live == 0) begin
          $display("ERROR: cycle %0d: done_valid with no accepted job waiting for done", tb_cycle);
          tb_fail("done_without_job");
        end
        tb_mon_job = tb_job_head;
        if (tb_job_transfer[tb_mon_job]) begin
          if (tb_job_writes_left[tb_mon_job] != 0) begin
            $display("ERROR: cycle %0d: done of job %0d with %0d writes not yet posted", tb_cycle,
                     tb_job_serial[tb_mon_job], tb_job_writes_left[tb_mon_job]);
            tb_fail("done_before_last_write");
          end
          if (tb_cycle != tb_job_last_wr[tb_mon_job] + 1) begin
            $display("ERROR: cycle %0d: done of job %0d, last write grant at %0d", tb_cycle,
                     tb_job_serial[tb_mon_job], tb_job_last_wr[tb_mon_job]);
            tb_fail("done_timing");
          end
        end else if (tb_job_done_due[tb_mon_job] >= 0 &&
                     tb_cycle != tb_job_done_due[tb_mon_job]) begin
          $display("ERROR: cycle %0d: done of job %0d without transfer, expected at %0d", tb_cycle,
                   tb_job_serial[tb_mon_job], tb_job_done_due[tb_mon_job]);
          tb_fail("done_timing");
        end
        if (done_illegal !== tb_job_exp_illegal[tb_mon_job] ||
            done_error !== tb_job_exp_error[tb_mon_job]) begin
          $display("ERROR: cycle %0d: job %0d done_illegal %b done_error %b, expected %b %b",
                   tb_cycle, tb_job_serial[tb_mon_job], done_illegal, done_error,
                   tb_job_exp_illegal[tb_mon_job], tb_job_exp_error[tb_mon_job]);
          tb_fail("done_status");
        end
        if (tb_job_transfer[tb_mon_job])
          tb_last_first_byte = tb_job_first_wr[tb_mon_job] - tb_job_accept_cycle[tb_mon_job];
        else tb_last_first_byte = -1;
        tb_last_done  = tb_cycle - tb_job_accept_cycle[tb_mon_job];
        tb_job_head   = (tb_job_head + 1) % JOB_DEPTH;
        tb_jobs_live  = tb_jobs_live - 1;
        tb_done_total = tb_done_total + 1;
        // A waiting job without transfer became active at the edge that finished this one, so
        // its own done is sampled one edge after this one.
        if (tb_jobs_live > 0 && !tb_job_transfer[tb_job_head])
          tb_job_done_due[tb_job_head] = tb_cycle + 1;
        if (!tb_job_transfer[tb_mon_job]) begin
          // The next job may start at this done edge or at the edge that raised it.
          tb_unfinished     = tb_unfinished - 1;
          tb_mon_finish_now = 1'b1;
          tb_mon_ready_dc   = 1'b1;
        end
      end else begin
        if (done_illegal || done_error) begin
          $display("ERROR: cycle %0d: done status high without done_valid", tb_cycle);
          tb_fail("status_without_done");
        end
        if (tb_jobs_live > 0) begin
          tb_mon_job = tb_job_head;
          if (tb_job_transfer[tb_mon_job] && tb_job_writes_left[tb_mon_job] == 0 &&
              tb_cycle == tb_job_last_wr[tb_mon_job] + 1) begin
            $display("ERROR: cycle %0d: no done in the cycle after the last write of job %0d",
                     tb_cycle, tb_job_serial[tb_mon_job]);
            tb_fail("done_missing");
          end
          if (!tb_job_transfer[tb_mon_job] && tb_job_done_due[tb_mon_job] >= 0 &&
              tb_cycle >= tb_job_done_due[tb_mon_job]) begin
            $display("ERROR: cycle %0d: no done for job %0d without transfer, due at %0d",
                     tb_cycle, tb_job_serial[tb_mon_job], tb_job_done_due[tb_mon_job]);
            tb_fail("done_missing");
          end
        end
      end

      // busy: a job is active or a descriptor waits; low in the cycle of the last done.
      if (busy !== (tb_jobs_live > 0)) begin
        $display("ERROR: cycle %0d: busy %b with %0d jobs awaiting done", tb_cycle, busy,
                 tb_jobs_live);
        tb_fail("busy");
      end

      // job_ready: comes up after reset release; then low exactly while the slot is full.
      if (!tb_ready_up) begin
        if (job_ready === 1'b1 && tb_release_edges == READY_EDGE) tb_ready_up = 1'b1;
        else if (job_ready !== 1'b0 || tb_release_edges >= READY_EDGE) begin
          $display("ERROR: cycle %0d: job_ready %b at edge %0d after reset release, high at %0d",
                   tb_cycle, job_ready, tb_release_edges, READY_EDGE);
          tb_fail("ready_after_reset");
        end
      end else begin
        tb_mon_exp_ready = (tb_unfinished < 2);
        if (!tb_mon_ready_dc && job_ready !== tb_mon_exp_ready) begin
          $display("ERROR: cycle %0d: job_ready %b with %0d jobs active or waiting", tb_cycle,
                   job_ready, tb_unfinished);
          tb_fail("job_ready");
        end
        if (job_valid && !job_ready && tb_unfinished >= 2) tb_cov_slot_full = tb_cov_slot_full + 1;
      end

      // Acceptance: the descriptor's reads, writes and done are expected from here on.
      if (job_valid && job_ready) begin
        tb_progress       = 1'b1;
        tb_mon_accept_now = 1'b1;
        if (tb_unfinished >= 2) begin
          $display("ERROR: cycle %0d: descriptor accepted with a job active and one waiting",
                   tb_cycle);
          tb_fail("accept_slot_full");
        end
        if (tb_jobs_live >= JOB_DEPTH) tb_fail("tb_job_overflow");
        tb_mon_job                      = (tb_job_head + tb_jobs_live) % JOB_DEPTH;
        tb_mon_words                    = tb_count_int(job_count);
        tb_serial                       = tb_serial + 1;
        tb_job_serial[tb_mon_job]       = tb_serial;
        tb_job_mode[tb_mon_job]         = job_mode;
        tb_job_words[tb_mon_job]        = tb_mon_words;
        tb_job_exp_error[tb_mon_job]    = (job_mode == FC_MODE_RSVD) || (tb_mon_words > MEM_WORDS);
        tb_job_transfer[tb_mon_job]     = !tb_job_exp_error[tb_mon_job] && (tb_mon_words != 0);
        tb_job_exp_illegal[tb_mon_job]  = 1'b0;
        tb_job_writes_left[tb_mon_job]  = tb_job_transfer[tb_mon_job] ? tb_mon_words : 0;
        tb_job_accept_cycle[tb_mon_job] = tb_cycle;
        tb_job_first_wr[tb_mon_job]     = -1;
        tb_job_last_wr[tb_mon_job]      = -1;
        tb_job_done_due[tb_mon_job]     = -1;
        // Timing: a job without transfer accepted by an idle block is done at the second edge.
        if (!tb_job_transfer[tb_mon_job] && tb_jobs_live == 0 && !tb_mon_done_now)
          tb_job_done_due[tb_mon_job] = tb_cycle + 2;
        if (job_mode == FC_MODE_RSVD) tb_cov_reject_mode = tb_cov_reject_mode + 1;
        else if (tb_mon_words > MEM_WORDS) tb_cov_reject_count = tb_cov_reject_count + 1;
        else if (tb_mon_words == 0) tb_cov_empty = tb_cov_empty + 1;
        if (tb_job_transfer[tb_mon_job]) begin
          if (tb_ew_count + tb_mon_words > EXP_DEPTH || tb_er_count + tb_mon_words > EXP_DEPTH)
            tb_fail("tb_expect_overflow");
          if (tb_prev_mode >= 0 && tb_prev_mode != tb_mode_int(job_mode))
            tb_cov_mode_change = tb_cov_mode_change + 1;
          tb_prev_mode = tb_mode_int(job_mode);
          if (tb_addr_int(job_src_addr) + tb_mon_words > MEM_WORDS)
            tb_cov_src_wrap = tb_cov_src_wrap + 1;
          if (tb_addr_int(job_dst_addr) + tb_mon_words > MEM_WORDS)
            tb_cov_dst_wrap = tb_cov_dst_wrap + 1;
          if (tb_mon_words == MEM_WORDS) tb_cov_full_count = tb_cov_full_count + 1;
          for (tb_mon_index = 0; tb_mon_index < tb_mon_words; tb_mon_index = tb_mon_index + 1) begin
            tb_mon_addr = tb_addr(tb_addr_int(job_src_addr) + tb_mon_index);
            tb_mon_word = u_mem.read_word(tb_mon_addr);
            tb_mon_code = fc_ref_code(job_mode, tb_mon_word);
            tb_er_addr[(tb_er_head+tb_er_count)%EXP_DEPTH] = tb_mon_addr;
            tb_er_job[(tb_er_head+tb_er_count)%EXP_DEPTH] = tb_mon_job;
            tb_er_count = tb_er_count + 1;
            tb_ew_addr[(tb_ew_head+tb_ew_count)%EXP_DEPTH] =
                tb_addr(tb_addr_int(job_dst_addr) + tb_mon_index);
            tb_ew_byte[(tb_ew_head+tb_ew_count)%EXP_DEPTH] = tb_mon_code[7:0];
            tb_ew_illegal[(tb_ew_head+tb_ew_count)%EXP_DEPTH] = tb_mon_code[8];
            tb_ew_last[(tb_ew_head+tb_ew_count)%EXP_DEPTH] = (tb_mon_index == tb_mon_words - 1);
            tb_ew_word[(tb_ew_head+tb_ew_count)%EXP_DEPTH] = tb_mon_word;
            tb_ew_job[(tb_ew_head+tb_ew_count)%EXP_DEPTH] = tb_mon_job;
            tb_ew_count = tb_ew_count + 1;
            if (tb_mon_code[8]) tb_job_exp_illegal[tb_mon_job] = 1'b1;
          end
        end
        tb_jobs_live  = tb_jobs_live + 1;
        tb_unfinished = tb_unfinished + 1;
      end

      // Read port: one read in flight at most; data counts for the read granted in the same
      // cycle (latency 0) or for the one outstanding, and is stray otherwise.
      if (rd_req && rd_gnt && tb_rd_outstanding) begin
        $display("ERROR: cycle %0d: read posted at %0d while a read is outstanding", tb_cycle,
                 rd_addr);
        tb_fail("two_reads_outstanding");
      end
      if (rd_req && rd_gnt) begin
        tb_progress = 1'b1;
        if (tb_rd_wait == 0) tb_cov_rd_delay[0] = tb_cov_rd_delay[0] + 1;
        else if (tb_rd_wait == 1) tb_cov_rd_delay[1] = tb_cov_rd_delay[1] + 1;
        else if (tb_rd_wait >= 100) tb_cov_rd_delay[2] = tb_cov_rd_delay[2] + 1;
        tb_rd_wait = 0;
        if (tb_er_count == 0) begin
          $display("ERROR: cycle %0d: read of %0d with no word left in any accepted job", tb_cycle,
                   rd_addr);
          tb_fail("read_beyond_job");
        end
        if (rd_addr !== tb_er_addr[tb_er_head]) begin
          $display("ERROR: cycle %0d: job %0d read address %0d, expected %0d", tb_cycle,
                   tb_job_serial[tb_er_job[tb_er_head]], rd_addr, tb_er_addr[tb_er_head]);
          tb_fail("read_address");
        end
        if (tb_ew_count == 0 || tb_ew_job[tb_ew_head] != tb_er_job[tb_er_head]) begin
          $display("ERROR: cycle %0d: job %0d read while an earlier job has writes pending",
                   tb_cycle, tb_job_serial[tb_er_job[tb_er_head]]);
          tb_fail("read_overlaps_jobs");
        end
        tb_er_head        = (tb_er_head + 1) % EXP_DEPTH;
        tb_er_count       = tb_er_count - 1;
        tb_rd_outstanding = 1'b1;
        tb_rd_latency     = 0;
      end else if (rd_req) begin
        tb_rd_wait = tb_rd_wait + 1;
      end
      if (rd_valid) begin
        if (tb_rd_outstanding) begin
          tb_progress       = 1'b1;
          tb_rd_outstanding = 1'b0;
          tb_words_returned = tb_words_returned + 1;
          if (tb_rd_latency == 0) tb_cov_rd_latency[0] = tb_cov_rd_latency[0] + 1;
          else if (tb_rd_latency == 1) tb_cov_rd_latency[1] = tb_cov_rd_latency[1] + 1;
          else if (tb_rd_latency >= 100) tb_cov_rd_latency[2] = tb_cov_rd_latency[2] + 1;
        end else begin
          tb_cov_stray = tb_cov_stray + 1;
        end
      end
      if (tb_rd_outstanding) tb_rd_latency = tb_rd_latency + 1;

      // Write port: every posted byte against the reference model, in order.
      if (wr_req && wr_gnt) begin
        tb_progress = 1'b1;
        if (tb_wr_wait == 0) tb_cov_wr_delay[0] = tb_cov_wr_delay[0] + 1;
        else if (tb_wr_wait == 1) tb_cov_wr_delay[1] = tb_cov_wr_delay[1] + 1;
        else if (tb_wr_wait >= 100) tb_cov_wr_delay[2] = tb_cov_wr_delay[2] + 1;
        tb_wr_wait = 0;
        if (tb_ew_count == 0) begin
          $display("ERROR: cycle %0d: write of %h at %0d that no accepted word made", tb_cycle,
                   wr_data, wr_addr);
          tb_fail("write_without_word");
        end
        if (tb_words_returned <= tb_writes_posted) begin
          $display("ERROR: cycle %0d: write posted before its word was returned", tb_cycle);
          tb_fail("write_before_read");
        end
        tb_mon_job = tb_ew_job[tb_ew_head];
        if (wr_addr !== tb_ew_addr[tb_ew_head] || wr_data !== tb_ew_byte[tb_ew_head] ||
            wr_illegal !== tb_ew_illegal[tb_ew_head] || wr_last !== tb_ew_last[tb_ew_head]) begin
          $display("ERROR: cycle %0d: job %0d mode %s word %h: got addr %0d byte %h ill %b last %b",
                   tb_cycle, tb_job_serial[tb_mon_job], tb_mode_name(tb_job_mode[tb_mon_job]),
                   tb_ew_word[tb_ew_head], wr_addr, wr_data, wr_illegal, wr_last);
          $display("ERROR: expected addr %0d byte %h ill %b last %b", tb_ew_addr[tb_ew_head],
                   tb_ew_byte[tb_ew_head], tb_ew_illegal[tb_ew_head], tb_ew_last[tb_ew_head]);
          tb_fail("write_mismatch");
        end
        if (tb_job_first_wr[tb_mon_job] < 0) tb_job_first_wr[tb_mon_job] = tb_cycle;
        tb_job_writes_left[tb_mon_job] = tb_job_writes_left[tb_mon_job] - 1;
        if (tb_ew_last[tb_ew_head]) begin
          tb_job_last_wr[tb_mon_job] = tb_cycle;
          tb_unfinished              = tb_unfinished - 1;
          tb_mon_finish_now          = 1'b1;
        end
        tb_mode_writes[tb_job_mode[tb_mon_job]] = tb_mode_writes[tb_job_mode[tb_mon_job]] + 1;
        tb_ew_head                              = (tb_ew_head + 1) % EXP_DEPTH;
        tb_ew_count                             = tb_ew_count - 1;
        tb_writes_posted                        = tb_writes_posted + 1;
        tb_total_writes                         = tb_total_writes + 1;
      end else if (wr_req) begin
        tb_wr_wait = tb_wr_wait + 1;
      end

      // A descriptor accepted at the edge where the active job finishes may go straight to
      // active or through the slot; job_ready is not judged at the next edge.
      if (tb_mon_accept_now && tb_mon_finish_now) tb_ready_dc_next = 1'b1;

      // Cycle watchdog: no handshake for STALL_LIMIT cycles while work is pending.
      if (tb_progress || (tb_jobs_live == 0 && tb_of_count_live == 0)) tb_stall = 0;
      else tb_stall = tb_stall + 1;
      if (tb_stall > STALL_LIMIT) begin
        $display("ERROR: cycle %0d: no handshake for %0d cycles with %0d jobs pending", tb_cycle,
                 STALL_LIMIT, tb_jobs_live);
        tb_fail("watchdog");
      end
    end
    if (tb_cycle > tb_cycle_limit) begin
      $display("ERROR: cycle %0d: test cycle limit %0d reached", tb_cycle, tb_cycle_limit);
      tb_fail("watchdog");
    end
  end

  // ---------------------------------------------------------------- test tasks
  task automatic tb_push_job(input [1:0] mode, input integer src, input integer dst,
                             input integer count, input integer gap);
    integer slot;
    while (tb_of_count_live >= OFFER_DEPTH) @(posedge clk);
    slot              = (tb_of_head + tb_of_count_live) % OFFER_DEPTH;
    tb_of_mode[slot]  = mode;
    tb_of_src[slot]   = tb_addr(src);
    tb_of_dst[slot]   = tb_addr(dst);
    tb_of_count[slot] = tb_count_field(count);
    tb_of_gap[slot]   = gap;
    tb_of_count_live  = tb_of_count_live + 1;
  endtask

  task automatic tb_wait_cycles(input integer cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Wait until every offered descriptor is accepted and every accepted job is done.
  task automatic tb_wait_idle();
    @(posedge clk);
    while (tb_of_count_live != 0 || tb_jobs_live != 0 || job_valid) @(posedge clk);
    tb_wait_cycles(4);
  endtask

  task automatic tb_fill_random(input integer first, input integer words);
    integer index;
    for (index = 0; index < words; index = index + 1)
      u_mem.write_word(tb_addr(first + index), tb_rand_word());
  endtask

  // A random descriptor: mostly normal jobs, now and then rejected or empty ones.
  task automatic tb_push_random_job(input integer max_words);
    integer       pick;
    integer       words;
    integer       gap;
    reg     [1:0] mode;
    pick = tb_below(100);
    mode = tb_mode_of(tb_below(3));
    if (pick < 4) begin
      mode  = FC_MODE_RSVD;
      words = tb_below(40);
    end else if (pick < 7) begin
      words = 0;
    end else if (pick < 9) begin
      words = MEM_WORDS + 1 + tb_below(COUNT_MAX - MEM_WORDS);
    end else if (pick < 11) begin
      words = 1 + tb_below(MEM_WORDS);
    end else begin
      words = 1 + tb_below(max_words);
    end
    gap = (tb_below(4) == 0) ? tb_below(30) : 0;
    tb_push_job(mode, tb_below(MEM_WORDS), tb_below(MEM_WORDS), words, gap);
  endtask

  task automatic tb_reset_pulse();
    integer offset;
    integer length;
    // Assert between edges (2 to 8 time units after a rising edge of a 10-unit clock); release
    // off an edge too. About a third of the pulses end before the next rising edge.
    @(posedge clk);
    offset = 2 + tb_below(7);
    repeat (offset) #1;
    rst_n           = 1'b0;
    tb_reset_pulses = tb_reset_pulses + 1;
    if (tb_below(3) == 0) begin
      length           = 1 + tb_below(9 - offset);
      tb_cov_rst_short = tb_cov_rst_short + 1;
    end else begin
      length = 10 * tb_below(4) + 1 + tb_below(9);
      if ((offset + length) % 10 == 0) length = length + 1;
    end
    repeat (length) #1;
    rst_n = 1'b1;
  endtask

  task automatic tb_require(input integer count, input string name);
    if (count < 1) begin
      $display("ERROR: cover point not hit: %s", name);
      tb_fail("cover_missed");
    end else begin
      $display("COVER %s %0d", name, count);
    end
  endtask

  // End of every test: nothing outstanding in the block, the models or the scoreboard.
  task automatic tb_end_check();
    tb_wait_idle();
    tb_wait_cycles(50);
    if (tb_ew_count != 0 || tb_er_count != 0 || tb_jobs_live != 0 || tb_rd_outstanding) begin
      $display("ERROR: end: %0d writes, %0d reads, %0d jobs still expected, read out %b",
               tb_ew_count, tb_er_count, tb_jobs_live, tb_rd_outstanding);
      tb_fail("outstanding_at_end");
    end
    if (busy !== 1'b0 || rd_req !== 1'b0 || wr_req !== 1'b0 || job_ready !== 1'b1 ||
        u_mem.mm_q_count != 0) begin
      $display("ERROR: end: busy %b rd_req %b wr_req %b job_ready %b reads in memory %0d", busy,
               rd_req, wr_req, job_ready, u_mem.mm_q_count);
      tb_fail("not_idle_at_end");
    end
    if (u_sink.sk_write_count != tb_total_writes) begin
      $display("ERROR: end: sink posted %0d writes, scoreboard checked %0d", u_sink.sk_write_count,
               tb_total_writes);
      tb_fail("write_count");
    end
    $display("INFO: %0d cycles, %0d writes checked, %0d dones, %0d jobs dropped by reset",
             tb_cycle, tb_total_writes, tb_done_total, tb_dropped_jobs);
  endtask

  // ---------------------------------------------------------------- tests
  task automatic run_top_exhaustive();
    integer        mode;
    integer        job;
    integer        serial;
    integer        half;
    integer        index;
    integer        job_words;
    reg     [31:0] word;
    job_words = MEM_WORDS / 2;
    u_mem.set_knobs(1'b0, 70, 2, 0, 2, 0);
    u_sink.set_knobs(1'b0, 70, 2, 0);
    serial = 0;
    // Two halves of the memory alternate, so one job is filled while the other runs.
    for (mode = 0; mode < 3; mode = mode + 1) begin
      for (job = 0; job < 65536 / job_words; job = job + 1) begin
        half = serial % 2;
        while (tb_done_total < serial - 1) @(posedge clk);
        for (index = 0; index < job_words; index = index + 1) begin
          word = job * job_words + index;
          u_mem.write_word(tb_addr(half * job_words + index), word[15:0]);
        end
        tb_push_job(mode[1:0], half * job_words, tb_below(MEM_WORDS), job_words, 0);
        serial = serial + 1;
      end
    end
    tb_end_check();
    for (mode = 0; mode < 3; mode = mode + 1) begin
      if (tb_mode_writes[mode] != 65536) begin
        $display("ERROR: mode %s: %0d words checked, expected 65536", tb_mode_name(mode[1:0]),
                 tb_mode_writes[mode]);
        tb_fail("not_exhaustive");
      end
    end
  endtask

  task automatic run_top_corners();
    reg     [15:0] list                [0:255];
    integer        words;
    integer        bit_index;
    integer        mode;
    integer        index;
    integer        latency_zero_before;
    reg     [31:0] value;
    words = 0;
    // Each octave boundary 2^k-1, 2^k, 2^k+1.
    for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
      value         = (32'd1 << bit_index) - 32'd1;
      list[words]   = value[15:0];
      value         = 32'd1 << bit_index;
      list[words+1] = value[15:0];
      value         = (32'd1 << bit_index) + 32'd1;
      list[words+2] = value[15:0];
      words         = words + 3;
    end
    // Zero and all-ones.
    list[words]   = 16'h0000;
    list[words+1] = 16'hffff;
    words         = words + 2;
    // Illegal 14->8 rows: D14 only, D15 only, both, alone and with each lower bit set.
    list[words]   = 16'h4000;
    list[words+1] = 16'h8000;
    list[words+2] = 16'hc000;
    list[words+3] = 16'h7fff;
    list[words+4] = 16'hbfff;
    list[words+5] = 16'h5000;
    list[words+6] = 16'h9000;
    list[words+7] = 16'hefff;
    words         = words + 8;
    for (bit_index = 0; bit_index < 14; bit_index = bit_index + 1) begin
      value         = 32'h4000 | (32'd1 << bit_index);
      list[words]   = value[15:0];
      value         = 32'h8000 | (32'd1 << bit_index);
      list[words+1] = value[15:0];
      value         = 32'hc000 | (32'd1 << bit_index);
      list[words+2] = value[15:0];
      words         = words + 3;
    end
    // 12->8 MSL 0 to 2 (every word below 8) and MSL 15.
    for (index = 0; index < 8; index = index + 1) begin
      value       = index;
      list[words] = value[15:0];
      words       = words + 1;
    end
    list[words]   = 16'h8001;
    list[words+1] = 16'h8007;
    list[words+2] = 16'h80ff;
    list[words+3] = 16'haaaa;
    list[words+4] = 16'hd555;
    words         = words + 5;
    for (index = 0; index < words; index = index + 1) u_mem.write_word(tb_addr(index), list[index]);
    u_mem.set_knobs(1'b0, 40, 3, 0, 3, 0);
    u_sink.set_knobs(1'b0, 40, 3, 0);
    for (mode = 0; mode < 3; mode = mode + 1)
      tb_push_job(mode[1:0], 0, 100 * mode + 7, words, tb_below(3));
    // Each word alone as a one-word job too, so every corner also opens and closes a job.
    for (mode = 0; mode < 3; mode = mode + 1)
      for (index = 0; index < words; index = index + 1)
        tb_push_job(mode[1:0], index, tb_below(MEM_WORDS), 1, 0);
    tb_wait_idle();
    // Again with every read answered in its grant cycle (latency 0): first with random grant
    // delays and write backpressure, then with grant every cycle, where each word goes
    // straight to the engine or, while the engine is busy, into the word buffer.
    latency_zero_before = tb_cov_rd_latency[0];
    u_mem.set_knobs(1'b0, 40, 3, 0, 3, 0);
    u_mem.set_fixed_latency(0);
    for (mode = 0; mode < 3; mode = mode + 1)
      tb_push_job(mode[1:0], 0, 100 * mode + 11, words, tb_below(3));
    tb_wait_idle();
    u_mem.set_knobs(1'b1, 100, 0, 0, 1, 0);
    u_mem.set_fixed_latency(0);
    u_sink.set_knobs(1'b1, 100, 0, 0);
    for (mode = 0; mode < 3; mode = mode + 1) tb_push_job(mode[1:0], 0, 100 * mode + 13, words, 0);
    tb_end_check();
    for (mode = 0; mode < 3; mode = mode + 1) begin
      if (tb_mode_writes[mode] != 4 * words) begin
        $display("ERROR: mode %s: %0d corner words checked, expected %0d", tb_mode_name(mode[1:0]),
                 tb_mode_writes[mode], 4 * words);
        tb_fail("corners_incomplete");
      end
    end
    if (tb_cov_rd_latency[0] - latency_zero_before != 6 * words) begin
      $display("ERROR: %0d reads answered in the grant cycle, expected %0d",
               tb_cov_rd_latency[0] - latency_zero_before, 6 * words);
      tb_fail("corners_latency_0");
    end
    $display("INFO: %0d corner words in each mode, %0d of them twice at read latency 0", words,
             words);
    tb_require(tb_cov_rd_latency[0], "read_latency_0");
  endtask

  task automatic run_top_jobs();
    integer index;
    tb_fill_random(0, MEM_WORDS);
    u_mem.set_knobs(1'b0, 40, 3, 0, 3, 0);
    u_sink.set_knobs(1'b0, 40, 3, 0);
    // One at a time into an idle block: normal, empty, rejected (mode 3, count too large).
    tb_push_job(FC_MODE_14TO8, 10, 20, 5, 0);
    tb_wait_idle();
    tb_push_job(FC_MODE_16TO8, 0, 0, 0, 0);
    tb_wait_idle();
    tb_push_job(FC_MODE_RSVD, 5, 5, 4, 0);
    tb_wait_idle();
    tb_push_job(FC_MODE_14TO8, 5, 5, MEM_WORDS + 1, 0);
    tb_wait_idle();
    tb_push_job(FC_MODE_12TO8, 0, 0, COUNT_MAX, 0);
    tb_wait_idle();
    tb_push_job(FC_MODE_RSVD, 0, 0, 0, 0);
    tb_wait_idle();
    // Back to back, offered while one runs, rejected and empty jobs in between.
    tb_push_job(FC_MODE_14TO8, 100, 300, 20, 0);
    tb_push_job(FC_MODE_16TO8, 100, 400, 20, 0);
    tb_push_job(FC_MODE_RSVD, 100, 400, 7, 0);
    tb_push_job(FC_MODE_12TO8, 100, 500, 20, 0);
    tb_push_job(FC_MODE_16TO8, 100, 500, 0, 0);
    tb_push_job(FC_MODE_14TO8, 120, 520, 1, 0);
    tb_push_job(FC_MODE_12TO8, 0, 0, MEM_WORDS + 2, 0);
    tb_push_job(FC_MODE_16TO8, 130, 530, 33, 0);
    tb_push_job(FC_MODE_14TO8, 0, 0, 0, 0);
    tb_push_job(FC_MODE_12TO8, 140, 540, 3, 0);
    tb_push_job(FC_MODE_RSVD, 0, 0, 0, 0);
    tb_push_job(FC_MODE_16TO8, 0, 0, 0, 0);
    tb_push_job(FC_MODE_14TO8, 150, 550, 2, 0);
    tb_wait_idle();
    // Source and destination address wrap.
    tb_push_job(FC_MODE_16TO8, MEM_WORDS - 4, 50, 12, 0);
    tb_push_job(FC_MODE_12TO8, 60, MEM_WORDS - 3, 9, 0);
    tb_push_job(FC_MODE_14TO8, MEM_WORDS - 1, MEM_WORDS - 1, 2, 0);
    tb_wait_idle();
    // Count exactly 2^ADDR_W, from offsets so that both address counters wrap.
    tb_push_job(FC_MODE_14TO8, 37, 901, MEM_WORDS, 0);
    tb_push_job(FC_MODE_16TO8, 0, 0, MEM_WORDS, 0);
    tb_push_job(FC_MODE_12TO8, MEM_WORDS - 1, 1, MEM_WORDS, 0);
    tb_wait_idle();
    // Mode change on every job over the same words, short jobs back to back.
    for (index = 0; index < 24; index = index + 1)
      tb_push_job(tb_mode_of(index % 3), 200, 600 + index, 1 + (index % 4), 0);
    tb_end_check();
    tb_require(tb_cov_slot_full, "slot_full");
    tb_require(tb_cov_reject_mode, "rejected_mode3");
    tb_require(tb_cov_reject_count, "rejected_count");
    tb_require(tb_cov_empty, "empty_job");
    tb_require(tb_cov_src_wrap, "src_wrap");
    tb_require(tb_cov_dst_wrap, "dst_wrap");
    tb_require(tb_cov_mode_change, "mode_change");
    tb_require(tb_cov_full_count, "count_full");
  endtask

  task automatic run_top_random();
    integer batch;
    integer job;
    tb_fill_random(0, MEM_WORDS);
    for (batch = 0; batch < 4; batch = batch + 1) begin
      case (batch)
        0: begin
          u_mem.set_knobs(1'b0, 30, 4, 8, 4, 3);
          u_mem.set_slow(5, 100, 300);
          u_sink.set_knobs(1'b0, 30, 4, 8);
        end
        1: begin
          u_mem.set_knobs(1'b0, 80, 1, 2, 1, 5);
          u_sink.set_knobs(1'b0, 10, 8, 10);
        end
        2: begin
          u_mem.set_knobs(1'b0, 10, 8, 10, 6, 2);
          u_sink.set_knobs(1'b0, 80, 1, 2);
        end
        default: begin
          u_mem.set_knobs(1'b0, 50, 2, 4, 2, 8);
          u_sink.set_knobs(1'b0, 50, 2, 4);
        end
      endcase
      for (job = 0; job < 60; job = job + 1) tb_push_random_job(48);
      tb_wait_idle();
      // New contents only while idle: the expected bytes were taken at acceptance.
      tb_fill_random(0, MEM_WORDS);
    end
    tb_end_check();
    tb_require(tb_cov_rd_delay[0], "read_grant_delay_0");
    tb_require(tb_cov_rd_delay[1], "read_grant_delay_1");
    tb_require(tb_cov_rd_delay[2], "read_grant_delay_100_plus");
    tb_require(tb_cov_wr_delay[0], "write_grant_delay_0");
    tb_require(tb_cov_wr_delay[1], "write_grant_delay_1");
    tb_require(tb_cov_wr_delay[2], "write_grant_delay_100_plus");
    tb_require(tb_cov_stray, "stray_rd_valid");
    tb_require(tb_cov_rd_latency[0], "read_latency_0");
    tb_require(tb_cov_rd_latency[1], "read_latency_1");
    tb_require(tb_cov_rd_latency[2], "read_latency_100_plus");
  endtask

  task automatic run_top_reset();
    integer round;
    integer job;
    tb_fill_random(0, MEM_WORDS);
    u_mem.set_knobs(1'b0, 40, 3, 2, 3, 2);
    u_sink.set_knobs(1'b0, 40, 3, 2);
    for (round = 0; round < 80; round = round + 1) begin
      for (job = 0; job < 1 + tb_below(3); job = job + 1) tb_push_random_job(40);
      tb_wait_cycles(tb_below(250));
      tb_reset_pulse();
    end
    // After the last reset: later jobs must be correct.
    for (job = 0; job < 30; job = job + 1) tb_push_random_job(40);
    tb_end_check();
    $display("INFO: %0d resets, %0d shorter than one clock", tb_reset_pulses, tb_cov_rst_short);
    tb_require(tb_cov_rst_idle, "reset_idle");
    tb_require(tb_cov_rst_rd_req, "reset_read_requested");
    tb_require(tb_cov_rst_rd_out, "reset_read_outstanding");
    tb_require(tb_cov_rst_engine, "reset_word_in_engine");
    tb_require(tb_cov_rst_wr_req, "reset_byte_waiting");
    tb_require(tb_cov_rst_slot, "reset_descriptor_waiting");
    tb_require(tb_cov_rst_short, "reset_shorter_than_clock");
    tb_require(tb_dropped_jobs, "jobs_dropped");
  endtask

  // Grant every cycle, read latency 1 (the target's condition) and then 0; the same limits.
  task automatic run_top_perf();
    integer mode;
    integer size_index;
    integer words;
    integer latency;
    reg     perf_failed;
    perf_failed = 1'b0;
    u_sink.set_knobs(1'b1, 100, 0, 0);
    // Worst-case word in every mode: zero runs the longest step sequence.
    for (words = 0; words < 64; words = words + 1) u_mem.write_word(tb_addr(words), 16'h0000);
    for (latency = 1; latency >= 0; latency = latency - 1) begin
      tb_wait_idle();
      u_mem.set_knobs(1'b1, 100, 0, 0, 1, 0);
      u_mem.set_fixed_latency(latency);
      for (mode = 0; mode < 3; mode = mode + 1) begin
        for (size_index = 0; size_index < 3; size_index = size_index + 1) begin
          words = (size_index == 0) ? 1 : (size_index == 1) ? 2 : 64;
          tb_wait_idle();
          tb_push_job(mode[1:0], 0, 0, words, 0);
          tb_wait_idle();
          $write("PERF mode=%s words=%0d read_latency=%0d ", tb_mode_name(mode[1:0]), words,
                 latency);
          $display("first_byte=%0d limit_first=%0d done=%0d limit_done=%0d", tb_last_first_byte,
                   PERF_FIRST_LIMIT, tb_last_done, PERF_WORD_LIMIT * words);
          if (tb_last_first_byte < 0 || tb_last_first_byte > PERF_FIRST_LIMIT ||
              tb_last_done > PERF_WORD_LIMIT * words)
            perf_failed = 1'b1;
        end
      end
    end
    tb_end_check();
    tb_require(tb_cov_rd_latency[0], "read_latency_0");
    tb_require(tb_cov_rd_latency[1], "read_latency_1");
    if (perf_failed) tb_fail("perf_target");
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    rst_n                = 1'b0;
    job_valid            = 1'b0;
    job_mode             = 2'd0;
    job_src_addr         = {ADDR_W{1'b0}};
    job_dst_addr         = {ADDR_W{1'b0}};
    job_count            = {(ADDR_W + 1) {1'b0}};
    tb_finished          = 1'b0;
    tb_cycle             = 0;
    tb_stall             = 0;
    tb_job_head          = 0;
    tb_jobs_live         = 0;
    tb_unfinished        = 0;
    tb_serial            = 0;
    tb_er_head           = 0;
    tb_er_count          = 0;
    tb_ew_head           = 0;
    tb_ew_count          = 0;
    tb_rd_outstanding    = 1'b0;
    tb_words_returned    = 0;
    tb_writes_posted     = 0;
    tb_total_writes      = 0;
    tb_done_total        = 0;
    tb_dropped_jobs      = 0;
    tb_mode_writes[0]    = 0;
    tb_mode_writes[1]    = 0;
    tb_mode_writes[2]    = 0;
    tb_mode_writes[3]    = 0;
    tb_release_edges     = 0;
    tb_ready_up          = 1'b0;
    tb_ready_dc_next     = 1'b0;
    tb_reset_events      = 0;
    tb_reset_seen        = 0;
    tb_rd_wait           = 0;
    tb_wr_wait           = 0;
    tb_last_first_byte   = -1;
    tb_last_done         = -1;
    tb_prev_mode         = -1;
    tb_cov_rd_delay[0]   = 0;
    tb_cov_rd_delay[1]   = 0;
    tb_cov_rd_delay[2]   = 0;
    tb_cov_wr_delay[0]   = 0;
    tb_cov_wr_delay[1]   = 0;
    tb_cov_wr_delay[2]   = 0;
    tb_cov_rd_latency[0] = 0;
    tb_cov_rd_latency[1] = 0;
    tb_cov_rd_latency[2] = 0;
    tb_rd_latency        = 0;
    tb_cov_stray         = 0;
    tb_cov_slot_full     = 0;
    tb_cov_reject_mode   = 0;
    tb_cov_reject_count  = 0;
    tb_cov_empty         = 0;
    tb_cov_src_wrap      = 0;
    tb_cov_dst_wrap      = 0;
    tb_cov_mode_change   = 0;
    tb_cov_full_count    = 0;
    tb_cov_rst_rd_req    = 0;
    tb_cov_rst_rd_out    = 0;
    tb_cov_rst_engine    = 0;
    tb_cov_rst_wr_req    = 0;
    tb_cov_rst_slot      = 0;
    tb_cov_rst_idle      = 0;
    tb_cov_rst_short     = 0;
    tb_snap_rd_req       = 1'b0;
    tb_reset_pulses      = 0;
    tb_snap_wr_req       = 1'b0;
    tb_of_head           = 0;
    tb_of_count_live     = 0;
    tb_idle_cycles       = 0;
    tb_cycle_limit       = 100000;
    if (!$value$plusargs("test=%s", tb_test)) begin
      tb_test = "none";
      $display("ERROR: no +test=<name> given");
      tb_fail("no_test");
    end
    // Fixed default seed per test; top_xinit repeats top_random's stimulus.
    if (tb_test == "top_exhaustive") begin
      tb_seed        = 11;
      tb_cycle_limit = 8000000;
    end else if (tb_test == "top_corners") begin
      tb_seed        = 12;
      tb_cycle_limit = 200000;
    end else if (tb_test == "top_jobs") begin
      tb_seed        = 13;
      tb_cycle_limit = 400000;
    end else if (tb_test == "top_random" || tb_test == "top_xinit") begin
      tb_seed        = 14;
      tb_cycle_limit = 1500000;
    end else if (tb_test == "top_reset") begin
      tb_seed        = 15;
      tb_cycle_limit = 500000;
    end else if (tb_test == "top_perf") begin
      tb_seed        = 17;
      tb_cycle_limit = 50000;
    end else begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    $display("INFO: test %s seed %0d ADDR_W %0d", tb_test, tb_seed, ADDR_W);
    tb_rng       = tb_next(tb_seed ^ 32'h1234_5678);
    tb_noise_rng = tb_next(tb_seed ^ 32'h0bad_cafe);
    u_mem.set_seed(tb_seed);
    u_sink.set_seed(tb_seed);

    // Power-on reset: low for five edges, released between edges.
    repeat (5) @(posedge clk);
    #3;
    rst_n         = 1'b1;
    tb_reset_seen = tb_reset_events;

    if (tb_test == "top_exhaustive") run_top_exhaustive();
    else if (tb_test == "top_corners") run_top_corners();
    else if (tb_test == "top_jobs") run_top_jobs();
    else if (tb_test == "top_random" || tb_test == "top_xinit") run_top_random();
    else if (tb_test == "top_reset") run_top_reset();
    else if (tb_test == "top_perf") run_top_perf();
    else tb_fail("unknown_test");
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
