// fs_output_checker.sv: bound checker of the pcm_frame_sync output ports, written from the
// specification ("Word delivery", "Frame fields", "Checkers"): out_valid only in LOCK or FLYWHEEL
// (or at the exhaustion) and never at a restart edge, indices 0 to N - 1 with N words a frame, one
// frame start per delivered frame, frame fields held, frame numbers, delivery spacing, sync
// errors within tolerance. Verilator builds only.

// verilator coverage_off
module fs_output_checker (
    input logic        clk,
    input logic        rs_rst_n,
    input logic        restart,
    input logic        out_valid,
    input logic [ 7:0] out_word,
    input logic [ 9:0] out_word_index,
    input logic        out_frame_start,
    input logic [15:0] out_frame_num,
    input logic [ 7:0] out_sf_index,
    input logic        out_sf_lock,
    input logic        out_sync_found,
    input logic [ 5:0] out_sync_errors,
    input logic        out_inverted,
    input logic [ 1:0] stat_state,
    // The sampled frame length (N - 1) and tolerances of the frame state machine.
    input logic [ 9:0] fm_frame_last_q,
    input logic [ 2:0] fm_check_tol_q,
    input logic [ 2:0] fm_lock_tol_q,
    // A delivered frame's decision, in the clock after its edge.
    input logic        fm_dec
);
  localparam logic [1:0] SEARCH = 2'd0;
  localparam logic [1:0] LOCK = 2'd2;
  localparam logic [1:0] FLYWHEEL = 2'd3;
  // Seven bits at least between deliveries (an early slip), three clocks at least per bit.
  localparam integer MIN_GAP = 21;

  logic        oc_in_frame_q;
  logic        oc_cut_q;
  logic [ 9:0] oc_last_index_q;
  logic [ 9:0] oc_frame_last_q;
  logic [15:0] oc_num_q;
  logic        oc_num_valid_q;
  logic [16:0] oc_fields_q;
  logic [16:0] oc_fields;
  logic [ 7:0] oc_gap_q;
  logic [ 2:0] oc_max_tol;
  // A delivered frame decided whose word 0 has not come yet.
  logic        oc_dec_q;

  assign oc_fields  = {out_sf_index, out_sf_lock, out_sync_found, out_sync_errors, out_inverted};
  assign oc_max_tol = (fm_lock_tol_q > fm_check_tol_q) ? fm_lock_tol_q : fm_check_tol_q;

  always @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      oc_in_frame_q   <= 1'b0;
      oc_cut_q        <= 1'b0;
      oc_last_index_q <= 10'd0;
      oc_frame_last_q <= 10'd0;
      oc_num_q        <= 16'd0;
      oc_num_valid_q  <= 1'b0;
      oc_fields_q     <= 17'd0;
      oc_gap_q        <= 8'hFF;
      oc_dec_q        <= 1'b0;
    end else begin
      if (restart) oc_dec_q <= 1'b0;
      else if (fm_dec) oc_dec_q <= 1'b1;
      else if (out_frame_start) oc_dec_q <= 1'b0;
      if (out_valid) oc_gap_q <= 8'd1;
      else if (oc_gap_q != 8'hFF) oc_gap_q <= oc_gap_q + 8'd1;
      if (restart) oc_cut_q <= 1'b1;
      if (out_valid) begin
        oc_in_frame_q   <= 1'b1;
        oc_last_index_q <= out_word_index;
        if (out_word_index == 10'd0) begin
          oc_frame_last_q <= fm_frame_last_q;
          oc_fields_q     <= oc_fields;
          oc_num_q        <= out_frame_num;
          oc_num_valid_q  <= 1'b1;
          oc_cut_q        <= restart;
        end
      end
    end
  end

  a_valid_only_locked :
  assert property (@(posedge clk) disable iff (!rs_rst_n)
      out_valid |-> stat_state == LOCK || stat_state == FLYWHEEL ||
      (stat_state == SEARCH && $past(
      stat_state
  ) == FLYWHEEL));

  // A restart edge delivers nothing.
  a_valid_not_at_restart :
  assert property (@(posedge clk) disable iff (!rs_rst_n) $past(restart) |-> !out_valid);

  // The index below the frame length in force at the delivering edge.
  a_index_below_sampled_n :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_valid |-> out_word_index <= $past(
      fm_frame_last_q
  ));

  // One frame start per delivered frame: each for a decided frame, one decision per start.
  a_start_decided :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_frame_start |-> oc_dec_q);
  a_dec_once :
  assert property (@(posedge clk) disable iff (!rs_rst_n) fm_dec |-> !oc_dec_q);

  a_frame_start_index :
  assert property (@(posedge clk) disable iff (!rs_rst_n)
      out_frame_start |-> out_valid && out_word_index == 10'd0);

  a_frame_start_at_index0 :
  assert property (@(posedge clk) disable iff (!rs_rst_n)
      out_valid && out_word_index == 10'd0 |-> out_frame_start);

  a_index_below_n :
  assert property (@(posedge clk) disable iff (!rs_rst_n)
      out_valid && out_word_index != 10'd0 |-> out_word_index <= oc_frame_last_q);

  a_index_counts :
  assert property (@(posedge clk) disable iff (!rs_rst_n)
      out_valid && out_word_index != 10'd0 |-> oc_in_frame_q &&
      out_word_index == oc_last_index_q + 10'd1);

  a_words_per_frame :
  assert property (@(posedge clk) disable iff (!rs_rst_n)
      out_valid && out_word_index == 10'd0 && oc_in_frame_q && !oc_cut_q && !restart |->
      oc_last_index_q == oc_frame_last_q);

  a_fields_held :
  assert property (@(posedge clk) disable iff (!rs_rst_n)
      out_valid && out_word_index != 10'd0 |-> oc_fields == oc_fields_q);

  a_frame_number :
  assert property (@(posedge clk) disable iff (!rs_rst_n)
      out_valid && out_word_index == 10'd0 |-> out_frame_num == 16'd0 ||
      (oc_num_valid_q && out_frame_num == oc_num_q + 16'd1));

  a_delivery_gap :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_valid |-> oc_gap_q >= 8'(MIN_GAP));

  a_found_errors_in_tolerance :
  assert property (@(posedge clk) disable iff (!rs_rst_n)
      out_valid && out_sync_found |-> out_sync_errors <= {3'd0, oc_max_tol});

  // The word itself is the scoreboard's; here only that it is known.
  a_word_known :
  assert property (@(posedge clk) disable iff (!rs_rst_n) out_valid |-> !$isunknown(out_word));

endmodule
