// fc_fetch_checker.sv: bound checker of fc_fetch's ports, written from the specification.
// It restates as concurrent SVA, for Verilator, the properties that formal/compressor proves,
// and checks as assertions what those proofs assume of the neighbouring units.
// fc_fetch_checker: one read in flight, requests held, a place for every returned word, an
// answer in the grant cycle (read latency 0) taken and leaving no read outstanding.
module fc_fetch_checker #(
    parameter integer ADDR_W = 10
) (
    input logic              clk,
    input logic              rst_n,
    input logic              jc_rd_want,
    input logic [ADDR_W-1:0] jc_rd_addr,
    input logic              fe_rd_issue,
    input logic              rd_req,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              rd_gnt,
    input logic [      15:0] rd_data,
    input logic              rd_valid,
    input logic              fe_word_valid,
    input logic [      15:0] fe_word,
    input logic              en_word_ready
);
  // A reset pulse that falls and rises between two clock edges is not seen at
  // either edge; these flops stretch it so that an attempt spanning the pulse
  // is disabled as the reset requires.
  logic        fk_rst_hit_q;
  logic        fk_rst_hit2_q;
  logic        fk_off;

  // Reads granted and not answered; words returned and not yet taken by the engine.
  logic [ 1:0] fk_out_q;
  logic [ 1:0] fk_held_q;
  logic [15:0] fk_held_word_q;
  logic        fk_post;
  logic        fk_arrive;
  logic        fk_deliver;

  assign fk_post    = rd_req && rd_gnt;
  // An answer counts for the read granted in the same cycle or for the one outstanding; a stray
  // rd_valid, with no read granted or outstanding, returns no word.
  assign fk_arrive  = rd_valid && (fk_out_q != 2'd0 || fk_post);
  assign fk_deliver = fe_word_valid && en_word_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fk_out_q  <= 2'd0;
      fk_held_q <= 2'd0;
    end else begin
      if (fk_post && !fk_arrive && (fk_out_q != 2'd3)) fk_out_q <= fk_out_q + 2'd1;
      else if (!fk_post && fk_arrive) fk_out_q <= fk_out_q - 2'd1;
      if (fk_arrive && !fk_deliver && (fk_held_q != 2'd3)) fk_held_q <= fk_held_q + 2'd1;
      else if (!fk_arrive && fk_deliver && (fk_held_q != 2'd0)) fk_held_q <= fk_held_q - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (fk_arrive && !fk_deliver) fk_held_word_q <= rd_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fk_rst_hit_q  <= 1'b1;
      fk_rst_hit2_q <= 1'b1;
    end else begin
      fk_rst_hit_q  <= 1'b0;
      fk_rst_hit2_q <= fk_rst_hit_q;
    end
  end

  assign fk_off = !rst_n || fk_rst_hit_q || fk_rst_hit2_q;

  a_rd_one_outstanding :
  assert property (@(posedge clk) disable iff (fk_off) fk_out_q <= 2'd1 && (!rd_req || fk_out_q ==
      2'd0))
  else $error("fc_fetch_checker: a_rd_one_outstanding: a second read requested or granted");

  a_issue_empty :
  assert property (@(posedge clk) disable iff (fk_off) fe_rd_issue |-> jc_rd_want && !rd_req &&
      fk_out_q == 2'd0 && fk_held_q == 2'd0)
  else $error("fc_fetch_checker: a_issue_empty: request raised with a read out or a word held");

  // The converse: with nothing requested, outstanding or held, a wanted read is issued. An
  // answer lost, or a read left counted as outstanding after its answer, fails here.
  a_issue_free :
  assert property (@(posedge clk) disable iff (fk_off) jc_rd_want && !rd_req && fk_out_q == 2'd0 &&
      fk_held_q == 2'd0 |-> fe_rd_issue)
  else $error("fc_fetch_checker: a_issue_free: no request raised with the fetch free");

  // Latency 0: the answer in the grant cycle is offered to the engine in that cycle (bypass),
  // and at the grant edge either taken or put in the buffer.
  a_grant_answer_offered :
  assert property (@(posedge clk) disable iff (fk_off) fk_post && rd_valid |-> fe_word_valid &&
      fe_word == rd_data)
  else $error("fc_fetch_checker: a_grant_answer_offered: answer in the grant cycle not offered");

  a_grant_answer_taken :
  assert property (@(posedge clk) disable iff (fk_off) fk_post && rd_valid && !en_word_ready |=>
      fe_word_valid && fe_word == $past(
      rd_data
  ))
  else $error("fc_fetch_checker: a_grant_answer_taken: answer in the grant cycle not buffered");

  a_rd_req_rise :
  assert property (@(posedge clk) disable iff (fk_off) !rd_req |=> rd_req == $past(fe_rd_issue))
  else $error("fc_fetch_checker: a_rd_req_rise: rd_req rose without fe_rd_issue, or not with it");

  a_rd_addr_load :
  assert property (@(posedge clk) disable iff (fk_off) fe_rd_issue |=> rd_addr == $past(jc_rd_addr))
  else $error("fc_fetch_checker: a_rd_addr_load: rd_addr is not the address issued");

  a_rd_req_held :
  assert property (@(posedge clk) disable iff (fk_off) rd_req && !rd_gnt |=> rd_req && $stable(
      rd_addr
  ))
  else $error("fc_fetch_checker: a_rd_req_held: rd_req or rd_addr changed before the grant");

  // Returned data always has a place: the engine or the empty buffer.
  a_word_place :
  assert property (@(posedge clk) disable iff (fk_off) fk_held_q <= 2'd1 && !(fk_arrive &&
      !en_word_ready && fk_held_q != 2'd0))
  else $error("fc_fetch_checker: a_word_place: a returned word found the buffer full");

  a_word_valid :
  assert property (@(posedge clk) disable iff (fk_off) fe_word_valid == (fk_held_q != 2'd0 ||
      fk_arrive))
  else $error("fc_fetch_checker: a_word_valid: fe_word_valid without a returned word, or lost");

  a_word_data :
  assert property (@(posedge clk) disable iff (fk_off) fe_word_valid |-> fe_word == ((fk_held_q !=
      2'd0) ? fk_held_word_q : rd_data))
  else $error("fc_fetch_checker: a_word_data: fe_word is not the word returned");

  // Port-level part of the formal stray-rd_valid proof: a stray, with no read granted or
  // outstanding, offers no new word.
  a_stray_no_word :
  assert property (@(posedge clk) disable iff (fk_off) rd_valid && fk_out_q == 2'd0 && !fk_post |->
      fe_word_valid == (fk_held_q != 2'd0))
  else $error("fc_fetch_checker: a_stray_no_word: a stray rd_valid offered a word");

endmodule
