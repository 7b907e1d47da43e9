// fs_word_out.v: PCM frame synchronizer word delivery and output registers.
// Delivers every word of a frame decided into LOCK or FLYWHEEL, S words after
// it ends, with its index, the frame number and the frame's quality fields.

module fs_word_out (
    input  wire        clk,
    input  wire        rst_n,
    // From the correlator and the frame state machine
    input  wire [ 7:0] co_byte,
    input  wire        fm_word_end,
    input  wire        fm_frame_start,
    input  wire [ 1:0] fm_state,
    input  wire        fm_found,
    input  wire [ 5:0] fm_errors,
    input  wire        fm_inverted,
    // From the subframe unit
    input  wire [ 7:0] sf_index,
    input  wire        sf_lock,
    // Output words
    output wire        out_valid,
    output wire [ 7:0] out_word,
    output wire [ 9:0] out_word_index,
    output wire        out_frame_start,
    output wire [15:0] out_frame_num,
    output wire [ 7:0] out_sf_index,
    output wire        out_sf_lock,
    output wire        out_sync_found,
    output wire [ 5:0] out_sync_errors,
    output wire        out_inverted
);

  `include "fs_defs.vh"

  reg                     wo_active_q;
  reg                     wo_valid_q;
  reg  [   FS_WORD_W-1:0] wo_word_q;
  reg  [  FS_INDEX_W-1:0] wo_index_q;
  reg                     wo_frame_start_q;
  reg  [  FS_COUNT_W-1:0] wo_frame_num_q;
  reg  [FS_SFINDEX_W-1:0] wo_sf_index_q;
  reg                     wo_sf_lock_q;
  reg                     wo_found_q;
  reg  [    FS_ERR_W-1:0] wo_errors_q;
  reg                     wo_inverted_q;

  wire                    wo_delivered;
  wire                    wo_take;
  wire                    wo_invert;

  // A frame is delivered when the state after its sync decision, which comes
  // before its word 0, is LOCK or FLYWHEEL.
  assign wo_delivered = (fm_state == FS_LOCK) | (fm_state == FS_FLYWHEEL);
  assign wo_take      = fm_word_end & (fm_frame_start ? wo_delivered : wo_active_q);
  assign wo_invert    = fm_frame_start ? fm_inverted : wo_inverted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wo_active_q      <= 1'b0;
      wo_valid_q       <= 1'b0;
      wo_word_q        <= {FS_WORD_W{1'b0}};
      wo_index_q       <= {FS_INDEX_W{1'b0}};
      wo_frame_start_q <= 1'b0;
      wo_frame_num_q   <= {FS_COUNT_W{1'b0}};
      wo_sf_index_q    <= {FS_SFINDEX_W{1'b0}};
      wo_sf_lock_q     <= 1'b0;
      wo_found_q       <= 1'b0;
      wo_errors_q      <= {FS_ERR_W{1'b0}};
      wo_inverted_q    <= 1'b0;
    end else begin
      // The last word of a frame leaves at the next frame's decision event, so
      // the flag drops only once the state shows SEARCH.
      if (fm_frame_start) begin
        wo_active_q <= wo_delivered;
      end else if (fm_state == FS_SEARCH) begin
        wo_active_q <= 1'b0;
      end
      wo_valid_q       <= wo_take;
      wo_frame_start_q <= wo_take & fm_frame_start;
      if (wo_take) begin
        wo_word_q  <= co_byte ^ {FS_WORD_W{wo_invert}};
        wo_index_q <= fm_frame_start ? {FS_INDEX_W{1'b0}} : wo_index_q + 10'd1;
      end
      if (wo_take && fm_frame_start) begin
        wo_frame_num_q <= wo_active_q ? wo_frame_num_q + 16'd1 : {FS_COUNT_W{1'b0}};
        wo_sf_index_q  <= sf_index;
        wo_sf_lock_q   <= sf_lock;
        wo_found_q     <= fm_found;
        wo_errors_q    <= fm_errors;
        wo_inverted_q  <= fm_inverted;
      end
    end
  end

  assign out_valid       = wo_valid_q;
  assign out_word        = wo_word_q;
  assign out_word_index  = wo_index_q;
  assign out_frame_start = wo_frame_start_q;
  assign out_frame_num   = wo_frame_num_q;
  assign out_sf_index    = wo_sf_index_q;
  assign out_sf_lock     = wo_sf_lock_q;
  assign out_sync_found  = wo_found_q;
  assign out_sync_errors = wo_errors_q;
  assign out_inverted    = wo_inverted_q;

endmodule
