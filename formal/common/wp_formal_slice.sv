// wp_formal_slice.sv: formal harness for wp_stream_slice from reset, every input free, the
// source's hold rule not assumed. The harness counts beats in and out and follows one beat
// picked at random (fv_pick) from its acceptance to its delivery.
module wp_formal_slice #(
    parameter integer WIDTH = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_ready,
    // Follow the beat taken at this edge, if no beat is followed yet.
    input wire             fv_pick
);
  wire             in_ready;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;

  wp_stream_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  wire             fv_take;
  wire             fv_leave;
  // Beats taken less beats delivered since reset.
  reg  [      2:0] fv_occ_q;
  reg              fv_armed_q;
  // The followed beat: the beats ahead of it and its data.
  reg              fv_track_q;
  reg  [      1:0] fv_ahead_q;
  reg  [WIDTH-1:0] fv_track_data_q;
  wire             fv_track_out;

  assign fv_take      = in_valid && in_ready;
  assign fv_leave     = out_valid && out_ready;
  assign fv_track_out = fv_track_q && fv_ahead_q == 2'd0 && fv_leave;

  initial assume (!rst_n);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_occ_q   <= 3'd0;
      fv_armed_q <= 1'b0;
      fv_track_q <= 1'b0;
      fv_ahead_q <= 2'd0;
    end else begin
      fv_armed_q <= 1'b1;
      if (fv_take && !fv_leave && fv_occ_q != 3'd7) fv_occ_q <= fv_occ_q + 3'd1;
      else if (!fv_take && fv_leave && fv_occ_q != 3'd0) fv_occ_q <= fv_occ_q - 3'd1;
      if (fv_track_q) begin
        if (fv_track_out) fv_track_q <= 1'b0;
        else if (fv_leave) fv_ahead_q <= fv_ahead_q - 2'd1;
      end else if (fv_take && fv_pick) begin
        fv_track_q <= 1'b1;
        fv_ahead_q <= fv_occ_q[1:0] - {1'b0, fv_leave};
      end
    end
  end

  always @(posedge clk) begin
    if (!fv_track_q && fv_take && fv_pick) fv_track_data_q <= in_data;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_full : cover (fv_occ_q == 3'd2 && !out_ready);
      c_track_skid : cover (fv_track_out && fv_armed_q && $past(fv_ahead_q == 2'd1));
      c_track_direct : cover (fv_track_out && fv_armed_q && $past(fv_take && fv_pick));
      c_pass_through : cover (fv_take && fv_leave && fv_occ_q == 3'd1);
      c_drain_full : cover (fv_leave && fv_occ_q == 3'd2);
    end
    if (rst_n) begin
      a_occ_max : assert (fv_occ_q <= 3'd2);
      a_valid_when_held : assert (out_valid == (fv_occ_q != 3'd0));
      a_track_inside : assert (!fv_track_q || {1'b0, fv_ahead_q} < fv_occ_q);
      // Order, no loss, no repeat: the followed beat leaves exactly at its turn, unchanged.
      a_track_order : assert (!fv_track_out || out_data == fv_track_data_q);
    end
    // in_ready equals a function of flops: high exactly when fewer than two beats are held.
    if (rst_n && fv_armed_q) begin
      a_ready : assert (in_ready == (fv_occ_q < 3'd2));
    end
    if (rst_n && fv_armed_q) begin
      a_out_held :
      assert (!$past(out_valid && !out_ready) || (out_valid && out_data == $past(out_data)));
    end
    if (!rst_n || !fv_armed_q) begin
      a_reset_values : assert (!in_ready && !out_valid && out_data == {WIDTH{1'b0}});
    end
  end

endmodule
