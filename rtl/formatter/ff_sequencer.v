// ff_sequencer.v: frame formatter slot sequencer.
// Decides each slot one word ahead (sync, ID, data or fill), commits and clamps
// the frame settings once per frame, owns the input handshake and the status.

module ff_sequencer (
    input  wire        clk,
    input  wire        rst_n,
    // Input byte stream
    input  wire        in_valid,
    output wire        in_ready,
    input  wire [ 7:0] in_data,
    // Configuration, sampled at each commit
    input  wire        cfg_enable,
    input  wire [31:0] cfg_sync_pattern,
    input  wire [ 2:0] cfg_sync_len,
    input  wire [10:0] cfg_frame_len,
    input  wire [ 8:0] cfg_subframe_len,
    input  wire        cfg_sync_complement,
    input  wire [ 7:0] cfg_fill,
    input  wire [ 2:0] cfg_line_code,
    input  wire [15:0] cfg_bit_period,
    // Next word and the committed frame's cell settings, to the serializer
    output wire        sq_word_load,
    output wire [ 7:0] sq_word,
    output wire        sq_word_first,
    output wire [15:0] sq_period_m,
    output wire [ 2:0] sq_line_code,
    // From the serializer
    input  wire        sr_take,
    input  wire        sr_run,
    input  wire        sr_begin,
    input  wire        sr_end,
    // Status
    output wire        frame_start,
    output wire [ 7:0] frame_id,
    output wire        frame_clamped,
    output wire [ 9:0] fill_count,
    output wire [15:0] frames_sent
);

  `include "ff_defs.vh"

  // Sequence state
  reg                       sq_run_q;
  reg  [    FF_INDEX_W-1:0] sq_idx_q;
  reg                       sq_pend_q;
  reg  [     FF_KIND_W-1:0] sq_kind_q;
  reg                       sq_first_q;
  reg                       sq_last_q;
  reg                       sq_ready_q;
  reg  [     FF_WORD_W-1:0] sq_id_q;
  reg  [ FF_FILL_CNT_W-1:0] sq_fill_run_q;
  reg  [ FF_FILL_CNT_W-1:0] sq_fill_done_q;

  // Committed settings of the frame being decided; read only after a commit.
  reg  [ FF_SYNC_LEN_W-1:0] sq_sync_len_q;
  reg  [    FF_INDEX_W-1:0] sq_last_idx_q;
  reg  [     FF_SYNC_W-1:0] sq_sync_q;
  reg  [     FF_WORD_W-1:0] sq_fill_q;
  reg  [     FF_CODE_W-1:0] sq_code_q;
  reg  [   FF_PERIOD_W-1:0] sq_period_m_q;
  reg                       sq_clamped_q;

  // Status outputs
  reg                       sq_frame_start_q;
  reg  [     FF_WORD_W-1:0] sq_frame_id_q;
  reg                       sq_frame_clamped_q;
  reg  [ FF_FILL_CNT_W-1:0] sq_fill_count_q;
  reg  [   FF_STATUS_W-1:0] sq_frames_sent_q;

  // Settings clamped into their legal ranges
  reg  [ FF_SYNC_LEN_W-1:0] sq_sync_len_c;
  reg  [FF_FRAME_LEN_W-1:0] sq_frame_len_c;
  reg  [  FF_SUB_LEN_W-1:0] sq_sub_len_c;
  reg  [     FF_SYNC_W-1:0] sq_sync_align_c;
  wire [FF_FRAME_LEN_W-1:0] sq_frame_min_c;
  wire [    FF_INDEX_W-1:0] sq_last_idx_c;
  wire [  FF_SUB_LEN_W-1:0] sq_id_last_wide_c;
  wire [   FF_PERIOD_W-1:0] sq_period_raw_c;
  wire [   FF_PERIOD_W-1:0] sq_period_m_c;
  wire                      sq_period_fix_c;
  wire                      sq_biphase_c;
  wire [     FF_CODE_W-1:0] sq_code_c;
  wire                      sq_clamped_c;
  wire [     FF_WORD_W-1:0] sq_id_next_c;
  wire                      sq_complement_c;

  wire                      sq_decide;
  wire                      sq_frame_edge;
  wire                      sq_start;
  wire                      sq_commit;
  wire                      sq_stop;
  wire                      sq_next_slot;
  wire                      sq_at_last;
  wire [    FF_INDEX_W-1:0] sq_id_slot;
  reg  [     FF_KIND_W-1:0] sq_kind_d;
  wire                      sq_fill_slot;

  // ---------------------------------------------------------------- clamping
  always @(*) begin
    if (cfg_sync_len < FF_SYNC_LEN_MIN) begin
      sq_sync_len_c = FF_SYNC_LEN_MIN;
    end else if (cfg_sync_len > FF_SYNC_LEN_MAX) begin
      sq_sync_len_c = FF_SYNC_LEN_MAX;
    end else begin
      sq_sync_len_c = cfg_sync_len;
    end
  end

  // The shortest frame is the sync, the ID and one data slot.
  assign sq_frame_min_c = {{(FF_FRAME_LEN_W - FF_SYNC_LEN_W) {1'b0}}, sq_sync_len_c} + 11'd2;

  always @(*) begin
    if (cfg_frame_len < sq_frame_min_c) begin
      sq_frame_len_c = sq_frame_min_c;
    end else if (cfg_frame_len > FF_FRAME_LEN_MAX) begin
      sq_frame_len_c = FF_FRAME_LEN_MAX;
    end else begin
      sq_frame_len_c = cfg_frame_len;
    end
  end

  always @(*) begin
    if (cfg_subframe_len < FF_SUB_LEN_MIN) begin
      sq_sub_len_c = FF_SUB_LEN_MIN;
    end else if (cfg_subframe_len > FF_SUB_LEN_MAX) begin
      sq_sub_len_c = FF_SUB_LEN_MAX;
    end else begin
      sq_sub_len_c = cfg_subframe_len;
    end
  end

  // 1,024 words wraps to index 1,023 in the 10-bit slot index.
  assign sq_last_idx_c = sq_frame_len_c[FF_INDEX_W-1:0] - 10'd1;
  assign sq_id_last_wide_c = sq_sub_len_c - 9'd1;

  // The reserved code is sent as NRZ-L, as both receivers read it.
  assign sq_code_c = (cfg_line_code == FF_CODE_RESERVED) ? FF_CODE_NRZL : cfg_line_code;
  assign sq_biphase_c = (cfg_line_code == FF_CODE_BIPHL) | (cfg_line_code == FF_CODE_BIPHM)
      | (cfg_line_code == FF_CODE_BIPHS);

  // The divider holds P - 1, which is the field minus one modulo 2^16 (0 means
  // 65,536). Setting the low bit turns P = 1 into 2 and rounds an odd
  // Bi-phase period up to the next even one.
  assign sq_period_raw_c = cfg_bit_period - 16'd1;
  assign sq_period_fix_c = (sq_period_raw_c == {FF_PERIOD_W{1'b0}})
      | (sq_biphase_c & ~sq_period_raw_c[0]);
  assign sq_period_m_c = {sq_period_raw_c[FF_PERIOD_W-1:1], sq_period_raw_c[0] | sq_period_fix_c};

  assign sq_clamped_c = (sq_sync_len_c != cfg_sync_len) | (sq_frame_len_c != cfg_frame_len)
      | (sq_sub_len_c != cfg_subframe_len) | sq_period_fix_c | (sq_code_c != cfg_line_code);

  // Left-align the low S words of the pattern, so that each sync slot sends
  // the top byte and shifts the rest up.
  always @(*) begin
    case (sq_sync_len_c)
      3'd2:    sq_sync_align_c = {cfg_sync_pattern[15:0], 16'h0000};
      3'd3:    sq_sync_align_c = {cfg_sync_pattern[23:0], 8'h00};
      default: sq_sync_align_c = cfg_sync_pattern;
    endcase
  end

  // A frame from idle starts a new subframe; otherwise the ID counts modulo the
  // new frame's subframe length.
  assign sq_id_next_c = (sq_start | ({1'b0, sq_id_q} >= sq_id_last_wide_c)) ? {FF_WORD_W{1'b0}}
      : sq_id_q + 8'd1;
  assign sq_complement_c = cfg_sync_complement & (sq_id_next_c == {FF_WORD_W{1'b0}});

  // ---------------------------------------------------------------- slot decisions
  // The serializer took the word register: decide the slot after the one just
  // taken, so its word is ready a whole word time ahead.
  assign sq_decide = sr_take & sq_run_q;
  assign sq_frame_edge = sq_decide & (sq_idx_q == {FF_INDEX_W{1'b0}});
  // From idle, wait until the line is idle, so every frame ends before the next.
  assign sq_start = ~sq_run_q & ~sr_run & cfg_enable;
  assign sq_commit = sq_start | (sq_frame_edge & cfg_enable);
  assign sq_stop = sq_frame_edge & ~cfg_enable;
  assign sq_next_slot = sq_decide & ~sq_frame_edge;
  assign sq_at_last = (sq_idx_q == sq_last_idx_q);
  // The ID slot's index equals the committed sync length.
  assign sq_id_slot = {{(FF_INDEX_W - FF_SYNC_LEN_W) {1'b0}}, sq_sync_len_q};

  always @(*) begin
    if (sq_idx_q < sq_id_slot) begin
      sq_kind_d = FF_KIND_SYNC;
    end else if (sq_idx_q == sq_id_slot) begin
      sq_kind_d = FF_KIND_ID;
    end else begin
      sq_kind_d = FF_KIND_DATA;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_run_q   <= 1'b0;
      sq_idx_q   <= {FF_INDEX_W{1'b0}};
      sq_pend_q  <= 1'b0;
      sq_kind_q  <= FF_KIND_SYNC;
      sq_first_q <= 1'b0;
      sq_last_q  <= 1'b0;
      sq_ready_q <= 1'b0;
      sq_id_q    <= {FF_WORD_W{1'b0}};
    end else begin
      sq_pend_q  <= sq_commit | sq_next_slot;
      sq_first_q <= sq_commit;
      sq_last_q  <= sq_next_slot & sq_at_last;
      sq_ready_q <= sq_next_slot & (sq_kind_d == FF_KIND_DATA);
      if (sq_commit) begin
        sq_run_q  <= 1'b1;
        sq_idx_q  <= {{(FF_INDEX_W - 1) {1'b0}}, 1'b1};
        sq_kind_q <= FF_KIND_SYNC;
        sq_id_q   <= sq_id_next_c;
      end else if (sq_stop) begin
        sq_run_q <= 1'b0;
      end else if (sq_next_slot) begin
        sq_idx_q  <= sq_at_last ? {FF_INDEX_W{1'b0}} : sq_idx_q + 10'd1;
        sq_kind_q <= sq_kind_d;
      end
    end
  end

  always @(posedge clk) begin
    if (sq_commit) begin
      sq_sync_len_q <= sq_sync_len_c;
      sq_last_idx_q <= sq_last_idx_c;
      sq_fill_q     <= cfg_fill;
      sq_code_q     <= sq_code_c;
      sq_period_m_q <= sq_period_m_c;
      sq_clamped_q  <= sq_clamped_c;
    end
  end

  // ---------------------------------------------------------------- word load
  assign sq_fill_slot = sq_pend_q & (sq_kind_q == FF_KIND_DATA) & ~in_valid;

  always @(posedge clk) begin
    if (sq_commit) begin
      sq_sync_q <= sq_sync_align_c ^ {FF_SYNC_W{sq_complement_c}};
    end else if (sq_pend_q & (sq_kind_q == FF_KIND_SYNC)) begin
      sq_sync_q <= {sq_sync_q[FF_SYNC_W-FF_WORD_W-1:0], {FF_WORD_W{1'b0}}};
    end
  end

  // Fills are counted as decided and handed over with the frame's last slot, so
  // the count of a frame on the line survives the next frame's first decisions.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_fill_run_q  <= {FF_FILL_CNT_W{1'b0}};
      sq_fill_done_q <= {FF_FILL_CNT_W{1'b0}};
    end else if (sq_pend_q & sq_last_q) begin
      sq_fill_run_q  <= {FF_FILL_CNT_W{1'b0}};
      sq_fill_done_q <= sq_fill_run_q + {{(FF_FILL_CNT_W - 1) {1'b0}}, sq_fill_slot};
    end else if (sq_fill_slot) begin
      sq_fill_run_q <= sq_fill_run_q + 10'd1;
    end
  end

  // ---------------------------------------------------------------- status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_frame_start_q   <= 1'b0;
      sq_frame_id_q      <= {FF_WORD_W{1'b0}};
      sq_frame_clamped_q <= 1'b0;
      sq_fill_count_q    <= {FF_FILL_CNT_W{1'b0}};
      sq_frames_sent_q   <= {FF_STATUS_W{1'b0}};
    end else begin
      sq_frame_start_q <= sr_begin;
      if (sr_begin) begin
        sq_frame_id_q      <= sq_id_q;
        sq_frame_clamped_q <= sq_clamped_q;
      end
      if (sr_end) begin
        sq_fill_count_q <= sq_fill_done_q;
        if (sq_frames_sent_q != {FF_STATUS_W{1'b1}}) begin
          sq_frames_sent_q <= sq_frames_sent_q + 16'd1;
        end
      end
    end
  end

  assign in_ready = sq_ready_q;
  assign sq_word_load = sq_pend_q;
  assign sq_word_first = sq_first_q;
  assign sq_word       = (sq_kind_q == FF_KIND_SYNC) ? sq_sync_q[FF_SYNC_W-1:FF_SYNC_W-FF_WORD_W]
      : ((sq_kind_q == FF_KIND_ID) ? sq_id_q : (in_valid ? in_data : sq_fill_q));
  assign sq_period_m = sq_period_m_q;
  assign sq_line_code = sq_code_q;

  assign frame_start = sq_frame_start_q;
  assign frame_id = sq_frame_id_q;
  assign frame_clamped = sq_frame_clamped_q;
  assign fill_count = sq_fill_count_q;
  assign frames_sent = sq_frames_sent_q;

endmodule
