// fc_cover.sv: cover properties of the specification's "Cover points" table, one label each,
// seen from the ports of fc_state_counter, fc_engine and fast_compressor. Bound to each of
// them by fc_cover_bind.sv, with the groups of the other scopes tied low; a point counts when
// any instance hits it in any test (tests/coverage_report.sh). Verilator builds only.
module fc_cover #(
    parameter integer ADDR_W = 10
) (
    input logic              clk,
    input logic              rst_n,
    // fc_state_counter ports
    input logic              en_cnt_load,
    input logic [       1:0] en_cnt_mode,
    input logic              en_cnt_step,
    input logic [       4:0] sc_state,
    input logic              sc_last_step,
    // fc_engine ports
    input logic              fe_word_valid,
    input logic [      15:0] fe_word,
    input logic [       1:0] jc_mode,
    input logic              en_word_ready,
    input logic              en_byte_valid,
    input logic              st_byte_ready,
    // fast_compressor ports, and the read want of job control to the fetch
    input logic              jc_rd_want,
    input logic              job_valid,
    input logic              job_ready,
    input logic [       1:0] job_mode,
    input logic [  ADDR_W:0] job_count,
    input logic              done_valid,
    input logic              rd_req,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              rd_gnt,
    input logic              rd_valid,
    input logic              wr_req,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              wr_gnt
);
  `include "fc_defs.vh"

  // Octave boundaries 2^k-1, 2^k and 2^k+1 for k = 0 to 15, as the test plan's top_corners.
  localparam integer OCTAVES = 16;
  localparam integer OCT_BITS = 3 * OCTAVES;
  localparam integer WAIT_W = 8;
  // A grant delay or read latency of this many cycles or more counts as "many": the test
  // plan's hold-offs and slow reads are hundreds of cycles.
  localparam [WAIT_W-1:0] WAIT_MANY = 8'd100;
  localparam [WAIT_W-1:0] WAIT_MAX = {WAIT_W{1'b1}};
  localparam [ADDR_W-1:0] ADDR_TOP = {ADDR_W{1'b1}};
  localparam [ADDR_W-1:0] ADDR_ZERO = {ADDR_W{1'b0}};
  localparam [ADDR_W:0] COUNT_ZERO = {(ADDR_W + 1) {1'b0}};
  localparam [ADDR_W:0] COUNT_FULL = {1'b1, {ADDR_W{1'b0}}};

  logic                cv_load;
  logic                cv_job_take;
  logic                cv_job_legal;
  logic                cv_rd_post;
  logic                cv_wr_post;
  // Mode latched by the counter at load, kept here because it is not a port.
  logic                cv_cnt_loaded_q;
  logic [         1:0] cv_cnt_mode_q;
  // Boundary words loaded per mode; bit 3k + j is the word 2^k - 1 + j. Never cleared, so
  // words seen before a reset still count.
  logic [OCT_BITS-1:0] cv_oct_14_q;
  logic [OCT_BITS-1:0] cv_oct_16_q;
  logic [OCT_BITS-1:0] cv_oct_12_q;
  logic [OCT_BITS-1:0] cv_oct_word;
  logic                cv_prev_valid_q;
  logic [         1:0] cv_prev_mode_q;
  logic [  WAIT_W-1:0] cv_rd_wait_q;
  logic [  WAIT_W-1:0] cv_wr_wait_q;
  logic                cv_rd_top_q;
  logic                cv_wr_top_q;
  logic                cv_rd_out_q;
  // Clocks since the grant edge of the read outstanding, saturating: 1 in the cycle after it.
  logic [  WAIT_W-1:0] cv_rd_lat_q;

  assign cv_load = fe_word_valid && en_word_ready;
  assign cv_job_take = job_valid && job_ready;
  assign cv_job_legal = (job_mode != FC_MODE_RSVD) && (job_count != COUNT_ZERO) &&
      (job_count <= COUNT_FULL);
  assign cv_rd_post = rd_req && rd_gnt;
  assign cv_wr_post = wr_req && wr_gnt;

  always @* begin
    for (int k = 0; k < OCTAVES; k++) begin
      cv_oct_word[3*k]   = {16'd0, fe_word} == (32'd1 << k) - 32'd1;
      cv_oct_word[3*k+1] = {16'd0, fe_word} == (32'd1 << k);
      cv_oct_word[3*k+2] = {16'd0, fe_word} == (32'd1 << k) + 32'd1;
    end
  end

  initial begin
    cv_oct_14_q = '0;
    cv_oct_16_q = '0;
    cv_oct_12_q = '0;
  end

  always @(posedge clk) begin
    if (rst_n && cv_load && jc_mode == FC_MODE_14TO8) cv_oct_14_q <= cv_oct_14_q | cv_oct_word;
    if (rst_n && cv_load && jc_mode == FC_MODE_16TO8) cv_oct_16_q <= cv_oct_16_q | cv_oct_word;
    if (rst_n && cv_load && jc_mode == FC_MODE_12TO8) cv_oct_12_q <= cv_oct_12_q | cv_oct_word;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv_cnt_loaded_q <= 1'b0;
      cv_cnt_mode_q   <= FC_MODE_14TO8;
      cv_prev_valid_q <= 1'b0;
      cv_prev_mode_q  <= FC_MODE_14TO8;
      cv_rd_wait_q    <= '0;
      cv_wr_wait_q    <= '0;
      cv_rd_top_q     <= 1'b0;
      cv_wr_top_q     <= 1'b0;
      cv_rd_out_q     <= 1'b0;
      cv_rd_lat_q     <= '0;
    end else begin
      if (en_cnt_load) begin
        cv_cnt_loaded_q <= 1'b1;
        cv_cnt_mode_q   <= en_cnt_mode;
      end
      if (cv_job_take && cv_job_legal) begin
        cv_prev_valid_q <= 1'b1;
        cv_prev_mode_q  <= job_mode;
      end
      // Cycles a request has waited for its grant, saturating.
      if (cv_rd_post) cv_rd_wait_q <= '0;
      else if (rd_req && cv_rd_wait_q != WAIT_MAX) cv_rd_wait_q <= cv_rd_wait_q + 1'b1;
      if (cv_wr_post) cv_wr_wait_q <= '0;
      else if (wr_req && cv_wr_wait_q != WAIT_MAX) cv_wr_wait_q <= cv_wr_wait_q + 1'b1;
      // The last posted address was the top one. A done falls between the last access of
      // one job and the first of the next, so it ends the run of one job's addresses.
      if (cv_rd_post) cv_rd_top_q <= rd_addr == ADDR_TOP;
      else if (done_valid) cv_rd_top_q <= 1'b0;
      if (cv_wr_post) cv_wr_top_q <= wr_addr == ADDR_TOP;
      else if (done_valid) cv_wr_top_q <= 1'b0;
      // Read outstanding, as the port shows it: from the grant edge to its rd_valid; a read
      // answered in its grant cycle is never outstanding.
      if (cv_rd_post && !rd_valid) cv_rd_out_q <= 1'b1;
      else if (rd_valid) cv_rd_out_q <= 1'b0;
      if (cv_rd_post) cv_rd_lat_q <= WAIT_W'(1);
      else if (cv_rd_out_q && cv_rd_lat_q != WAIT_MAX) cv_rd_lat_q <= cv_rd_lat_q + 1'b1;
    end
  end

  // Cover point: each octave boundary, per mode.
  cp_octave_boundary_14to8 :
  cover property (@(posedge clk) &cv_oct_14_q);
  cp_octave_boundary_16to8 :
  cover property (@(posedge clk) &cv_oct_16_q);
  cp_octave_boundary_12to8 :
  cover property (@(posedge clk) &cv_oct_12_q);

  // Cover point: zero and all-ones, per mode.
  cp_zero_14to8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_load && jc_mode == FC_MODE_14TO8 && fe_word == 16'h0000);
  cp_zero_16to8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_load && jc_mode == FC_MODE_16TO8 && fe_word == 16'h0000);
  cp_zero_12to8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_load && jc_mode == FC_MODE_12TO8 && fe_word == 16'h0000);
  cp_all_ones_14to8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_load && jc_mode == FC_MODE_14TO8 && fe_word == 16'hffff);
  cp_all_ones_16to8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_load && jc_mode == FC_MODE_16TO8 && fe_word == 16'hffff);
  cp_all_ones_12to8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_load && jc_mode == FC_MODE_12TO8 && fe_word == 16'hffff);

  // Cover point: each illegal row.
  cp_illegal_14to8_msl14 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_load && jc_mode == FC_MODE_14TO8 && fe_word[15:14] == 2'b01);
  cp_illegal_14to8_msl15 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_load && jc_mode == FC_MODE_14TO8 && fe_word[15]);
  cp_illegal_12to8_msl15 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_load && jc_mode == FC_MODE_12TO8 && fe_word[15]);

  // Cover point: every counter state of every mode.
  // The states of the specification's "State sequences" tables, preset first.
  cp_state_14to8_11110 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_14TO8 && sc_state == 5'b11110);
  cp_state_14to8_10101 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_14TO8 && sc_state == 5'b10101);
  cp_state_14to8_10100 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_14TO8 && sc_state == 5'b10100);
  cp_state_14to8_10011 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_14TO8 && sc_state == 5'b10011);
  cp_state_14to8_01101 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_14TO8 && sc_state == 5'b01101);
  cp_state_14to8_01100 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_14TO8 && sc_state == 5'b01100);
  cp_state_14to8_01011 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_14TO8 && sc_state == 5'b01011);
  cp_state_14to8_01010 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_14TO8 && sc_state == 5'b01010);
  cp_state_14to8_00011 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_14TO8 && sc_state == 5'b00011);
  cp_state_14to8_00010 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_14TO8 && sc_state == 5'b00010);
  cp_state_14to8_00001 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_14TO8 && sc_state == 5'b00001);
  cp_state_14to8_00000 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_14TO8 && sc_state == 5'b00000);
  cp_state_16to8_10111 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b10111);
  cp_state_16to8_10110 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b10110);
  cp_state_16to8_10101 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b10101);
  cp_state_16to8_10100 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b10100);
  cp_state_16to8_01111 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b01111);
  cp_state_16to8_01110 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b01110);
  cp_state_16to8_01101 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b01101);
  cp_state_16to8_01100 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b01100);
  cp_state_16to8_01011 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b01011);
  cp_state_16to8_01010 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b01010);
  cp_state_16to8_00011 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b00011);
  cp_state_16to8_00010 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b00010);
  cp_state_16to8_00001 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b00001);
  cp_state_16to8_00000 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_16TO8 && sc_state == 5'b00000);
  cp_state_12to8_10111 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_12TO8 && sc_state == 5'b10111);
  cp_state_12to8_10110 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_12TO8 && sc_state == 5'b10110);
  cp_state_12to8_10101 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_12TO8 && sc_state == 5'b10101);
  cp_state_12to8_10100 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_12TO8 && sc_state == 5'b10100);
  cp_state_12to8_10011 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_12TO8 && sc_state == 5'b10011);
  cp_state_12to8_10010 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_12TO8 && sc_state == 5'b10010);
  cp_state_12to8_10001 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_12TO8 && sc_state == 5'b10001);
  cp_state_12to8_10000 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_cnt_loaded_q && cv_cnt_mode_q == FC_MODE_12TO8 && sc_state == 5'b10000);

  // Cover point: mode change between jobs.
  // A job that transfers, in another mode than the job that transferred before it.
  cp_mode_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_job_take && cv_job_legal && cv_prev_valid_q && job_mode != cv_prev_mode_q);

  // Cover point: reset in each engine phase.
  // Sampled at the falling edge of the unit's reset, before its flops clear; this also
  // catches a pulse shorter than a clock.
  cp_reset_in_load :
  cover property (@(negedge rst_n) en_cnt_load);
  cp_reset_in_shift :
  cover property (@(negedge rst_n) en_cnt_step && !sc_last_step);
  cp_reset_at_last_step :
  cover property (@(negedge rst_n) en_cnt_step && sc_last_step);
  cp_reset_byte_waiting :
  cover property (@(negedge rst_n) en_byte_valid);

  // Cover point: read and write grant delays.
  cp_read_grant_delay_0 :
  cover property (@(posedge clk) disable iff (!rst_n) cv_rd_post && cv_rd_wait_q == 0);
  cp_read_grant_delay_1 :
  cover property (@(posedge clk) disable iff (!rst_n) cv_rd_post && cv_rd_wait_q == 1);
  cp_read_grant_delay_many :
  cover property (@(posedge clk) disable iff (!rst_n) cv_rd_post && cv_rd_wait_q >= WAIT_MANY);
  cp_write_grant_delay_0 :
  cover property (@(posedge clk) disable iff (!rst_n) cv_wr_post && cv_wr_wait_q == 0);
  cp_write_grant_delay_1 :
  cover property (@(posedge clk) disable iff (!rst_n) cv_wr_post && cv_wr_wait_q == 1);
  cp_write_grant_delay_many :
  cover property (@(posedge clk) disable iff (!rst_n) cv_wr_post && cv_wr_wait_q >= WAIT_MANY);

  // Cover point: read latency, counted from the grant cycle: 0 is an answer in it.
  cp_read_latency_0 :
  cover property (@(posedge clk) disable iff (!rst_n) cv_rd_post && rd_valid);
  cp_read_latency_1 :
  cover property (@(posedge clk) disable iff (!rst_n) cv_rd_out_q && rd_valid && cv_rd_lat_q == 1);
  cp_read_latency_many :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_rd_out_q && rd_valid && cv_rd_lat_q >= WAIT_MANY);

  // Cover point: backpressure.
  // Read port: a word waits for the engine, so the fetch holds back a read that job control
  // wants. Write port: no grant, so the engine's byte waits for the store.
  cp_backpressure_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      jc_rd_want && !rd_req && fe_word_valid && !en_word_ready);
  cp_backpressure_write :
  cover property (@(posedge clk) disable iff (!rst_n) en_byte_valid && !st_byte_ready);

  // Cover point: rejected and empty jobs.
  cp_rejected_mode3 :
  cover property (@(posedge clk) disable iff (!rst_n) cv_job_take && job_mode == FC_MODE_RSVD);
  cp_rejected_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_job_take && job_mode != FC_MODE_RSVD && job_count > COUNT_FULL);
  cp_empty_job :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_job_take && job_mode != FC_MODE_RSVD && job_count == COUNT_ZERO);

  // Cover point: address wrap.
  // The access at address 0 follows the one at the top address within one job.
  cp_wrap_source :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_rd_post && rd_addr == ADDR_ZERO && cv_rd_top_q);
  cp_wrap_destination :
  cover property (@(posedge clk) disable iff (!rst_n)
      cv_wr_post && wr_addr == ADDR_ZERO && cv_wr_top_q);

  // Cover point: stray rd_valid.
  cp_stray_rd_valid :
  cover property (@(posedge clk) disable iff (!rst_n) rd_valid && !cv_rd_out_q && !cv_rd_post);

endmodule
