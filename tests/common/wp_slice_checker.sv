// wp_slice_checker.sv: bound checker of wp_stream_slice's ports, written from the specification.
// Occupancy is derived from the ports alone: beats taken less beats delivered since reset. The
// input-side hold rule is what the slice assumes of its source, checked here as an assertion.
module wp_slice_checker #(
    parameter integer WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);
  // Beats taken less beats delivered; three bits so that an overfull slice shows as 3 or more.
  logic [      2:0] sk_occ_q;
  logic             sk_take;
  logic             sk_leave;
  // Set by a reset, cleared at each edge: a reset pulse between two edges, which no edge sees
  // in rst_n, still empties the slice and ends every check that spans it; and in_ready rises
  // only at the first edge after release.
  logic             sk_rst_hit_q;
  logic             sk_off;
  // Data of the beats held, oldest at sk_rd_q: the order, no-loss and no-repeat reference.
  logic [WIDTH-1:0] sk_held_q    [0:3];
  logic [      1:0] sk_rd_q;
  logic [      1:0] sk_wr_q;

  assign sk_take  = in_valid && in_ready;
  assign sk_leave = out_valid && out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_occ_q <= 3'd0;
    end else if (sk_take && !sk_leave && (sk_occ_q != 3'd7)) begin
      sk_occ_q <= sk_occ_q + 3'd1;
    end else if (!sk_take && sk_leave && (sk_occ_q != 3'd0)) begin
      sk_occ_q <= sk_occ_q - 3'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_rst_hit_q <= 1'b1;
    end else begin
      sk_rst_hit_q <= 1'b0;
    end
  end

  assign sk_off = !rst_n || sk_rst_hit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_rd_q <= 2'd0;
      sk_wr_q <= 2'd0;
    end else begin
      if (sk_take) sk_wr_q <= sk_wr_q + 2'd1;
      if (sk_leave) sk_rd_q <= sk_rd_q + 2'd1;
    end
  end

  // Entries are read only below the occupancy, so they need no reset.
  always @(posedge clk) begin
    if (rst_n && sk_take) sk_held_q[sk_wr_q] <= in_data;
  end

  a_reset_values :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid && out_data == '0)
  else $error("wp_slice_checker: a_reset_values: in_ready, out_valid or out_data not 0 in reset");

  a_out_held :
  assert property (@(posedge clk) disable iff (sk_off) out_valid && !out_ready |=> out_valid &&
      $stable(
      out_data
  ))
  else $error("wp_slice_checker: a_out_held: out_valid or out_data changed while not ready");

  a_in_held :
  assert property (@(posedge clk) disable iff (sk_off) in_valid && !in_ready |=> in_valid &&
      $stable(
      in_data
  ))
  else $error("wp_slice_checker: a_in_held: the source dropped or changed a beat before in_ready");

  a_occ_max :
  assert property (@(posedge clk) disable iff (sk_off) sk_occ_q <= 3'd2)
  else $error("wp_slice_checker: a_occ_max: more than two beats held");

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (sk_off) sk_occ_q == 3'd2 |-> !in_ready)
  else $error("wp_slice_checker: a_full_not_ready: in_ready high with both entries full");

  a_ready_with_room :
  assert property (@(posedge clk) disable iff (sk_off) sk_occ_q < 3'd2 |-> in_ready)
  else $error("wp_slice_checker: a_ready_with_room: in_ready low with the skid entry empty");

  a_out_after_in :
  assert property (@(posedge clk) disable iff (sk_off) sk_leave |-> sk_occ_q != 3'd0)
  else $error("wp_slice_checker: a_out_after_in: more beats out than in");

  a_valid_when_held :
  assert property (@(posedge clk) disable iff (sk_off) out_valid == (sk_occ_q != 3'd0))
  else $error("wp_slice_checker: a_valid_when_held: out_valid disagrees with the beats held");

  a_order :
  assert property (@(posedge clk) disable iff (sk_off) sk_leave |-> out_data == sk_held_q[sk_rd_q])
  else $error("wp_slice_checker: a_order: a beat left out of order, lost, repeated or changed");

  // in_ready rises only at the first edge after release, so it is sampled low there.
  a_ready_after_release :
  assert property (@(posedge clk) rst_n && sk_rst_hit_q |-> !in_ready)
  else $error("wp_slice_checker: a_ready_after_release: in_ready high at the first edge");

endmodule
