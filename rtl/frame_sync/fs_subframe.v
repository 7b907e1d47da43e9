// fs_subframe.v: PCM frame synchronizer subframe sync.
// Subframe lock from ID words that count by one over consecutive delivered
// frames, or from complemented syncs one subframe apart; the subframe index.

module fs_subframe (
    input  wire       clk,
    input  wire       rst_n,
    // Configuration, sampled at fm_cfg_load
    input  wire       fm_cfg_load,
    input  wire [1:0] cfg_sf_mode,
    input  wire [9:0] cfg_sf_id_pos,
    input  wire [8:0] cfg_subframe_len,
    input  wire [2:0] cfg_sf_check_frames,
    // Frame decisions
    input  wire [1:0] fm_state,
    input  wire       fm_dec,
    input  wire       fm_found,
    input  wire       fm_comp,
    // Delivered words, from the output registers
    input  wire       out_valid,
    input  wire [9:0] out_word_index,
    input  wire [7:0] out_word,
    // Subframe state, taken with each frame's word 0
    output wire [7:0] sf_index,
    output wire       sf_lock
);

  `include "fs_defs.vh"

  reg                     sf_id_mode_q;
  reg                     sf_comp_mode_q;
  reg  [  FS_INDEX_W-1:0] sf_id_pos_q;
  reg  [FS_SFINDEX_W-1:0] sf_id_max_q;
  reg  [    FS_RUN_W-1:0] sf_check_q;
  reg  [FS_SFINDEX_W-1:0] sf_index_q;
  reg                     sf_lock_q;
  reg  [    FS_RUN_W-1:0] sf_run_q;

  reg  [FS_SFINDEX_W-1:0] sf_index_d;
  reg                     sf_lock_d;
  reg  [    FS_RUN_W-1:0] sf_run_d;
  reg  [FS_SFINDEX_W-1:0] sf_index_id;
  reg                     sf_lock_id;
  reg  [    FS_RUN_W-1:0] sf_run_id;
  reg  [FS_SFINDEX_W-1:0] sf_cfg_id_max;

  wire                    sf_id_seen;
  wire                    sf_id_valid;
  wire                    sf_id_match;
  wire [FS_SFINDEX_W-1:0] sf_pred;

  always @* begin
    if (cfg_subframe_len == 9'd0) begin
      sf_cfg_id_max = {FS_SFINDEX_W{1'b0}};
    end else if (cfg_subframe_len > FS_MAX_SUBFRAME[FS_SFLEN_W-1:0]) begin
      sf_cfg_id_max = {FS_SFINDEX_W{1'b1}};
    end else begin
      sf_cfg_id_max = cfg_subframe_len[FS_SFINDEX_W-1:0] - 8'd1;
    end
  end

  // ID word first, then the decision: an ID in a frame's last words is
  // delivered at the next frame's decision event at the latest.
  assign sf_id_seen  = sf_id_mode_q & out_valid & (out_word_index == sf_id_pos_q);
  assign sf_id_valid = out_word <= sf_id_max_q;
  assign sf_id_match = (sf_run_q != {FS_RUN_W{1'b0}}) & (out_word == sf_index_q);

  always @* begin
    sf_index_id = sf_index_q;
    sf_lock_id  = sf_lock_q;
    sf_run_id   = sf_run_q;
    if (sf_id_seen) begin
      if (sf_id_match) begin
        if (sf_run_q != {FS_RUN_W{1'b1}}) begin
          sf_run_id = sf_run_q + 3'd1;
        end
      end else begin
        sf_run_id = sf_id_valid ? 3'd1 : 3'd0;
      end
      if (sf_id_valid) begin
        sf_index_id = out_word;
      end
      sf_lock_id = (sf_run_id >= sf_check_q);
    end
  end

  assign sf_pred = (sf_index_id == sf_id_max_q) ? {FS_SFINDEX_W{1'b0}} : sf_index_id + 8'd1;

  always @* begin
    sf_index_d = sf_index_id;
    sf_lock_d  = sf_lock_id;
    sf_run_d   = sf_run_id;
    if (fm_dec) begin
      sf_index_d = sf_pred;
      if (sf_comp_mode_q && fm_found) begin
        if (fm_comp) begin
          // A mark: lock when it comes exactly one subframe after the last.
          sf_lock_d  = (sf_run_id != {FS_RUN_W{1'b0}}) & (sf_pred == {FS_SFINDEX_W{1'b0}});
          sf_run_d   = 3'd1;
          sf_index_d = {FS_SFINDEX_W{1'b0}};
        end else if ((sf_run_id != {FS_RUN_W{1'b0}}) && (sf_pred == {FS_SFINDEX_W{1'b0}})) begin
          // The mark is missing where it was due.
          sf_lock_d = 1'b0;
          sf_run_d  = 3'd0;
        end
      end
    end
    // Frames were lost (or the mode is off): nothing to count from.
    if ((fm_state == FS_SEARCH) || !(sf_id_mode_q || sf_comp_mode_q)) begin
      sf_index_d = {FS_SFINDEX_W{1'b0}};
      sf_lock_d  = 1'b0;
      sf_run_d   = {FS_RUN_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_id_mode_q   <= 1'b0;
      sf_comp_mode_q <= 1'b0;
      sf_id_pos_q    <= {FS_INDEX_W{1'b0}};
      sf_id_max_q    <= {FS_SFINDEX_W{1'b0}};
      sf_check_q     <= {{(FS_RUN_W - 1) {1'b0}}, 1'b1};
      sf_index_q     <= {FS_SFINDEX_W{1'b0}};
      sf_lock_q      <= 1'b0;
      sf_run_q       <= {FS_RUN_W{1'b0}};
    end else begin
      if (fm_cfg_load) begin
        sf_id_mode_q   <= (cfg_sf_mode == FS_SF_ID);
        sf_comp_mode_q <= (cfg_sf_mode == FS_SF_COMP);
        sf_id_pos_q    <= cfg_sf_id_pos;
        sf_id_max_q    <= sf_cfg_id_max;
        sf_check_q     <= (cfg_sf_check_frames == 3'd0) ? 3'd1 : cfg_sf_check_frames;
      end
      sf_index_q <= sf_index_d;
      sf_lock_q  <= sf_lock_d;
      sf_run_q   <= sf_run_d;
    end
  end

  assign sf_index = sf_index_q;
  assign sf_lock  = sf_lock_q;

endmodule
