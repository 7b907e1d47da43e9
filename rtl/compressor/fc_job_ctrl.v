// fc_job_ctrl.v: FAST compressor job control.
// One pending descriptor slot in front of one active job: descriptor check,
// mode latch, source and destination address and word counters, the done
// pulse with its status, and busy.

module fc_job_ctrl #(
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              rst_n,
    // Job descriptor port
    input  wire              job_valid,
    output wire              job_ready,
    input  wire [       1:0] job_mode,
    input  wire [ADDR_W-1:0] job_src_addr,
    input  wire [ADDR_W-1:0] job_dst_addr,
    input  wire [  ADDR_W:0] job_count,
    // Done and status
    output wire              done_valid,
    output wire              done_illegal,
    output wire              done_error,
    output wire              busy,
    // To fetch, engine and store
    output wire              jc_rd_want,
    output wire [ADDR_W-1:0] jc_rd_addr,
    output wire [       1:0] jc_mode,
    output wire [ADDR_W-1:0] jc_wr_addr,
    output wire              jc_wr_last,
    // From fetch and store
    input  wire              fe_rd_issue,
    input  wire              st_take,
    input  wire              st_done,
    input  wire              st_done_last,
    input  wire              st_done_illegal
);

  `include "fc_defs.vh"

  localparam [ADDR_W-1:0] JC_ADDR_ONE = {{(ADDR_W - 1) {1'b0}}, 1'b1};
  localparam [ADDR_W:0] JC_COUNT_ZERO = {(ADDR_W + 1) {1'b0}};
  localparam [ADDR_W:0] JC_COUNT_ONE = {{ADDR_W{1'b0}}, 1'b1};

  // Pending descriptor slot; the payload is qualified by jc_slot_valid_q.
  reg                  jc_slot_valid_q;
  reg  [FC_MODE_W-1:0] jc_slot_mode_q;
  reg  [   ADDR_W-1:0] jc_slot_src_q;
  reg  [   ADDR_W-1:0] jc_slot_dst_q;
  reg  [     ADDR_W:0] jc_slot_count_q;

  // Active job.
  reg                  jc_active_q;
  reg                  jc_no_xfer_q;
  reg                  jc_error_q;
  reg                  jc_illegal_q;
  reg  [FC_MODE_W-1:0] jc_mode_q;
  reg  [   ADDR_W-1:0] jc_rd_addr_q;
  reg  [   ADDR_W-1:0] jc_wr_addr_q;
  reg  [     ADDR_W:0] jc_rd_left_q;
  reg  [     ADDR_W:0] jc_wr_left_q;

  // Output flops.
  reg                  jc_ready_q;
  reg                  jc_done_valid_q;
  reg                  jc_done_illegal_q;
  reg                  jc_done_error_q;
  reg                  jc_busy_q;

  wire                 jc_accept;
  wire                 jc_finish;
  wire                 jc_free;
  wire                 jc_act_slot;
  wire                 jc_act_port;
  wire                 jc_activate;
  wire                 jc_to_slot;
  wire [FC_MODE_W-1:0] jc_new_mode;
  wire [   ADDR_W-1:0] jc_new_src;
  wire [   ADDR_W-1:0] jc_new_dst;
  wire [     ADDR_W:0] jc_new_count;
  wire                 jc_new_rsvd;
  wire                 jc_new_too_long;
  wire                 jc_new_error;
  wire                 jc_new_no_xfer;
  wire [     ADDR_W:0] jc_new_len;
  wire                 jc_illegal_now;
  wire                 jc_slot_valid_d;
  wire                 jc_active_d;

  // job_ready is high only while the slot is empty, and low in reset, so an
  // accepted descriptor always has a place.
  assign jc_accept       = job_valid & jc_ready_q;

  // A job with no transfer finishes at the first edge after activation; any
  // other job at the edge of its last write grant.
  assign jc_finish       = jc_active_q & (jc_no_xfer_q | (st_done & st_done_last));
  assign jc_free         = ~jc_active_q | jc_finish;

  // A descriptor is accepted only into an empty slot, so at most one of the
  // two sources activates at an edge.
  assign jc_act_slot     = jc_free & jc_slot_valid_q;
  assign jc_act_port     = jc_free & jc_accept;
  assign jc_activate     = jc_act_slot | jc_act_port;
  assign jc_to_slot      = jc_accept & ~jc_act_port;

  assign jc_new_mode     = jc_act_slot ? jc_slot_mode_q : job_mode;
  assign jc_new_src      = jc_act_slot ? jc_slot_src_q : job_src_addr;
  assign jc_new_dst      = jc_act_slot ? jc_slot_dst_q : job_dst_addr;
  assign jc_new_count    = jc_act_slot ? jc_slot_count_q : job_count;

  // Descriptor check: reserved mode, or a count above 2^ADDR_W.
  assign jc_new_rsvd     = jc_new_mode == FC_MODE_RSVD;
  assign jc_new_too_long = jc_new_count[ADDR_W] & (|jc_new_count[ADDR_W-1:0]);
  assign jc_new_error    = jc_new_rsvd | jc_new_too_long;
  assign jc_new_no_xfer  = jc_new_error | (jc_new_count == JC_COUNT_ZERO);
  assign jc_new_len      = jc_new_error ? JC_COUNT_ZERO : jc_new_count;

  // The last write's flag counts for the done issued at its own grant edge.
  assign jc_illegal_now  = jc_illegal_q | (st_done & st_done_illegal);

  assign jc_slot_valid_d = jc_to_slot | (jc_slot_valid_q & ~jc_act_slot);
  assign jc_active_d     = jc_activate | (jc_active_q & ~jc_finish);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jc_slot_valid_q   <= 1'b0;
      jc_ready_q        <= 1'b0;
      jc_busy_q         <= 1'b0;
      jc_done_valid_q   <= 1'b0;
      jc_done_illegal_q <= 1'b0;
      jc_done_error_q   <= 1'b0;
    end else begin
      jc_slot_valid_q   <= jc_slot_valid_d;
      jc_ready_q        <= ~jc_slot_valid_d;
      jc_busy_q         <= jc_active_d | jc_slot_valid_d;
      jc_done_valid_q   <= jc_finish;
      jc_done_illegal_q <= jc_finish & jc_illegal_now;
      jc_done_error_q   <= jc_finish & jc_error_q;
    end
  end

  always @(posedge clk) begin
    if (jc_to_slot) begin
      jc_slot_mode_q  <= job_mode;
      jc_slot_src_q   <= job_src_addr;
      jc_slot_dst_q   <= job_dst_addr;
      jc_slot_count_q <= job_count;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jc_active_q  <= 1'b0;
      jc_no_xfer_q <= 1'b0;
      jc_error_q   <= 1'b0;
      jc_illegal_q <= 1'b0;
      jc_mode_q    <= FC_MODE_14TO8;
    end else begin
      jc_active_q <= jc_active_d;
      if (jc_activate) begin
        jc_no_xfer_q <= jc_new_no_xfer;
        jc_error_q   <= jc_new_error;
        jc_illegal_q <= 1'b0;
        // A rejected job latches its mode too, even the reserved code: it
        // fetches no word, so the engine never loads one in that mode.
        jc_mode_q    <= jc_new_mode;
      end else begin
        jc_illegal_q <= jc_illegal_now;
      end
    end
  end

  // Address and word counters; addresses wrap modulo 2^ADDR_W.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jc_rd_addr_q <= {ADDR_W{1'b0}};
      jc_rd_left_q <= JC_COUNT_ZERO;
    end else if (jc_activate) begin
      jc_rd_addr_q <= jc_new_src;
      jc_rd_left_q <= jc_new_len;
    end else if (fe_rd_issue) begin
      jc_rd_addr_q <= jc_rd_addr_q + JC_ADDR_ONE;
      jc_rd_left_q <= jc_rd_left_q - JC_COUNT_ONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jc_wr_addr_q <= {ADDR_W{1'b0}};
      jc_wr_left_q <= JC_COUNT_ZERO;
    end else if (jc_activate) begin
      jc_wr_addr_q <= jc_new_dst;
      jc_wr_left_q <= jc_new_len;
    end else if (st_take) begin
      jc_wr_addr_q <= jc_wr_addr_q + JC_ADDR_ONE;
      jc_wr_left_q <= jc_wr_left_q - JC_COUNT_ONE;
    end
  end

  assign job_ready    = jc_ready_q;
  assign done_valid   = jc_done_valid_q;
  assign done_illegal = jc_done_illegal_q;
  assign done_error   = jc_done_error_q;
  assign busy         = jc_busy_q;
  assign jc_rd_want   = jc_active_q & (jc_rd_left_q != JC_COUNT_ZERO);
  assign jc_rd_addr   = jc_rd_addr_q;
  assign jc_mode      = jc_mode_q;
  assign jc_wr_addr   = jc_wr_addr_q;
  assign jc_wr_last   = (jc_wr_left_q == JC_COUNT_ONE);

endmodule
