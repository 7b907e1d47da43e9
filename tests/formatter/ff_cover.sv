// ff_cover.sv: cover properties of the specification's "Cover points" table, one label each,
// seen from the ports of fast_frame_formatter and its sequencer's commit and stop strobes. Bound
// by ff_cover_bind.sv; a point counts when it is hit in any test (tests/coverage_report.sh).
// Compiled in Verilator builds only.
module ff_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        rs_rst_n,
    input logic        in_valid,
    input logic        in_ready,
    input logic        cfg_enable,
    input logic [ 2:0] cfg_sync_len,
    input logic [10:0] cfg_frame_len,
    input logic [ 8:0] cfg_subframe_len,
    input logic        cfg_sync_complement,
    input logic [ 7:0] cfg_fill,
    input logic [31:0] cfg_sync_pattern,
    input logic [ 2:0] cfg_line_code,
    input logic [15:0] cfg_bit_period,
    input logic        sq_commit,
    input logic        sq_stop,
    input logic        sr_run,
    input logic        bit_strobe,
    input logic        frame_start,
    input logic [ 7:0] frame_id,
    input logic [15:0] frames_sent
);
  `include "ff_defs.vh"

  // Fields of one commit: sync pattern, sync length, frame length, subframe length, complement,
  // fill, line code, bit period.
  localparam integer FIELDS = 8;

  logic              cv_off;
  // Effective settings at this commit, from the sampled fields and the clamping table.
  logic [       2:0] cv_s;
  logic [      10:0] cv_l;
  logic [       8:0] cv_sub;
  logic [      16:0] cv_p;
  logic [      16:0] cv_field_p;
  logic              cv_sync_clamp;
  logic              cv_len_clamp;
  logic              cv_sub_clamp;
  logic              cv_p_clamp;
  logic              cv_biphase;
  // An RNRZ-L cell sent since the line last left idle (the randomizer has stepped).
  logic              cv_rz_stepped_q;
  // Line code of the frame committed last and of the frame on the line (7 sent as 6).
  logic [       2:0] cv_next_code_q;
  logic [       2:0] cv_line_code_q;
  // The settings of the last commit, and whether one was made since reset.
  logic              cv_have_q;
  logic [       2:0] cv_field_s_q;
  logic [      10:0] cv_field_l_q;
  logic [       8:0] cv_field_sub_q;
  logic              cv_comp_q;
  logic [       7:0] cv_fill_q;
  logic [      31:0] cv_pattern_q;
  logic [       2:0] cv_code_q;
  logic [      15:0] cv_field_p_q;
  logic [       2:0] cv_s_q;
  // Slot of the line: cells since frame_start, of the frame whose sync length is cv_line_s_q.
  logic [       2:0] cv_line_s_q;
  logic [       2:0] cv_next_s_q;
  logic [      13:0] cv_cells_q;
  logic              cv_frame_q;
  logic              cv_comp_next_q;
  // Data and fill slots sampled since the last frame_start.
  logic [      10:0] cv_taken_q;
  logic [      10:0] cv_fills_q;
  logic              cv_stopped_q;
  logic              cv_b2b;
  // Sticky, never cleared by reset, so that points hit before a reset still count.
  logic [       2:0] cv_reset_slot_q;
  logic [FIELDS-1:0] cv_changed_q;

  assign cv_off = !rst_n || !rs_rst_n;
  assign cv_sync_clamp = cfg_sync_len < 3'd2 || cfg_sync_len > 3'd4;
  assign cv_s = (cfg_sync_len < 3'd2) ? 3'd2 : (cfg_sync_len > 3'd4) ? 3'd4 : cfg_sync_len;
  assign cv_len_clamp = cfg_frame_len < {8'd0, cv_s} + 11'd2 || cfg_frame_len > 11'd1024;
  assign cv_l          = (cfg_frame_len < {8'd0, cv_s} + 11'd2) ? {8'd0, cv_s} + 11'd2 :
      (cfg_frame_len > 11'd1024) ? 11'd1024 : cfg_frame_len;
  assign cv_sub_clamp = cfg_subframe_len == 9'd0 || cfg_subframe_len > 9'd256;
  assign cv_sub        = (cfg_subframe_len == 9'd0) ? 9'd1 :
      (cfg_subframe_len > 9'd256) ? 9'd256 : cfg_subframe_len;
  assign cv_field_p = (cfg_bit_period == 16'd0) ? 17'h10000 : {1'b0, cfg_bit_period};
  assign cv_biphase = cfg_line_code == FF_CODE_BIPHL || cfg_line_code == FF_CODE_BIPHM ||
      cfg_line_code == FF_CODE_BIPHS;
  assign cv_p_clamp = cv_field_p == 17'd1 || (cv_biphase && cv_field_p[0]);
  assign cv_p = (cv_field_p == 17'd1) ? 17'd2 : cv_field_p + {16'd0, cv_p_clamp};
  assign cv_b2b = sq_commit && sr_run && cv_have_q;

  initial begin
    cv_reset_slot_q = '0;
    cv_changed_q    = '0;
  end

  always @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      cv_have_q       <= 1'b0;
      cv_field_s_q    <= 3'd0;
      cv_field_l_q    <= 11'd0;
      cv_field_sub_q  <= 9'd0;
      cv_comp_q       <= 1'b0;
      cv_fill_q       <= 8'h00;
      cv_pattern_q    <= 32'd0;
      cv_code_q       <= 3'd0;
      cv_field_p_q    <= 16'd0;
      cv_s_q          <= 3'd2;
      cv_next_s_q     <= 3'd2;
      cv_line_s_q     <= 3'd2;
      cv_cells_q      <= 14'd0;
      cv_frame_q      <= 1'b0;
      cv_comp_next_q  <= 1'b0;
      cv_taken_q      <= 11'd0;
      cv_fills_q      <= 11'd0;
      cv_stopped_q    <= 1'b0;
      cv_rz_stepped_q <= 1'b0;
      cv_next_code_q  <= 3'd0;
      cv_line_code_q  <= 3'd0;
    end else begin
      if (sq_commit) cv_next_code_q <= (cfg_line_code == 3'd7) ? 3'd0 : cfg_line_code;
      if (frame_start) cv_line_code_q <= cv_next_code_q;
      if (!sr_run && !bit_strobe) cv_rz_stepped_q <= 1'b0;
      else if (bit_strobe && !frame_start && cv_line_code_q == FF_CODE_RNRZL)
        cv_rz_stepped_q <= 1'b1;
      else if (frame_start && cv_next_code_q == FF_CODE_RNRZL) cv_rz_stepped_q <= 1'b1;
      if (sq_commit) begin
        cv_have_q      <= 1'b1;
        cv_field_s_q   <= cfg_sync_len;
        cv_field_l_q   <= cfg_frame_len;
        cv_field_sub_q <= cfg_subframe_len;
        cv_comp_q      <= cfg_sync_complement;
        cv_fill_q      <= cfg_fill;
        cv_pattern_q   <= cfg_sync_pattern;
        cv_code_q      <= cfg_line_code;
        cv_field_p_q   <= cfg_bit_period;
        cv_s_q         <= cv_s;
        cv_next_s_q    <= cv_s;
        cv_comp_next_q <= cfg_sync_complement;
      end
      if (sq_stop) cv_stopped_q <= 1'b1;
      else if (sq_commit) cv_stopped_q <= 1'b0;
      if (frame_start) begin
        cv_line_s_q <= cv_next_s_q;
        cv_cells_q  <= 14'd1;
        cv_frame_q  <= 1'b1;
        cv_taken_q  <= 11'd0;
        cv_fills_q  <= 11'd0;
      end else begin
        if (bit_strobe) cv_cells_q <= cv_cells_q + 14'd1;
        if (!sr_run && !bit_strobe) cv_frame_q <= 1'b0;
        if (in_ready && in_valid) cv_taken_q <= cv_taken_q + 11'd1;
        if (in_ready && !in_valid) cv_fills_q <= cv_fills_q + 11'd1;
      end
    end
  end

  // Field changes between two frames that follow each other.
  always @(posedge clk) begin
    if (!cv_off && cv_b2b) begin
      if (cfg_sync_pattern != cv_pattern_q) cv_changed_q[0] <= 1'b1;
      if (cfg_sync_len != cv_field_s_q) cv_changed_q[1] <= 1'b1;
      if (cfg_frame_len != cv_field_l_q) cv_changed_q[2] <= 1'b1;
      if (cfg_subframe_len != cv_field_sub_q) cv_changed_q[3] <= 1'b1;
      if (cfg_sync_complement != cv_comp_q) cv_changed_q[4] <= 1'b1;
      if (cfg_fill != cv_fill_q) cv_changed_q[5] <= 1'b1;
      if (cfg_line_code != cv_code_q) cv_changed_q[6] <= 1'b1;
      if (cfg_bit_period != cv_field_p_q) cv_changed_q[7] <= 1'b1;
    end
  end

  // Where on the line a reset lands: sync, ID or data slot of the frame being sent.
  always @(negedge rst_n) begin
    if (cv_frame_q && sr_run) begin
      if (({11'd0, cv_cells_q} - 25'd1) / 25'd8 < {22'd0, cv_line_s_q}) cv_reset_slot_q[0] = 1'b1;
      else if (({11'd0, cv_cells_q} - 25'd1) / 25'd8 == {22'd0, cv_line_s_q})
        cv_reset_slot_q[1] = 1'b1;
      else cv_reset_slot_q[2] = 1'b1;
    end
  end

  // Each line code at P = 2, 3, 4 and 65,536; for Bi-phase-L "3" is the field, which runs at 4.
  cp_nrzl_p2 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd0 &&
      cv_p == 17'd2);
  cp_nrzl_p3 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd0 &&
      cv_p == 17'd3);
  cp_nrzl_p4 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd0 &&
      cv_p == 17'd4);
  cp_nrzl_p65536 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd0 &&
      cv_p == 17'h10000);
  cp_nrzm_p2 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd1 &&
      cv_p == 17'd2);
  cp_nrzm_p3 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd1 &&
      cv_p == 17'd3);
  cp_nrzm_p4 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd1 &&
      cv_p == 17'd4);
  cp_nrzm_p65536 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd1 &&
      cv_p == 17'h10000);
  cp_nrzs_p2 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd2 &&
      cv_p == 17'd2);
  cp_nrzs_p3 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd2 &&
      cv_p == 17'd3);
  cp_nrzs_p4 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd2 &&
      cv_p == 17'd4);
  cp_nrzs_p65536 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd2 &&
      cv_p == 17'h10000);
  cp_biphl_p2 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd3 &&
      cv_p == 17'd2);
  cp_biphl_field3 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd3 &&
      cv_field_p == 17'd3);
  cp_biphl_p4 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd3 &&
      cv_p == 17'd4);
  cp_biphl_p65536 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd3 &&
      cv_p == 17'h10000);

  cp_biphm_p2 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd4 &&
      cv_p == 17'd2);
  cp_biphm_field3 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd4 &&
      cv_field_p == 17'd3);
  cp_biphm_p4 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd4 &&
      cv_p == 17'd4);
  cp_biphm_p65536 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd4 &&
      cv_p == 17'h10000);
  cp_biphs_p2 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd5 &&
      cv_p == 17'd2);
  cp_biphs_field3 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd5 &&
      cv_field_p == 17'd3);
  cp_biphs_p4 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd5 &&
      cv_p == 17'd4);
  cp_biphs_p65536 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd5 &&
      cv_p == 17'h10000);
  cp_rnrzl_p2 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd6 &&
      cv_p == 17'd2);
  cp_rnrzl_p3 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd6 &&
      cv_p == 17'd3);
  cp_rnrzl_p4 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd6 &&
      cv_p == 17'd4);
  cp_rnrzl_p65536 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd6 &&
      cv_p == 17'h10000);
  // Code 7 is reserved and sent as NRZ-L; RNRZ-L restarts after idle and runs on across frames.
  cp_code7_clamped :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd7);
  cp_rnrzl_after_idle :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && !sr_run &&
      cfg_line_code == 3'd6);
  cp_rnrzl_after_rnrzl :
  cover property (@(posedge clk) disable iff (cv_off) cv_b2b && cv_code_q == 3'd6 &&
      cfg_line_code == 3'd6);
  cp_rnrzl_after_other_code :
  cover property (@(posedge clk) disable iff (cv_off) cv_b2b && cv_code_q != 3'd6 &&
      cfg_line_code == 3'd6 && cv_rz_stepped_q);
  cp_odd_field_biphm :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd4 &&
      cv_field_p[0]);
  cp_odd_field_biphs :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd5 &&
      cv_field_p[0]);
  cp_code_change_mark_space :
  cover property (@(posedge clk) disable iff (cv_off) cv_b2b && cfg_line_code != cv_code_q &&
      (cfg_line_code == 3'd4 || cfg_line_code == 3'd5));

  cp_odd_period_nrz :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code != 3'd3 &&
      cv_p[0]);
  cp_odd_field_biphl :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cfg_line_code == 3'd3 &&
      cv_field_p[0]);

  cp_sync_len_2 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cv_s == 3'd2);
  cp_sync_len_3 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cv_s == 3'd3);
  cp_sync_len_4 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cv_s == 3'd4);
  cp_complemented_sync :
  cover property (@(posedge clk) disable iff (cv_off) frame_start && frame_id == 8'd0 &&
      cv_comp_next_q);

  cp_min_frame_s2 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cv_s == 3'd2 && cv_l == 11'd4);
  cp_min_frame_s3 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cv_s == 3'd3 && cv_l == 11'd5);
  cp_min_frame_s4 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cv_s == 3'd4 && cv_l == 11'd6);
  cp_frame_1024 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cv_l == 11'd1024);

  cp_subframe_1 :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cv_sub == 9'd1);
  cp_subframe_256 :
  cover property (@(posedge clk) disable iff (cv_off) frame_start && frame_id == 8'd255);
  cp_id_wrap :
  cover property (@(posedge clk) disable iff (cv_off) frame_start && frame_id == 8'd0 && $past(
      frame_id
  ) != 8'd0 && $past(
      sr_run
  ));

  cp_data_slot :
  cover property (@(posedge clk) disable iff (cv_off) in_ready && in_valid);
  cp_fill_slot :
  cover property (@(posedge clk) disable iff (cv_off) in_ready && !in_valid);
  cp_all_fill_frame :
  cover property (@(posedge clk) disable iff (cv_off) frame_start && cv_taken_q == 11'd0 &&
      cv_fills_q != 11'd0);
  cp_all_data_frame :
  cover property (@(posedge clk) disable iff (cv_off) frame_start && cv_fills_q == 11'd0 &&
      cv_taken_q != 11'd0);

  cp_code_change_back_to_back :
  cover property (@(posedge clk) disable iff (cv_off) cv_b2b && cfg_line_code != cv_code_q &&
      (cfg_line_code == 3'd1 || cfg_line_code == 3'd2));

  cp_change_sync_pattern :
  cover property (@(posedge clk) cv_changed_q[0]);
  cp_change_sync_len :
  cover property (@(posedge clk) cv_changed_q[1]);
  cp_change_frame_len :
  cover property (@(posedge clk) cv_changed_q[2]);
  cp_change_subframe_len :
  cover property (@(posedge clk) cv_changed_q[3]);
  cp_change_complement :
  cover property (@(posedge clk) cv_changed_q[4]);
  cp_change_fill :
  cover property (@(posedge clk) cv_changed_q[5]);
  cp_change_line_code :
  cover property (@(posedge clk) cv_changed_q[6]);
  cp_change_bit_period :
  cover property (@(posedge clk) cv_changed_q[7]);

  cp_clamp_sync_len :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cv_sync_clamp);
  cp_clamp_frame_len :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cv_len_clamp);
  cp_clamp_subframe_len :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cv_sub_clamp);
  cp_clamp_bit_period :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && cv_p_clamp);

  cp_enable_low_at_commit :
  cover property (@(posedge clk) disable iff (cv_off) sq_stop);
  cp_restart_from_idle :
  cover property (@(posedge clk) disable iff (cv_off) sq_commit && !sr_run && cv_stopped_q);

  cp_reset_in_sync :
  cover property (@(posedge clk) cv_reset_slot_q[0]);
  cp_reset_in_id :
  cover property (@(posedge clk) cv_reset_slot_q[1]);
  cp_reset_in_data :
  cover property (@(posedge clk) cv_reset_slot_q[2]);

  cp_frames_sent_saturated :
  cover property (@(posedge clk) disable iff (cv_off) frames_sent == 16'hffff && frame_start);

endmodule
