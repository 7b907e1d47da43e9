// fast_payload.v: top level of the FAST payload subsystem: discriminator pulses in, a
// line-coded telemetry stream out. The counter bank, compressor and formatter are used
// through their top modules, unchanged; instances and wiring only.

module fast_payload #(
    parameter integer NUM_CH     = 16,
    parameter integer ADDR_W     = 10,
    parameter integer CODE_DEPTH = 512
) (
    input  wire              clk,
    input  wire              rst_n,
    // Discriminator pulses, asynchronous
    input  wire [NUM_CH-1:0] ev_in,
    // Counter bank configuration and region bases
    input  wire              cb_enable,
    input  wire              intv_strobe,
    input  wire [      23:0] intv_len,
    input  wire [       4:0] avg_len,
    input  wire [ADDR_W-1:0] burst_base,
    input  wire [ADDR_W-1:0] avg_base,
    // Payload enable: queue jobs and send packets
    input  wire              enable,
    // Formatter configuration, sampled at each frame's commit edge
    input  wire              cfg_enable,
    input  wire [      31:0] cfg_sync_pattern,
    input  wire [       2:0] cfg_sync_len,
    input  wire [      10:0] cfg_frame_len,
    input  wire [       8:0] cfg_subframe_len,
    input  wire              cfg_sync_complement,
    input  wire [       7:0] cfg_fill,
    input  wire [       2:0] cfg_line_code,
    input  wire [      15:0] cfg_bit_period,
    // Serial output and formatter status
    output wire              line_out,
    output wire              bit_clk,
    output wire              bit_strobe,
    output wire              frame_start,
    output wire [       7:0] frame_id,
    output wire              frame_clamped,
    output wire [       9:0] fill_count,
    output wire [      15:0] frames_sent,
    // Counter bank status
    output wire              dump_valid,
    output wire              dump_bank,
    output wire              dump_avg,
    output wire              dump_avg_bank,
    output wire [      15:0] dump_seq,
    output wire              dump_sat,
    output wire              dump_partial,
    output wire              overrun,
    output wire [      15:0] overrun_count,
    output wire              cb_busy,
    // Payload status
    output wire [      15:0] packets_sent,
    output wire [      15:0] packets_dropped,
    output wire [      15:0] collisions,
    output wire [      15:0] job_errors,
    output wire [      15:0] fifo_high_water,
    output wire              busy
);

  `include "pl_defs.vh"

  localparam [31:0] JOB_COUNT_32 = NUM_CH;
  localparam [ADDR_W:0] JOB_COUNT = JOB_COUNT_32[ADDR_W:0];

  wire                                     rs_rst_n;
  // Counter bank write port
  wire                                     cb_wr_req;
  wire [                       ADDR_W-1:0] cb_wr_addr;
  wire [                             15:0] cb_wr_data;
  wire                                     ar_cb_gnt;
  wire                                     ar_cb_post;
  // Compressor ports
  wire                                     js_job_valid;
  wire                                     fc_job_ready;
  wire [                              1:0] js_job_mode;
  wire [                       ADDR_W-1:0] js_job_src;
  wire                                     fc_done_valid;
  wire                                     fc_done_illegal;
  wire                                     fc_done_error;
  wire                                     fc_busy;
  wire                                     fc_rd_req;
  wire [                       ADDR_W-1:0] fc_rd_addr;
  wire                                     ar_rd_gnt;
  wire [                             15:0] ar_rd_data;
  wire                                     ar_rd_valid;
  wire                                     fc_wr_req;
  wire [                       ADDR_W-1:0] fc_wr_addr;
  wire [                              7:0] fc_wr_data;
  wire                                     fc_wr_illegal;
  wire                                     fc_wr_last;
  wire                                     pk_wr_gnt;
  // Job sequencer to packetizer
  wire                                     js_start;
  wire                                     js_hdr_kind;
  wire                                     js_hdr_bank;
  wire [                             15:0] js_hdr_seq;
  wire                                     js_hdr_sat;
  wire                                     js_hdr_partial;
  wire [                              7:0] js_hdr_drops;
  wire [                              7:0] js_hdr_ovr;
  wire                                     js_coll;
  wire                                     js_busy;
  // Packetizer, code FIFO, formatter input
  wire                                     pk_fifo_wr;
  wire [$clog2(NUM_CH + PL_PKT_EXTRA)-1:0] pk_fifo_off;
  wire [                              7:0] pk_fifo_data;
  wire                                     pk_commit;
  wire                                     cf_out_valid;
  wire [                              7:0] cf_out_data;
  wire                                     ff_in_ready;
  wire [                             15:0] cf_level;

  // Parameter rules the units rely on; a set outside them fails elaboration here, by naming a
  // module that does not exist.
  localparam integer PKT_LEN = NUM_CH + PL_PKT_EXTRA;
  localparam integer PARAMS_OK = ((NUM_CH >= 1) && (NUM_CH <= 64) && (CODE_DEPTH <= 32768)
      && (CODE_DEPTH >= 2 * PKT_LEN) && ((CODE_DEPTH & (CODE_DEPTH - 1)) == 0)) ? 1 : 0;

  generate
    if (PARAMS_OK == 0) begin : g_bad_parameters
      pl_parameters_out_of_range u_parameters_out_of_range ();
    end
  endgenerate

  wp_reset_sync u_reset_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .rs_rst_n(rs_rst_n)
  );

  // The three blocks take the payload's synchronized reset: their own synchronizers then release
  // two edges after the payload's units, at a fixed edge, whatever the phase of rst_n's release.
  fast_counter_bank #(
      .NUM_CH(NUM_CH),
      .ADDR_W(ADDR_W)
  ) u_counter_bank (
      .clk          (clk),
      .rst_n        (rs_rst_n),
      .ev_in        (ev_in),
      .enable       (cb_enable),
      .intv_strobe  (intv_strobe),
      .intv_len     (intv_len),
      .avg_len      (avg_len),
      .burst_base   (burst_base),
      .avg_base     (avg_base),
      .wr_req       (cb_wr_req),
      .wr_addr      (cb_wr_addr),
      .wr_data      (cb_wr_data),
      .wr_gnt       (ar_cb_gnt),
      .dump_valid   (dump_valid),
      .dump_bank    (dump_bank),
      .dump_avg     (dump_avg),
      .dump_avg_bank(dump_avg_bank),
      .dump_seq     (dump_seq),
      .dump_sat     (dump_sat),
      .dump_partial (dump_partial),
      .overrun      (overrun),
      .overrun_count(overrun_count),
      .busy         (cb_busy)
  );

  pl_mem_arb #(
      .ADDR_W(ADDR_W)
  ) u_mem_arb (
      .clk        (clk),
      .rst_n      (rs_rst_n),
      .cb_wr_req  (cb_wr_req),
      .cb_wr_addr (cb_wr_addr),
      .cb_wr_data (cb_wr_data),
      .ar_cb_gnt  (ar_cb_gnt),
      .ar_cb_post (ar_cb_post),
      .fc_rd_req  (fc_rd_req),
      .fc_rd_addr (fc_rd_addr),
      .ar_rd_gnt  (ar_rd_gnt),
      .ar_rd_data (ar_rd_data),
      .ar_rd_valid(ar_rd_valid)
  );

  pl_job_seq #(
      .NUM_CH    (NUM_CH),
      .ADDR_W    (ADDR_W),
      .CODE_DEPTH(CODE_DEPTH)
  ) u_job_seq (
      .clk            (clk),
      .rst_n          (rs_rst_n),
      .enable         (enable),
      .dump_valid     (dump_valid),
      .dump_bank      (dump_bank),
      .dump_avg       (dump_avg),
      .dump_avg_bank  (dump_avg_bank),
      .dump_seq       (dump_seq),
      .dump_sat       (dump_sat),
      .dump_partial   (dump_partial),
      .overrun        (overrun),
      .ar_cb_post     (ar_cb_post),
      .cb_wr_addr     (cb_wr_addr),
      .js_job_valid   (js_job_valid),
      .fc_job_ready   (fc_job_ready),
      .js_job_mode    (js_job_mode),
      .js_job_src     (js_job_src),
      .fc_done_valid  (fc_done_valid),
      .js_start       (js_start),
      .js_hdr_kind    (js_hdr_kind),
      .js_hdr_bank    (js_hdr_bank),
      .js_hdr_seq     (js_hdr_seq),
      .js_hdr_sat     (js_hdr_sat),
      .js_hdr_partial (js_hdr_partial),
      .js_hdr_drops   (js_hdr_drops),
      .js_hdr_ovr     (js_hdr_ovr),
      .js_coll        (js_coll),
      .pk_commit      (pk_commit),
      .cf_level       (cf_level),
      .packets_dropped(packets_dropped),
      .collisions     (collisions),
      .js_busy        (js_busy)
  );

  // Destination addresses are not used: the packetizer takes the bytes in order.
  fast_compressor #(
      .ADDR_W(ADDR_W)
  ) u_compressor (
      .clk         (clk),
      .rst_n       (rs_rst_n),
      .job_valid   (js_job_valid),
      .job_ready   (fc_job_ready),
      .job_mode    (js_job_mode),
      .job_src_addr(js_job_src),
      .job_dst_addr({ADDR_W{1'b0}}),
      .job_count   (JOB_COUNT),
      .done_valid  (fc_done_valid),
      .done_illegal(fc_done_illegal),
      .done_error  (fc_done_error),
      .busy        (fc_busy),
      .rd_req      (fc_rd_req),
      .rd_addr     (fc_rd_addr),
      .rd_gnt      (ar_rd_gnt),
      .rd_data     (ar_rd_data),
      .rd_valid    (ar_rd_valid),
      .wr_req      (fc_wr_req),
      .wr_addr     (fc_wr_addr),
      .wr_data     (fc_wr_data),
      .wr_illegal  (fc_wr_illegal),
      .wr_last     (fc_wr_last),
      .wr_gnt      (pk_wr_gnt)
  );

  pl_packetizer #(
      .NUM_CH(NUM_CH)
  ) u_packetizer (
      .clk           (clk),
      .rst_n         (rs_rst_n),
      .js_start      (js_start),
      .js_hdr_kind   (js_hdr_kind),
      .js_hdr_bank   (js_hdr_bank),
      .js_hdr_seq    (js_hdr_seq),
      .js_hdr_sat    (js_hdr_sat),
      .js_hdr_partial(js_hdr_partial),
      .js_hdr_drops  (js_hdr_drops),
      .js_hdr_ovr    (js_hdr_ovr),
      .js_coll       (js_coll),
      .fc_wr_req     (fc_wr_req),
      .fc_wr_data    (fc_wr_data),
      .fc_wr_illegal (fc_wr_illegal),
      .pk_wr_gnt     (pk_wr_gnt),
      .fc_done_valid (fc_done_valid),
      .fc_done_error (fc_done_error),
      .pk_fifo_wr    (pk_fifo_wr),
      .pk_fifo_off   (pk_fifo_off),
      .pk_fifo_data  (pk_fifo_data),
      .pk_commit     (pk_commit),
      .packets_sent  (packets_sent),
      .job_errors    (job_errors)
  );

  pl_code_fifo #(
      .NUM_CH    (NUM_CH),
      .CODE_DEPTH(CODE_DEPTH)
  ) u_code_fifo (
      .clk            (clk),
      .rst_n          (rs_rst_n),
      .pk_fifo_wr     (pk_fifo_wr),
      .pk_fifo_off    (pk_fifo_off),
      .pk_fifo_data   (pk_fifo_data),
      .pk_commit      (pk_commit),
      .cf_out_valid   (cf_out_valid),
      .cf_out_data    (cf_out_data),
      .ff_in_ready    (ff_in_ready),
      .cf_level       (cf_level),
      .fifo_high_water(fifo_high_water)
  );

  fast_frame_formatter u_formatter (
      .clk                (clk),
      .rst_n              (rs_rst_n),
      .in_valid           (cf_out_valid),
      .in_ready           (ff_in_ready),
      .in_data            (cf_out_data),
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

  // js_busy is a flop of the job sequencer: a job waits or runs until its packet's commit.
  assign busy = js_busy;

endmodule
