// pl_job_seq.v: compressor jobs from the counter bank's dumps: the job queue, the start or
// whole-packet drop of each job against the code FIFO's room, the banks the counter bank
// writes next and the collisions with jobs not done, the drop and overrun counts of the next
// header, and enable.

module pl_job_seq #(
    parameter integer NUM_CH     = 16,
    parameter integer ADDR_W     = 10,
    parameter integer CODE_DEPTH = 512
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              enable,
    // Counter bank dump status and its posted writes
    input  wire              dump_valid,
    input  wire              dump_bank,
    input  wire              dump_avg,
    input  wire              dump_avg_bank,
    input  wire [      15:0] dump_seq,
    input  wire              dump_sat,
    input  wire              dump_partial,
    input  wire              overrun,
    input  wire              ar_cb_post,
    input  wire [ADDR_W-1:0] cb_wr_addr,
    // Compressor job and done
    output wire              js_job_valid,
    input  wire              fc_job_ready,
    output wire [       1:0] js_job_mode,
    output wire [ADDR_W-1:0] js_job_src,
    input  wire              fc_done_valid,
    // Packetizer and code FIFO
    output wire              js_start,
    output wire              js_hdr_kind,
    output wire              js_hdr_bank,
    output wire [      15:0] js_hdr_seq,
    output wire              js_hdr_sat,
    output wire              js_hdr_partial,
    output wire [       7:0] js_hdr_drops,
    output wire [       7:0] js_hdr_ovr,
    output wire              js_coll,
    input  wire              pk_commit,
    input  wire [      15:0] cf_level,
    // Status
    output wire [      15:0] packets_dropped,
    output wire [      15:0] collisions,
    output wire              js_busy
);

  `include "pl_defs.vh"

  localparam integer PKT_LEN = NUM_CH + PL_PKT_EXTRA;
  localparam integer WC_W = $clog2(2 * NUM_CH + 1);
  localparam [31:0] WC_AVG_32 = NUM_CH;
  localparam [31:0] WC_MAX_32 = 2 * NUM_CH;
  localparam [31:0] LEVEL_MAX_32 = CODE_DEPTH - PKT_LEN;
  localparam [WC_W-1:0] WC_AVG = WC_AVG_32[WC_W-1:0];
  localparam [WC_W-1:0] WC_MAX = WC_MAX_32[WC_W-1:0];
  localparam [15:0] LEVEL_MAX = LEVEL_MAX_32[15:0];

  // Bank tracking: writes of the current dump, next banks, source addresses.
  reg     [              WC_W-1:0] js_wcnt_q;
  reg                              js_nb_q;
  reg                              js_na_q;
  reg     [            ADDR_W-1:0] js_bsrc_q;
  reg     [            ADDR_W-1:0] js_asrc_q;
  wire                             js_ev_b_c;
  wire                             js_ev_a_c;

  // Queue: head index, count, one bit or field per entry.
  reg     [          PL_JQ_AW-1:0] js_q_hd_q;
  reg     [            PL_JQ_AW:0] js_q_cnt_q;
  reg     [       PL_JQ_DEPTH-1:0] js_q_kind_q;
  reg     [       PL_JQ_DEPTH-1:0] js_q_bank_q;
  reg     [       PL_JQ_DEPTH-1:0] js_q_sat_q;
  reg     [       PL_JQ_DEPTH-1:0] js_q_part_q;
  reg     [       PL_JQ_DEPTH-1:0] js_q_coll_q;
  reg     [    PL_JQ_DEPTH*16-1:0] js_q_seq_q;
  reg     [PL_JQ_DEPTH*ADDR_W-1:0] js_q_src_q;

  // The running job, from its start to its packet's commit, and its header fields.
  reg                              js_run_q;
  reg                              js_rd_q;
  reg                              js_act_kind_q;
  reg                              js_act_bank_q;
  reg                              js_coll_q;
  reg                              js_job_valid_q;
  reg     [                   1:0] js_job_mode_q;
  reg     [            ADDR_W-1:0] js_job_src_q;
  reg                              js_start_q;
  reg                              js_hdr_kind_q;
  reg                              js_hdr_bank_q;
  reg     [                  15:0] js_hdr_seq_q;
  reg                              js_hdr_sat_q;
  reg                              js_hdr_partial_q;
  reg     [                   7:0] js_hdr_drops_q;
  reg     [                   7:0] js_hdr_ovr_q;

  // Drop and overrun counts for the next header, and the status counters.
  reg     [                   7:0] js_since_drops_q;
  reg     [                   7:0] js_since_ovr_q;
  reg     [                  15:0] js_dropped_q;
  reg     [                  15:0] js_coll_cnt_q;
  reg                              js_busy_q;

  // Decisions of this edge.
  reg     [       PL_JQ_DEPTH-1:0] js_q_valid_c;
  reg     [       PL_JQ_DEPTH-1:0] js_q_hit_c;
  wire                             js_act_hit_c;
  wire                             js_any_hit_c;
  wire                             js_have_c;
  wire                             js_room_c;
  wire                             js_start_c;
  wire                             js_drop_head_c;
  wire                             js_push_b_c;
  wire                             js_push_a_c;
  wire    [                   1:0] js_push_drops_c;
  wire    [                   1:0] js_drops_c;
  wire    [          PL_JQ_AW-1:0] js_tail_b_c;
  wire    [          PL_JQ_AW-1:0] js_tail_a_c;
  wire    [            PL_JQ_AW:0] js_q_cnt_d;
  wire                             js_run_d;
  wire    [                   8:0] js_since_drops_sum_c;
  wire    [                   8:0] js_since_ovr_sum_c;
  wire    [                  16:0] js_dropped_sum_c;
  wire    [                  16:0] js_coll_cnt_sum_c;
  integer                          i;
  integer                          k;

  // Write 0 of a dump starts its burst bank, write NUM_CH its averaged bank.
  assign js_ev_b_c = ar_cb_post & (js_wcnt_q == {WC_W{1'b0}});
  assign js_ev_a_c = ar_cb_post & (js_wcnt_q == WC_AVG);

  always @* begin
    for (i = 0; i < PL_JQ_DEPTH; i = i + 1) begin
      js_q_valid_c[i] = ((i[PL_JQ_AW-1:0] - js_q_hd_q) < js_q_cnt_q[PL_JQ_AW-1:0])
          | (js_q_cnt_q == PL_JQ_FULL);
      js_q_hit_c[i] = js_q_valid_c[i] & ((js_ev_b_c & (js_q_kind_q[i] == PL_KIND_BURST)
          & (js_q_bank_q[i] == js_nb_q)) | (js_ev_a_c & (js_q_kind_q[i] == PL_KIND_AVG)
          & (js_q_bank_q[i] == js_na_q)));
    end
  end

  // The running job collides only before its done edge: its last read is answered then.
  assign js_act_hit_c = js_rd_q & ~fc_done_valid & ((js_ev_b_c & (js_act_kind_q == PL_KIND_BURST)
      & (js_act_bank_q == js_nb_q)) | (js_ev_a_c & (js_act_kind_q == PL_KIND_AVG)
      & (js_act_bank_q == js_na_q)));
  assign js_any_hit_c = (|js_q_hit_c) | js_act_hit_c;

  // Start or drop of the head job; a job never waits for room.
  assign js_have_c = js_q_cnt_q != {(PL_JQ_AW + 1) {1'b0}};
  assign js_room_c = cf_level <= LEVEL_MAX;
  assign js_start_c = js_have_c & enable & ~js_run_q & js_room_c;
  assign js_drop_head_c = js_have_c & (~enable | (~js_run_q & ~js_room_c));

  // Jobs of a dump, burst first; room counted before this edge's start or drop.
  assign js_push_b_c = dump_valid & enable & (js_q_cnt_q != PL_JQ_FULL);
  assign js_push_a_c = dump_valid & enable & dump_avg & (js_q_cnt_q < PL_JQ_FULL - 1'b1);
  assign js_push_drops_c = {1'b0, dump_valid & enable & ~js_push_b_c}
      + {1'b0, dump_valid & enable & dump_avg & ~js_push_a_c};
  assign js_drops_c = js_push_drops_c + {1'b0, js_drop_head_c};
  assign js_tail_b_c = js_q_hd_q + js_q_cnt_q[PL_JQ_AW-1:0];
  assign js_tail_a_c = js_tail_b_c + 1'b1;
  assign js_q_cnt_d = js_q_cnt_q - {{PL_JQ_AW{1'b0}}, js_start_c | js_drop_head_c}
      + {{PL_JQ_AW{1'b0}}, js_push_b_c} + {{PL_JQ_AW{1'b0}}, js_push_a_c};
  assign js_run_d = js_start_c | (js_run_q & ~pk_commit);

  // Counts since the previous packet's start; an event at the start edge is the next's.
  assign js_since_drops_sum_c = {1'b0, js_start_c ? 8'd0 : js_since_drops_q} + {7'd0, js_drops_c};
  assign js_since_ovr_sum_c = {1'b0, js_start_c ? 8'd0 : js_since_ovr_q} + {8'd0, overrun};
  assign js_dropped_sum_c = {1'b0, js_dropped_q} + {15'd0, js_drops_c};
  assign js_coll_cnt_sum_c = {1'b0, js_coll_cnt_q} + {16'd0, js_any_hit_c};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      js_wcnt_q        <= {WC_W{1'b0}};
      js_nb_q          <= 1'b0;
      js_na_q          <= 1'b0;
      js_q_hd_q        <= {PL_JQ_AW{1'b0}};
      js_q_cnt_q       <= {(PL_JQ_AW + 1) {1'b0}};
      js_run_q         <= 1'b0;
      js_rd_q          <= 1'b0;
      js_coll_q        <= 1'b0;
      js_job_valid_q   <= 1'b0;
      js_start_q       <= 1'b0;
      js_since_drops_q <= 8'd0;
      js_since_ovr_q   <= 8'd0;
      js_dropped_q     <= 16'd0;
      js_coll_cnt_q    <= 16'd0;
      js_busy_q        <= 1'b0;
    end else begin
      // The banks the counter bank writes next and the writes of its current dump.
      if (dump_valid) begin
        js_wcnt_q <= {WC_W{1'b0}};
        js_nb_q   <= ~dump_bank;
        if (dump_avg) begin
          js_na_q <= ~dump_avg_bank;
        end
      end else if (ar_cb_post && (js_wcnt_q != WC_MAX)) begin
        js_wcnt_q <= js_wcnt_q + 1'b1;
      end
      if (js_start_c || js_drop_head_c) begin
        js_q_hd_q <= js_q_hd_q + 1'b1;
      end
      js_q_cnt_q <= js_q_cnt_d;
      js_run_q   <= js_run_d;
      if (js_start_c) begin
        js_rd_q   <= 1'b1;
        js_coll_q <= js_q_coll_q[js_q_hd_q] | js_q_hit_c[js_q_hd_q];
      end else begin
        if (fc_done_valid) begin
          js_rd_q <= 1'b0;
        end
        if (js_act_hit_c) begin
          js_coll_q <= 1'b1;
        end
      end
      if (js_start_c) begin
        js_job_valid_q <= 1'b1;
      end else if (fc_job_ready) begin
        js_job_valid_q <= 1'b0;
      end
      js_start_q       <= js_start_c;
      js_since_drops_q <= js_since_drops_sum_c[8] ? PL_HDR_CNT_MAX : js_since_drops_sum_c[7:0];
      js_since_ovr_q   <= js_since_ovr_sum_c[8] ? PL_HDR_CNT_MAX : js_since_ovr_sum_c[7:0];
      js_dropped_q     <= js_dropped_sum_c[16] ? PL_STAT_MAX : js_dropped_sum_c[15:0];
      js_coll_cnt_q    <= js_coll_cnt_sum_c[16] ? PL_STAT_MAX : js_coll_cnt_sum_c[15:0];
      js_busy_q        <= (js_q_cnt_d != {(PL_JQ_AW + 1) {1'b0}}) | js_run_d;
    end
  end

  // Data flops: the queue's fields and the running job's descriptor and header.
  always @(posedge clk) begin
    for (k = 0; k < PL_JQ_DEPTH; k = k + 1) begin
      if (js_push_b_c && (js_tail_b_c == k[PL_JQ_AW-1:0])) begin
        js_q_kind_q[k]               <= PL_KIND_BURST;
        js_q_bank_q[k]               <= dump_bank;
        js_q_sat_q[k]                <= dump_sat;
        js_q_part_q[k]               <= 1'b0;
        js_q_coll_q[k]               <= 1'b0;
        js_q_seq_q[k*16+:16]         <= dump_seq;
        js_q_src_q[k*ADDR_W+:ADDR_W] <= js_bsrc_q;
      end else if (js_push_a_c && (js_tail_a_c == k[PL_JQ_AW-1:0])) begin
        js_q_kind_q[k]               <= PL_KIND_AVG;
        js_q_bank_q[k]               <= dump_avg_bank;
        js_q_sat_q[k]                <= dump_sat;
        js_q_part_q[k]               <= dump_partial;
        js_q_coll_q[k]               <= 1'b0;
        js_q_seq_q[k*16+:16]         <= dump_seq;
        js_q_src_q[k*ADDR_W+:ADDR_W] <= js_asrc_q;
      end else if (js_q_hit_c[k]) begin
        js_q_coll_q[k] <= 1'b1;
      end
    end
    if (js_ev_b_c) begin
      js_bsrc_q <= cb_wr_addr;
    end
    if (js_ev_a_c) begin
      js_asrc_q <= cb_wr_addr;
    end
    if (js_start_c) begin
      js_act_kind_q    <= js_q_kind_q[js_q_hd_q];
      js_act_bank_q    <= js_q_bank_q[js_q_hd_q];
      js_job_mode_q    <= (js_q_kind_q[js_q_hd_q] == PL_KIND_AVG) ? PL_MODE_AVG : PL_MODE_BURST;
      js_job_src_q     <= js_q_src_q[js_q_hd_q*ADDR_W+:ADDR_W];
      js_hdr_kind_q    <= js_q_kind_q[js_q_hd_q];
      js_hdr_bank_q    <= js_q_bank_q[js_q_hd_q];
      js_hdr_seq_q     <= js_q_seq_q[js_q_hd_q*16+:16];
      js_hdr_sat_q     <= js_q_sat_q[js_q_hd_q];
      js_hdr_partial_q <= js_q_part_q[js_q_hd_q];
      js_hdr_drops_q   <= js_since_drops_q;
      js_hdr_ovr_q     <= js_since_ovr_q;
    end
  end

  assign js_job_valid    = js_job_valid_q;
  assign js_job_mode     = js_job_mode_q;
  assign js_job_src      = js_job_src_q;
  assign js_start        = js_start_q;
  assign js_hdr_kind     = js_hdr_kind_q;
  assign js_hdr_bank     = js_hdr_bank_q;
  assign js_hdr_seq      = js_hdr_seq_q;
  assign js_hdr_sat      = js_hdr_sat_q;
  assign js_hdr_partial  = js_hdr_partial_q;
  assign js_hdr_drops    = js_hdr_drops_q;
  assign js_hdr_ovr      = js_hdr_ovr_q;
  assign js_coll         = js_coll_q;
  assign packets_dropped = js_dropped_q;
  assign collisions      = js_coll_cnt_q;
  assign js_busy         = js_busy_q;

endmodule
