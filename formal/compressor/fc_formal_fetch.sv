// fc_formal_fetch.sv: formal harness for fc_fetch from reset, every input free, so the
// memory may answer in the grant cycle (read latency 0) or any time later. A second copy
// sees rd_valid only with a read granted or outstanding; the two must agree at every
// output, so a stray rd_valid changes nothing.
module fc_formal_fetch #(
    parameter integer ADDR_W = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire              jc_rd_want,
    input wire [ADDR_W-1:0] jc_rd_addr,
    input wire              rd_gnt,
    input wire [      15:0] rd_data,
    input wire              rd_valid,
    input wire              en_word_ready
);
  `include "fc_defs.vh"

  wire              fe_rd_issue;
  wire              rd_req;
  wire [ADDR_W-1:0] rd_addr;
  wire              fe_word_valid;
  wire [      15:0] fe_word;
  wire              fv_ref_rd_issue;
  wire              fv_ref_rd_req;
  wire [ADDR_W-1:0] fv_ref_rd_addr;
  wire              fv_ref_word_valid;
  wire [      15:0] fv_ref_word;

  // Reads granted and not yet answered, and words returned and not yet taken.
  reg  [       1:0] fv_out_q;
  reg  [       1:0] fv_held_q;
  reg  [      15:0] fv_held_word_q;
  wire              fv_post;
  wire              fv_arrive;
  wire              fv_deliver;

  assign fv_post    = rd_req && rd_gnt;
  // An answer counts for the read granted in the same cycle or for the one outstanding.
  assign fv_arrive  = rd_valid && (fv_out_q != 2'd0 || fv_post);
  assign fv_deliver = fe_word_valid && en_word_ready;

  fc_fetch #(
      .ADDR_W(ADDR_W)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .jc_rd_want   (jc_rd_want),
      .jc_rd_addr   (jc_rd_addr),
      .fe_rd_issue  (fe_rd_issue),
      .rd_req       (rd_req),
      .rd_addr      (rd_addr),
      .rd_gnt       (rd_gnt),
      .rd_data      (rd_data),
      .rd_valid     (rd_valid),
      .fe_word_valid(fe_word_valid),
      .fe_word      (fe_word),
      .en_word_ready(en_word_ready)
  );

  fc_fetch #(
      .ADDR_W(ADDR_W)
  ) u_fetch_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .jc_rd_want   (jc_rd_want),
      .jc_rd_addr   (jc_rd_addr),
      .fe_rd_issue  (fv_ref_rd_issue),
      .rd_req       (fv_ref_rd_req),
      .rd_addr      (fv_ref_rd_addr),
      .rd_gnt       (rd_gnt),
      .rd_data      (rd_data),
      .rd_valid     (fv_arrive),
      .fe_word_valid(fv_ref_word_valid),
      .fe_word      (fv_ref_word),
      .en_word_ready(en_word_ready)
  );

  initial assume (!rst_n);

  reg fv_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_out_q  <= 2'd0;
      fv_held_q <= 2'd0;
      fv_up_q   <= 1'b0;
    end else begin
      fv_up_q <= 1'b1;
      if (fv_post && !fv_arrive && fv_out_q != 2'd3) fv_out_q <= fv_out_q + 2'd1;
      else if (!fv_post && fv_arrive) fv_out_q <= fv_out_q - 2'd1;
      if (fv_arrive && !fv_deliver && fv_held_q != 2'd3) fv_held_q <= fv_held_q + 2'd1;
      else if (!fv_arrive && fv_deliver && fv_held_q != 2'd0) fv_held_q <= fv_held_q - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (fv_arrive && !fv_deliver) fv_held_word_q <= rd_data;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_stray_buffered : cover (rd_valid && fv_out_q == 2'd0 && fv_held_q == 2'd1);
      c_stray_req_waiting : cover (rd_valid && rd_req && !rd_gnt);
      c_bypass : cover (fv_arrive && en_word_ready);
      c_buffered : cover (fv_arrive && !en_word_ready);
      c_grant_answer_bypass : cover (fv_post && rd_valid && en_word_ready);
      c_grant_answer_buffered : cover (fv_post && rd_valid && !en_word_ready);
      c_later_answer : cover (fv_out_q == 2'd1 && rd_valid);
    end
    if (rst_n) begin
      a_rd_one_outstanding : assert ((fv_out_q <= 2'd1) && (!rd_req || (fv_out_q == 2'd0)));
      a_issue_empty :
      assert (!fe_rd_issue || (jc_rd_want && !rd_req && fv_out_q == 2'd0 && fv_held_q == 2'd0));
      // The converse: a read answered, in its grant cycle or later, leaves the fetch free.
      a_issue_free :
      assert (!(jc_rd_want && !rd_req && fv_out_q == 2'd0 && fv_held_q == 2'd0) || fe_rd_issue);
      // Latency 0: the answer is offered to the engine in the grant cycle.
      a_grant_answer_offered :
      assert (!(fv_post && rd_valid) || (fe_word_valid && fe_word == rd_data));
      // Returned data always has a place: the engine or the empty buffer.
      a_word_place :
      assert ((fv_held_q <= 2'd1) && !(fv_arrive && !en_word_ready && fv_held_q != 2'd0));
      a_word_valid : assert (fe_word_valid == (fv_held_q != 2'd0 || fv_arrive));
      a_word_data :
      assert (!fe_word_valid || (fe_word == ((fv_held_q != 2'd0) ? fv_held_word_q : rd_data)));
      a_stray_ignored :
      assert ({fe_rd_issue, rd_req, rd_addr, fe_word_valid} ==
              {fv_ref_rd_issue, fv_ref_rd_req, fv_ref_rd_addr, fv_ref_word_valid} &&
              (!fe_word_valid || fe_word == fv_ref_word));
    end
    if (rst_n && fv_up_q) begin
      a_rd_req_held : assert (!$past(rd_req && !rd_gnt) || rd_req);
      a_rd_addr_stable : assert (!$past(rd_req && !rd_gnt) || (rd_addr == $past(rd_addr)));
      a_rd_req_rise :
      assert ($past(rd_req) || !rd_req || ($past(fe_rd_issue) && rd_addr == $past(jc_rd_addr)));
      // Under backpressure the answer of the grant cycle waits in the buffer.
      a_grant_answer_taken :
      assert (!$past(
          fv_post && rd_valid && !en_word_ready
      ) || (fe_word_valid && fe_word == $past(
          rd_data
      )));
    end
  end

endmodule
