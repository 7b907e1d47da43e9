// cb_dump.v: FAST counter bank dump sequencer and write-port master.
// After each boundary whose snapshot is taken: NUM_CH burst words, then on the
// N-th interval of a period NUM_CH averaged words, one per clock. The
// accumulator read-modify-write runs in the same pipeline: issue, s1 (read data,
// saturating add), then a skid buffer whose flops drive the write port.

module cb_dump #(
    parameter integer NUM_CH = 16,
    parameter integer ADDR_W = 10
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // Interval timing
    input  wire                 iv_bnd,
    input  wire [         15:0] iv_seq,
    input  wire                 iv_first,
    input  wire                 iv_last,
    // Configuration, sampled at the boundary that starts a dump
    input  wire [   ADDR_W-1:0] burst_base,
    input  wire [   ADDR_W-1:0] avg_base,
    // Snapshot bank
    input  wire [NUM_CH*14-1:0] cn_snap,
    output wire                 dm_take,
    // Write port
    output wire                 wr_req,
    output wire [   ADDR_W-1:0] wr_addr,
    output wire [         15:0] wr_data,
    input  wire                 wr_gnt,
    // Status
    output wire                 dump_valid,
    output wire                 dump_bank,
    output wire                 dump_avg,
    output wire                 dump_avg_bank,
    output wire [         15:0] dump_seq,
    output wire                 dump_sat,
    output wire                 dump_partial,
    output wire                 overrun,
    output wire [         15:0] overrun_count,
    output wire                 busy
);

  `include "cb_defs.vh"

  localparam integer CH_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  // NUM_CH is at most 64, so its low 8 bits hold it and NUM_CH - 1.
  localparam [31:0] DM_NUM_CH_32 = NUM_CH;
  localparam [31:0] DM_CH_LAST_32 = NUM_CH - 1;
  localparam [7:0] DM_NUM_CH_8 = DM_NUM_CH_32[7:0];
  localparam [CH_W-1:0] DM_CH_LAST = DM_CH_LAST_32[CH_W-1:0];
  // Bank stride, reduced to the address width: addresses wrap modulo 2^ADDR_W.
  localparam [ADDR_W+7:0] DM_STRIDE_FULL = {{ADDR_W{1'b0}}, DM_NUM_CH_8};
  localparam [ADDR_W-1:0] DM_STRIDE = DM_STRIDE_FULL[ADDR_W-1:0];
  // Write register payload: last-word flag, address, data.
  localparam integer DM_OUT_W = 1 + ADDR_W + CB_WORD_W;

  // Dump in progress and its attributes, set at the boundary that starts it.
  reg                  dm_busy_q;
  reg                  dm_with_avg_q;
  reg                  dm_load_q;
  reg                  dm_partial_q;
  reg                  dm_sat_q;
  reg  [ CB_SEQ_W-1:0] dm_seq_q;
  reg  [   ADDR_W-1:0] dm_burst_start_q;
  reg  [   ADDR_W-1:0] dm_avg_start_q;
  // Ping-pong bank bits: the bank the next dump writes.
  reg                  dm_bank_q;
  reg                  dm_avg_bank_q;
  // Averaging period: an interval of it was accumulated, an interval was lost.
  reg                  dm_loaded_q;
  reg                  dm_lost_q;
  // Issue stage.
  reg                  dm_issue_q;
  reg  [     CH_W-1:0] dm_ch_q;
  reg                  dm_avg_phase_q;
  // Stage s1.
  reg                  dm_valid_s1_q;
  reg  [     CH_W-1:0] dm_ch_s1_q;
  reg                  dm_avg_s1_q;
  reg                  dm_last_s1_q;
  // Status outputs.
  reg                  dm_dump_valid_q;
  reg                  dm_dump_bank_q;
  reg                  dm_dump_avg_q;
  reg                  dm_dump_avg_bank_q;
  reg  [ CB_SEQ_W-1:0] dm_dump_seq_q;
  reg                  dm_dump_sat_q;
  reg                  dm_dump_partial_q;
  reg                  dm_overrun_q;
  reg  [ CB_OVR_W-1:0] dm_overrun_count_q;

  wire                 dm_overrun;
  wire                 dm_period_loaded;
  wire                 dm_period_lost;
  wire                 dm_in_ready;
  wire                 dm_adv_s1;
  wire                 dm_free_s1;
  wire                 dm_issue_adv;
  wire                 dm_issue_last;
  wire                 dm_rmw;
  wire                 dm_acc_rd_en;
  wire                 dm_acc_wr_en;
  wire [CB_WORD_W-1:0] dm_acc_s1;
  reg  [ CB_CNT_W-1:0] dm_snap_s1;
  wire [  CB_WORD_W:0] dm_add_s1;
  wire [CB_WORD_W-1:0] dm_sum_s1;
  wire [CB_WORD_W-1:0] dm_data_s1;
  wire                 dm_ceiling_s1;
  wire [   ADDR_W-1:0] dm_ch_addr_s1;
  wire [   ADDR_W-1:0] dm_addr_s1;
  wire                 dm_out_valid;
  wire [ DM_OUT_W-1:0] dm_out_data;
  wire                 dm_out_last;
  wire                 dm_post;
  wire                 dm_post_last;
  wire                 dm_bank_next_c;
  wire                 dm_avg_bank_next_c;

  // A boundary takes its snapshot when no dump is writing after its edge: none
  // is busy, or the edge posts the dump's last word (every word has left s1, so
  // the snapshot bank is free). Otherwise the interval is lost: overrun.
  assign dm_take          = iv_bnd & (~dm_busy_q | dm_post_last);
  assign dm_overrun       = iv_bnd & dm_busy_q & ~dm_post_last;
  // The first interval of a period starts from a clean period state.
  assign dm_period_loaded = dm_loaded_q & ~iv_first;
  assign dm_period_lost   = dm_lost_q & ~iv_first;

  // Pipeline handshakes. The skid buffer's ready is a flop, so wr_gnt reaches
  // no pipeline control.
  assign dm_adv_s1        = dm_valid_s1_q & dm_in_ready;
  assign dm_free_s1       = ~dm_valid_s1_q | dm_in_ready;
  assign dm_issue_adv     = dm_issue_q & dm_free_s1;
  assign dm_issue_last    = (dm_ch_q == DM_CH_LAST) & (dm_avg_phase_q | ~dm_with_avg_q);

  // Burst words of an interval that is not the N-th update the accumulators;
  // the N-th interval's sums are formed in the averaged phase and go straight
  // out, never written back (the next period loads), so no word is read and
  // written at one edge and no forwarding is needed.
  assign dm_rmw           = ~dm_with_avg_q;
  assign dm_acc_rd_en     = dm_issue_adv & (dm_avg_phase_q | dm_rmw);
  assign dm_acc_wr_en     = dm_adv_s1 & ~dm_avg_s1_q & dm_rmw;

  wp_ram_1r1w #(
      .ADDR_W(CH_W),
      .DATA_W(CB_WORD_W),
      .DEPTH (NUM_CH)
  ) u_acc_ram (
      .clk    (clk),
      .wr_en  (dm_acc_wr_en),
      .wr_addr(dm_ch_s1_q),
      .wr_data(dm_sum_s1),
      .rd_en  (dm_acc_rd_en),
      .rd_addr(dm_ch_q),
      .rd_data(dm_acc_s1)
  );

  // Snapshot word of the s1 channel; the bank holds still for the whole dump.
  integer snap_idx;
  always @(*) begin
    dm_snap_s1 = {CB_CNT_W{1'b0}};
    for (snap_idx = 0; snap_idx < NUM_CH; snap_idx = snap_idx + 1) begin
      if (dm_ch_s1_q == snap_idx[CH_W-1:0]) begin
        dm_snap_s1 = cn_snap[snap_idx*CB_CNT_W+:CB_CNT_W];
      end
    end
  end

  assign dm_add_s1 = {1'b0, dm_acc_s1} + {{(CB_WORD_W + 1 - CB_CNT_W) {1'b0}}, dm_snap_s1};
  assign dm_sum_s1 = dm_load_q ? {{(CB_WORD_W - CB_CNT_W) {1'b0}}, dm_snap_s1} :
      (dm_add_s1[CB_WORD_W] ? CB_ACC_MAX : dm_add_s1[CB_WORD_W-1:0]);
  assign dm_data_s1 = dm_avg_s1_q ? dm_sum_s1 : {{(CB_WORD_W - CB_CNT_W) {1'b0}}, dm_snap_s1};
  assign dm_ceiling_s1 = dm_avg_s1_q ? (dm_sum_s1 == CB_ACC_MAX) : (dm_snap_s1 == CB_CNT_MAX);

  generate
    if (CH_W >= ADDR_W) begin : g_ch_addr_trunc
      assign dm_ch_addr_s1 = dm_ch_s1_q[ADDR_W-1:0];
    end else begin : g_ch_addr_ext
      assign dm_ch_addr_s1 = {{(ADDR_W - CH_W) {1'b0}}, dm_ch_s1_q};
    end
  endgenerate
  assign dm_addr_s1 = (dm_avg_s1_q ? dm_avg_start_q : dm_burst_start_q) + dm_ch_addr_s1;

  // Write register: request, address and data rise together and hold until the
  // grant edge (the compressor's write-port rule).
  wp_stream_slice #(
      .WIDTH(DM_OUT_W)
  ) u_wr_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dm_valid_s1_q),
      .in_ready (dm_in_ready),
      .in_data  ({dm_last_s1_q, dm_addr_s1, dm_data_s1}),
      .out_valid(dm_out_valid),
      .out_ready(wr_gnt),
      .out_data (dm_out_data)
  );

  assign dm_out_last  = dm_out_data[DM_OUT_W-1];
  assign dm_post      = dm_out_valid & wr_gnt;
  assign dm_post_last = dm_post & dm_out_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_busy_q      <= 1'b0;
      dm_with_avg_q  <= 1'b0;
      dm_load_q      <= 1'b0;
      dm_partial_q   <= 1'b0;
      dm_sat_q       <= 1'b0;
      dm_bank_q      <= 1'b0;
      dm_avg_bank_q  <= 1'b0;
      dm_loaded_q    <= 1'b0;
      dm_lost_q      <= 1'b0;
      dm_issue_q     <= 1'b0;
      dm_ch_q        <= {CH_W{1'b0}};
      dm_avg_phase_q <= 1'b0;
    end else begin
      if (dm_take) begin
        dm_busy_q      <= 1'b1;
        dm_with_avg_q  <= iv_last;
        dm_load_q      <= ~dm_period_loaded;
        dm_partial_q   <= dm_period_lost;
        dm_sat_q       <= 1'b0;
        dm_issue_q     <= 1'b1;
        dm_ch_q        <= {CH_W{1'b0}};
        dm_avg_phase_q <= 1'b0;
        dm_loaded_q    <= 1'b1;
        dm_lost_q      <= dm_period_lost;
      end else begin
        // A dump ends here with no new one taken.
        if (dm_post_last) begin
          dm_busy_q <= 1'b0;
        end
        if (dm_overrun) begin
          dm_loaded_q <= dm_period_loaded;
          dm_lost_q   <= 1'b1;
        end
        if (dm_issue_adv) begin
          if (dm_issue_last) begin
            dm_issue_q <= 1'b0;
          end else if (dm_ch_q == DM_CH_LAST) begin
            dm_ch_q        <= {CH_W{1'b0}};
            dm_avg_phase_q <= 1'b1;
          end else begin
            dm_ch_q <= dm_ch_q + 1'b1;
          end
        end
        if (dm_adv_s1 && dm_ceiling_s1) begin
          dm_sat_q <= 1'b1;
        end
      end
      // The bank bits move once the dump is fully written, also where the next
      // dump is taken at that edge.
      dm_bank_q     <= dm_bank_next_c;
      dm_avg_bank_q <= dm_avg_bank_next_c;
    end
  end

  // Bank bits after this edge: a dump taken at its predecessor's last post
  // writes the other bank.
  assign dm_bank_next_c     = dm_bank_q ^ dm_post_last;
  assign dm_avg_bank_next_c = dm_avg_bank_q ^ (dm_post_last & dm_with_avg_q);

  // Start addresses and the sequence number are read only during the dump that
  // loaded them. Both bank offsets are added ahead and the late bank bit only
  // selects, so the grant reaches these flops through a multiplexer.
  always @(posedge clk) begin
    if (dm_take) begin
      dm_seq_q         <= iv_seq;
      dm_burst_start_q <= dm_bank_next_c ? (burst_base + DM_STRIDE) : burst_base;
      dm_avg_start_q   <= dm_avg_bank_next_c ? (avg_base + DM_STRIDE) : avg_base;
    end
  end

  // Stage s1: the word issued here has its accumulator read data next clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_valid_s1_q <= 1'b0;
      dm_avg_s1_q   <= 1'b0;
      dm_last_s1_q  <= 1'b0;
    end else if (dm_issue_adv) begin
      dm_valid_s1_q <= 1'b1;
      dm_avg_s1_q   <= dm_avg_phase_q;
      dm_last_s1_q  <= dm_issue_last;
    end else if (dm_adv_s1) begin
      dm_valid_s1_q <= 1'b0;
    end
  end

  // The s1 channel addresses the RAM write and the snapshot multiplexer, both
  // used only with dm_valid_s1_q.
  always @(posedge clk) begin
    if (dm_issue_adv) begin
      dm_ch_s1_q <= dm_ch_q;
    end
  end

  // Status: one pulse after the dump's last post, fields 0 outside it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_dump_valid_q    <= 1'b0;
      dm_dump_bank_q     <= 1'b0;
      dm_dump_avg_q      <= 1'b0;
      dm_dump_avg_bank_q <= 1'b0;
      dm_dump_seq_q      <= {CB_SEQ_W{1'b0}};
      dm_dump_sat_q      <= 1'b0;
      dm_dump_partial_q  <= 1'b0;
    end else if (dm_post_last) begin
      dm_dump_valid_q    <= 1'b1;
      dm_dump_bank_q     <= dm_bank_q;
      dm_dump_avg_q      <= dm_with_avg_q;
      dm_dump_avg_bank_q <= dm_with_avg_q & dm_avg_bank_q;
      dm_dump_seq_q      <= dm_seq_q;
      dm_dump_sat_q      <= dm_sat_q;
      dm_dump_partial_q  <= dm_with_avg_q & dm_partial_q;
    end else begin
      dm_dump_valid_q    <= 1'b0;
      dm_dump_bank_q     <= 1'b0;
      dm_dump_avg_q      <= 1'b0;
      dm_dump_avg_bank_q <= 1'b0;
      dm_dump_seq_q      <= {CB_SEQ_W{1'b0}};
      dm_dump_sat_q      <= 1'b0;
      dm_dump_partial_q  <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_overrun_q       <= 1'b0;
      dm_overrun_count_q <= {CB_OVR_W{1'b0}};
    end else begin
      dm_overrun_q <= dm_overrun;
      if (dm_overrun && (dm_overrun_count_q != CB_OVR_MAX)) begin
        dm_overrun_count_q <= dm_overrun_count_q + 1'b1;
      end
    end
  end

  assign wr_req        = dm_out_valid;
  assign wr_addr       = dm_out_data[CB_WORD_W+:ADDR_W];
  assign wr_data       = dm_out_data[CB_WORD_W-1:0];
  assign dump_valid    = dm_dump_valid_q;
  assign dump_bank     = dm_dump_bank_q;
  assign dump_avg      = dm_dump_avg_q;
  assign dump_avg_bank = dm_dump_avg_bank_q;
  assign dump_seq      = dm_dump_seq_q;
  assign dump_sat      = dm_dump_sat_q;
  assign dump_partial  = dm_dump_partial_q;
  assign overrun       = dm_overrun_q;
  assign overrun_count = dm_overrun_count_q;
  assign busy          = dm_busy_q;

endmodule
