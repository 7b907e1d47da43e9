// fc_formal_store.sv: formal harness for fc_store from reset, every input free.
// The harness counts bytes taken and writes posted at the unit's ports.
module fc_formal_store #(
    parameter integer ADDR_W = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire              en_byte_valid,
    input wire [       7:0] en_byte,
    input wire              en_illegal,
    input wire [ADDR_W-1:0] jc_wr_addr,
    input wire              jc_wr_last,
    input wire              wr_gnt
);
  `include "fc_defs.vh"

  wire              st_byte_ready;
  wire              st_take;
  wire              wr_req;
  wire [ADDR_W-1:0] wr_addr;
  wire [       7:0] wr_data;
  wire              wr_illegal;
  wire              wr_last;
  wire              st_done;
  wire              st_done_last;
  wire              st_done_illegal;

  fc_store #(
      .ADDR_W(ADDR_W)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .en_byte_valid  (en_byte_valid),
      .en_byte        (en_byte),
      .en_illegal     (en_illegal),
      .jc_wr_addr     (jc_wr_addr),
      .jc_wr_last     (jc_wr_last),
      .st_byte_ready  (st_byte_ready),
      .st_take        (st_take),
      .wr_req         (wr_req),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .wr_illegal     (wr_illegal),
      .wr_last        (wr_last),
      .wr_gnt         (wr_gnt),
      .st_done        (st_done),
      .st_done_last   (st_done_last),
      .st_done_illegal(st_done_illegal)
  );

  // Bytes taken less writes posted.
  reg  [1:0] fv_diff_q;
  reg        fv_up_q;
  wire       fv_post;
  wire       fv_empty_or_gnt;

  assign fv_post         = wr_req && wr_gnt;
  assign fv_empty_or_gnt = !wr_req || wr_gnt;

  initial assume (!rst_n);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_diff_q <= 2'd0;
      fv_up_q   <= 1'b0;
    end else begin
      fv_up_q <= 1'b1;
      if (st_take && !fv_post && fv_diff_q != 2'd3) fv_diff_q <= fv_diff_q + 2'd1;
      else if (!st_take && fv_post && fv_diff_q != 2'd0) fv_diff_q <= fv_diff_q - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_take_at_grant : cover (st_take && fv_post);
      c_held_off : cover (en_byte_valid && wr_req && !wr_gnt);
    end
    if (rst_n) begin
      // A byte is taken exactly when one is offered and the register is empty or granted.
      a_take_free : assert (st_take == (en_byte_valid && fv_empty_or_gnt));
      a_ready : assert (st_byte_ready == fv_empty_or_gnt);
      a_done :
      assert ({st_done, st_done_last, st_done_illegal} == {
              fv_post, fv_post && wr_last, fv_post && wr_illegal});
      // One byte in the register at most, and wr_req exactly while it holds one.
      a_one_byte : assert ((fv_diff_q <= 2'd1) && (wr_req == (fv_diff_q == 2'd1)));
    end
    if (rst_n && fv_up_q) begin
      a_wr_req_held : assert (!$past(wr_req && !wr_gnt) || wr_req);
      a_wr_payload_stable :
      assert (!$past(
          wr_req && !wr_gnt
      ) || ({wr_addr, wr_data, wr_illegal, wr_last} == $past(
          {wr_addr, wr_data, wr_illegal, wr_last}
      )));
      a_take_loads :
      assert (!$past(
          st_take
      ) || (wr_req && {wr_addr, wr_data, wr_illegal, wr_last} == $past(
          {jc_wr_addr, en_byte, en_illegal, jc_wr_last}
      )));
    end
  end

endmodule
