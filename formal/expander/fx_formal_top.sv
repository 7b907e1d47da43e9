// fx_formal_top.sv: formal harness for fast_expander from reset, every input free, the
// sender's hold rule not assumed. The harness counts beats in and out at the ports and follows
// one beat picked at random (fv_pick) from its acceptance to its delivery.
module fx_formal_top #(
    parameter integer TAG_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             code_valid,
    input wire [      7:0] code_byte,
    input wire [      1:0] code_mode,
    input wire             code_last,
    input wire [TAG_W-1:0] code_tag,
    input wire             rule_mid,
    input wire             count_ready,
    // Follow the beat accepted at this edge, if no beat is followed yet.
    input wire             fv_pick
);
  localparam [1:0] MODE_RSVD = 2'd3;
  localparam [2:0] MAX_INSIDE = 3'd3;

  wire             code_ready;
  wire             count_valid;
  wire [     15:0] count_value;
  wire [      3:0] count_step;
  wire             count_error;
  wire             count_last;
  wire [TAG_W-1:0] count_tag;

  fast_expander #(
      .TAG_W(TAG_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_valid (code_valid),
      .code_ready (code_ready),
      .code_byte  (code_byte),
      .code_mode  (code_mode),
      .code_last  (code_last),
      .code_tag   (code_tag),
      .rule_mid   (rule_mid),
      .count_valid(count_valid),
      .count_ready(count_ready),
      .count_value(count_value),
      .count_step (count_step),
      .count_error(count_error),
      .count_last (count_last),
      .count_tag  (count_tag)
  );

  // The internal reset as the specification gives it: low with rst_n, high from the second
  // edge after rst_n rises.
  reg               fv_rs_meta_q;
  reg               fv_rs_q;
  wire              fv_take;
  wire              fv_give;
  // Beats accepted less beats delivered since the internal reset.
  reg  [       2:0] fv_inside_q;
  reg               fv_take_prev_q;
  reg               fv_armed_q;
  // The followed beat: its place in the queue (beats ahead of it) and what it carried.
  reg               fv_track_q;
  reg  [       2:0] fv_ahead_q;
  reg               fv_track_last_q;
  reg  [ TAG_W-1:0] fv_track_tag_q;
  reg               fv_track_rsvd_q;
  wire              fv_track_out;
  wire              fv_stall;
  wire [TAG_W+21:0] fv_payload;
  reg               fv_up_q;

  assign fv_take      = code_valid && code_ready;
  assign fv_give      = count_valid && count_ready;
  // The followed beat leaves at this edge.
  assign fv_track_out = fv_track_q && fv_ahead_q == 3'd0 && fv_give;
  assign fv_stall     = count_valid && !count_ready && fv_rs_q;
  assign fv_payload   = {count_value, count_step, count_error, count_last, count_tag};

  initial assume (!rst_n);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_rs_meta_q <= 1'b0;
      fv_rs_q      <= 1'b0;
      fv_up_q      <= 1'b0;
    end else begin
      fv_rs_meta_q <= 1'b1;
      fv_rs_q      <= fv_rs_meta_q;
      fv_up_q      <= 1'b1;
    end
  end

  always @(posedge clk or negedge fv_rs_q) begin
    if (!fv_rs_q) begin
      fv_inside_q    <= 3'd0;
      fv_take_prev_q <= 1'b0;
      fv_armed_q     <= 1'b0;
      fv_track_q     <= 1'b0;
      fv_ahead_q     <= 3'd0;
    end else begin
      fv_armed_q     <= 1'b1;
      fv_take_prev_q <= fv_take;
      if (fv_take && !fv_give && fv_inside_q != 3'd7) fv_inside_q <= fv_inside_q + 3'd1;
      else if (!fv_take && fv_give && fv_inside_q != 3'd0) fv_inside_q <= fv_inside_q - 3'd1;
      if (fv_track_q) begin
        if (fv_track_out) fv_track_q <= 1'b0;
        else if (fv_give) fv_ahead_q <= fv_ahead_q - 3'd1;
      end else if (fv_take && fv_pick) begin
        // The beats ahead of it are those inside that do not leave at this edge.
        fv_track_q <= 1'b1;
        fv_ahead_q <= fv_inside_q - {2'b00, fv_give};
      end
    end
  end

  always @(posedge clk) begin
    if (!fv_track_q && fv_take && fv_pick) begin
      fv_track_last_q <= code_last;
      fv_track_tag_q  <= code_tag;
      fv_track_rsvd_q <= code_mode == MODE_RSVD;
    end
  end

  always @(posedge clk) begin
    if (rst_n && fv_rs_q) begin
      c_full : cover (fv_inside_q == MAX_INSIDE && !count_ready);
      c_full_drain : cover (fv_inside_q == MAX_INSIDE && fv_give && fv_take_prev_q);
      c_track_behind_two : cover (fv_track_q && fv_ahead_q == 3'd2 && fv_give);
      c_track_rsvd : cover (fv_track_out && fv_track_rsvd_q);
      c_track_mode : cover (fv_track_out && !fv_track_rsvd_q && count_last);
      c_both_ports : cover (fv_take && fv_give && fv_inside_q == 3'd2);
    end
    if (rst_n && fv_rs_q) begin
      // Beats out equal beats in less the beats held: never more than three held, none
      // delivered that was not accepted.
      a_inside_max : assert (fv_inside_q <= MAX_INSIDE);
      a_no_output_without_input : assert (!count_valid || fv_inside_q != 3'd0);
      // The followed beat is still inside, behind the beats accepted before it.
      a_track_inside : assert (!fv_track_q || fv_ahead_q < fv_inside_q);
      // Order, no loss, no repeat: the followed beat leaves exactly at its turn, with its own
      // last, tag and error flag; a reserved-mode beat with value 0 and step 0.
      a_track_order :
      assert (!fv_track_out || (count_last == fv_track_last_q && count_tag == fv_track_tag_q &&
                                count_error == fv_track_rsvd_q));
      a_reserved_zero :
      assert (!fv_track_out || !fv_track_rsvd_q || (count_value == 16'd0 && count_step == 4'd0));
      // No bubble: count_valid is low only when empty or when the only beat came in at the
      // edge before.
      a_no_bubble :
      assert (count_valid || fv_inside_q == 3'd0 || (fv_inside_q == 3'd1 && fv_take_prev_q));
    end
    // code_ready equals a function of flops: the count of beats inside, so no input of the
    // same cycle (count_ready among them) reaches it.
    if (rst_n && fv_rs_q && fv_armed_q) begin
      a_ready : assert (code_ready == (fv_inside_q < MAX_INSIDE));
    end
    if (rst_n && fv_up_q) begin
      // The output rule: valid and payload hold while valid is high and ready low.
      a_out_held :
      assert (!$past(fv_stall) || !fv_rs_q || (count_valid && fv_payload == $past(fv_payload)));
    end
    // Reset: every output 0 while the internal reset is low.
    if (!fv_rs_q) begin
      a_reset_values :
      assert (!code_ready && !count_valid && count_value == 16'd0 && count_step == 4'd0 &&
              !count_error && !count_last && count_tag == {TAG_W{1'b0}});
    end
  end

endmodule
