// fc_store_checker.sv: bound checker of fc_store's ports, written from the specification.
// It restates as concurrent SVA, for Verilator, the properties that formal/compressor proves,
// and checks as assertions what those proofs assume of the neighbouring units.
// fc_store_checker: a byte is taken only into an empty or granted register and held to its grant.
module fc_store_checker #(
    parameter integer ADDR_W = 10
) (
    input logic              clk,
    input logic              rst_n,
    input logic              en_byte_valid,
    input logic [       7:0] en_byte,
    input logic              en_illegal,
    input logic [ADDR_W-1:0] jc_wr_addr,
    input logic              jc_wr_last,
    input logic              st_byte_ready,
    input logic              st_take,
    input logic              wr_req,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [       7:0] wr_data,
    input logic              wr_illegal,
    input logic              wr_last,
    input logic              wr_gnt,
    input logic              st_done,
    input logic              st_done_last,
    input logic              st_done_illegal
);
  // Reset pulse stretch, as in the other checkers.
  logic       sk_rst_hit_q;
  logic       sk_rst_hit2_q;
  logic       sk_off;

  // Bytes taken less writes posted.
  logic [1:0] sk_diff_q;
  logic       sk_post;
  logic       sk_empty_or_gnt;

  assign sk_post         = wr_req && wr_gnt;
  assign sk_empty_or_gnt = !wr_req || wr_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_diff_q <= 2'd0;
    end else if (st_take && !sk_post && (sk_diff_q != 2'd3)) begin
      sk_diff_q <= sk_diff_q + 2'd1;
    end else if (!st_take && sk_post && (sk_diff_q != 2'd0)) begin
      sk_diff_q <= sk_diff_q - 2'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_rst_hit_q  <= 1'b1;
      sk_rst_hit2_q <= 1'b1;
    end else begin
      sk_rst_hit_q  <= 1'b0;
      sk_rst_hit2_q <= sk_rst_hit_q;
    end
  end

  assign sk_off = !rst_n || sk_rst_hit_q || sk_rst_hit2_q;

  a_take_free :
  assert property (@(posedge clk) disable iff (sk_off) st_take == (en_byte_valid &&
      sk_empty_or_gnt))
  else $error("fc_store_checker: a_take_free: byte taken into a full register, or not taken");

  a_ready :
  assert property (@(posedge clk) disable iff (sk_off) st_byte_ready == sk_empty_or_gnt)
  else $error("fc_store_checker: a_ready: st_byte_ready disagrees with the register state");

  a_done :
  assert property (@(posedge clk) disable iff (sk_off) {st_done, st_done_last, st_done_illegal} ==
      {sk_post, sk_post && wr_last, sk_post && wr_illegal})
  else $error("fc_store_checker: a_done: posted-write report disagrees with the write port");

  a_one_byte :
  assert property (@(posedge clk) disable iff (sk_off) sk_diff_q <= 2'd1 && wr_req == (sk_diff_q ==
      2'd1))
  else $error("fc_store_checker: a_one_byte: a byte lost or repeated in the store register");

  a_wr_held :
  assert property (@(posedge clk) disable iff (sk_off) wr_req && !wr_gnt |=> wr_req && $stable(
      {wr_addr, wr_data, wr_illegal, wr_last}
  ))
  else $error("fc_store_checker: a_wr_held: wr_req or its payload changed before the grant");

  a_take_loads :
  assert property (@(posedge clk) disable iff (sk_off) st_take |=> wr_req && {
      wr_addr, wr_data, wr_illegal, wr_last
  } == $past(
      {jc_wr_addr, en_byte, en_illegal, jc_wr_last}
  ))
  else $error("fc_store_checker: a_take_loads: the taken byte is not on the write port");

endmodule
