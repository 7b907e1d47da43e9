// fx_port_checker.sv: bound checker for the fast_expander ports, written from the specification
// ("Flow control and ordering", "Reset", "Decode of every code", "Checkers"). It counts beats in
// and out from the ports alone and keeps last, tag, mode and the tables' value and step of the
// beats inside. The sender's hold rule is reported with $warning and counted, never assumed: the
// block must take whatever is on the port at its edge.
module fx_port_checker #(
    parameter integer TAG_W = 8
) (
    input logic             clk,
    input logic             rst_n,
    // The block's internal reset, from its synchronizer.
    input logic             rs_rst_n,
    input logic             code_valid,
    input logic             code_ready,
    input logic [      7:0] code_byte,
    input logic [      1:0] code_mode,
    input logic             code_last,
    input logic [TAG_W-1:0] code_tag,
    input logic             rule_mid,
    input logic             count_valid,
    input logic             count_ready,
    input logic [     15:0] count_value,
    input logic [      3:0] count_step,
    input logic             count_error,
    input logic             count_last,
    input logic [TAG_W-1:0] count_tag
);
  // Beats inside at most: the output register and the two entries of the skid buffer.
  localparam logic [2:0] MAX_INSIDE = 3'd3;
  localparam integer ORDER_DEPTH = 4;
  localparam logic [1:0] MODE_RSVD = 2'd3;
  localparam integer INFO_W = TAG_W + 2;
  localparam integer CNT_W = 32;

  // {base, step, mantissa width} of a code, from the specification's decode tables, typed in
  // again here (the formal harness fx_formal_value has the same table).
  function automatic [23:0] pc_row;
    input [1:0] mode;
    input [7:0] code;
    begin
      case (mode)
        2'd0: begin
          if (code >= 8'hC0) pc_row = {16'd8192, 4'd7, 4'd6};
          else if (code >= 8'hA0) pc_row = {16'd4096, 4'd7, 4'd5};
          else if (code >= 8'h80) pc_row = {16'd2048, 4'd6, 4'd5};
          else if (code >= 8'h60) pc_row = {16'd1024, 4'd5, 4'd5};
          else if (code >= 8'h50) pc_row = {16'd512, 4'd5, 4'd4};
          else if (code >= 8'h40) pc_row = {16'd256, 4'd4, 4'd4};
          else if (code >= 8'h30) pc_row = {16'd128, 4'd3, 4'd4};
          else if (code >= 8'h20) pc_row = {16'd64, 4'd2, 4'd4};
          else if (code >= 8'h18) pc_row = {16'd32, 4'd2, 4'd3};
          else if (code >= 8'h10) pc_row = {16'd16, 4'd1, 4'd3};
          else if (code >= 8'h08) pc_row = {16'd8, 4'd0, 4'd3};
          else pc_row = {16'd0, 4'd0, 4'd3};
        end
        2'd1: begin
          if (code >= 8'hE0) pc_row = {16'd32768, 4'd10, 4'd5};
          else if (code >= 8'hC0) pc_row = {16'd16384, 4'd9, 4'd5};
          else if (code >= 8'hA0) pc_row = {16'd8192, 4'd8, 4'd5};
          else if (code >= 8'h80) pc_row = {16'd4096, 4'd7, 4'd5};
          else if (code >= 8'h70) pc_row = {16'd2048, 4'd7, 4'd4};
          else if (code >= 8'h60) pc_row = {16'd1024, 4'd6, 4'd4};
          else if (code >= 8'h50) pc_row = {16'd512, 4'd5, 4'd4};
          else if (code >= 8'h40) pc_row = {16'd256, 4'd4, 4'd4};
          else if (code >= 8'h30) pc_row = {16'd128, 4'd3, 4'd4};
          else if (code >= 8'h20) pc_row = {16'd64, 4'd2, 4'd4};
          else if (code >= 8'h18) pc_row = {16'd32, 4'd2, 4'd3};
          else if (code >= 8'h10) pc_row = {16'd16, 4'd1, 4'd3};
          else if (code >= 8'h08) pc_row = {16'd8, 4'd0, 4'd3};
          else pc_row = {16'd0, 4'd0, 4'd3};
        end
        2'd2: begin
          if (code >= 8'hE0) pc_row = {16'd16384, 4'd9, 4'd5};
          else if (code >= 8'hC0) pc_row = {16'd8192, 4'd8, 4'd5};
          else if (code >= 8'hA0) pc_row = {16'd4096, 4'd7, 4'd5};
          else if (code >= 8'h80) pc_row = {16'd2048, 4'd6, 4'd5};
          else if (code >= 8'h60) pc_row = {16'd1024, 4'd5, 4'd5};
          else if (code >= 8'h40) pc_row = {16'd512, 4'd4, 4'd5};
          else if (code >= 8'h20) pc_row = {16'd256, 4'd3, 4'd5};
          else pc_row = {16'd0, 4'd3, 4'd5};
        end
        default: pc_row = {16'd0, 4'd0, 4'd0};
      endcase
    end
  endfunction

  // Expected {value, step}: the mantissa is the low w bits of the code.
  function automatic [19:0] pc_expect;
    input [1:0] mode;
    input [7:0] code;
    input mid;
    reg [23:0] row;
    reg [15:0] mant;
    reg [15:0] half;
    begin
      row  = pc_row(mode, code);
      mant = {8'd0, code} & ((16'd1 << row[3:0]) - 16'd1);
      half = (mid && row[7:4] != 4'd0) ? (16'd1 << (row[7:4] - 4'd1)) : 16'd0;
      if (mode == 2'd3) pc_expect = 20'd0;
      else pc_expect = {row[23:8] + (mant << row[7:4]) + half, row[7:4]};
    end
  endfunction

  logic                pc_take;
  logic                pc_give;
  // Beats accepted less beats delivered since reset; wide enough to show an overflow.
  logic [         2:0] pc_inside_q;
  // {last, reserved, tag} of the beats inside, oldest at pc_rd_q.
  logic [  INFO_W-1:0] pc_info_q               [0:ORDER_DEPTH-1];
  logic [         1:0] pc_rd_q;
  logic [         1:0] pc_wr_q;
  logic [  INFO_W-1:0] pc_oldest;
  // {value, step} the decode tables give each beat inside, oldest at pc_rd_q.
  logic [        19:0] pc_expect_q             [0:ORDER_DEPTH-1];
  logic                pc_take_prev_q;
  // High from the first edge after the internal reset releases: code_ready is judged from there.
  logic                pc_armed_q;
  // A reset pulse between two edges is seen at neither; this flop stretches it to the next edge.
  logic                pc_rst_hit_q;
  logic                pc_off;
  logic                pc_offer_wait_q;
  logic [TAG_W+11-1:0] pc_offer_q;
  logic [TAG_W+11-1:0] pc_offer;
  logic [   CNT_W-1:0] pc_offer_unstable_cnt_q;
  // Declared with a value so that the first clock edge of a run is not checked against flops
  // the reset has not reached yet.
  logic                pc_started_q = 1'b0;

  assign pc_take   = code_valid && code_ready;
  assign pc_give   = count_valid && count_ready;
  assign pc_oldest = pc_info_q[pc_rd_q];
  assign pc_offer  = {code_byte, code_mode, code_last, code_tag};
  assign pc_off    = !rst_n || !rs_rst_n || pc_rst_hit_q;

  always @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      pc_inside_q    <= 3'd0;
      pc_rd_q        <= 2'd0;
      pc_wr_q        <= 2'd0;
      pc_take_prev_q <= 1'b0;
      pc_armed_q     <= 1'b0;
    end else begin
      pc_armed_q     <= 1'b1;
      pc_take_prev_q <= pc_take;
      if (pc_take && !pc_give && pc_inside_q != 3'd7) pc_inside_q <= pc_inside_q + 3'd1;
      if (!pc_take && pc_give && pc_inside_q != 3'd0) pc_inside_q <= pc_inside_q - 3'd1;
      if (pc_take) pc_wr_q <= pc_wr_q + 2'd1;
      if (pc_give) pc_rd_q <= pc_rd_q + 2'd1;
    end
  end

  // Order entries are read only below pc_inside_q, so they need no reset.
  always @(posedge clk) begin
    if (rs_rst_n && pc_take) pc_info_q[pc_wr_q] <= {code_last, code_mode == MODE_RSVD, code_tag};
    if (rs_rst_n && pc_take) pc_expect_q[pc_wr_q] <= pc_expect(code_mode, code_byte, rule_mid);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_rst_hit_q            <= 1'b1;
      pc_offer_wait_q         <= 1'b0;
      pc_offer_q              <= '0;
      pc_offer_unstable_cnt_q <= '0;
    end else begin
      pc_rst_hit_q <= 1'b0;
      if (rs_rst_n && pc_offer_wait_q && (!code_valid || pc_offer != pc_offer_q)) begin
        pc_offer_unstable_cnt_q <= pc_offer_unstable_cnt_q + 1'b1;
        // The first few are printed; the rest are counted and summed up at the end.
        if (pc_offer_unstable_cnt_q < 4)
          $warning("fx_port_checker: code beat withdrawn or changed before code_ready (reported)");
      end
      pc_offer_wait_q <= rs_rst_n && code_valid && !code_ready;
      pc_offer_q      <= pc_offer;
    end
  end

  always @(posedge clk) begin
    pc_started_q <= 1'b1;
  end

  a_out_held :
  assert property (@(posedge clk) disable iff (pc_off) count_valid && !count_ready |=>
      count_valid && $stable(
      {count_value, count_step, count_error, count_last, count_tag}
  ))
  else $error("fx_port_checker: a_out_held: count beat dropped or changed before count_ready");

  a_inside_max :
  assert property (@(posedge clk) disable iff (pc_off) pc_inside_q <= MAX_INSIDE)
  else $error("fx_port_checker: a_inside_max: more than three beats accepted and not delivered");

  a_no_output_without_input :
  assert property (@(posedge clk) disable iff (pc_off) count_valid |-> pc_inside_q != 3'd0)
  else $error("fx_port_checker: a_no_output_without_input: count_valid with no beat inside");

  a_order :
  assert property (@(posedge clk) disable iff (pc_off) pc_give |->
      count_last == pc_oldest[INFO_W-1] && count_tag == pc_oldest[TAG_W-1:0] &&
      count_error == pc_oldest[TAG_W])
  else $error("fx_port_checker: a_order: last, tag or error differ from the oldest beat inside");

  a_value :
  assert property (@(posedge clk) disable iff (pc_off) pc_give |->
      {count_value, count_step} == pc_expect_q[pc_rd_q])
  else $error("fx_port_checker: a_value: value or step differ from the decode tables");

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (pc_off) pc_give && count_error |->
      count_value == 16'd0 && count_step == 4'd0)
  else $error("fx_port_checker: a_reserved_zero: reserved-mode beat with a value or step");

  a_ready :
  assert property (@(posedge clk) disable iff (pc_off) pc_armed_q |->
      code_ready == (pc_inside_q < MAX_INSIDE))
  else $error("fx_port_checker: a_ready: code_ready not high exactly below three beats inside");

  // count_valid low only when empty or when the only beat came in at the edge before.
  a_no_bubble :
  assert property (@(posedge clk) disable iff (pc_off) !count_valid |->
      pc_inside_q == 3'd0 || (pc_inside_q == 3'd1 && pc_take_prev_q))
  else $error("fx_port_checker: a_no_bubble: count_valid low with a beat ready to leave");

  a_reset_values :
  assert property (@(posedge clk) !rs_rst_n && pc_started_q |-> !code_ready && !count_valid &&
      count_value == 16'd0 && count_step == 4'd0 && !count_error && !count_last &&
      count_tag == '0)
  else
    $error("fx_port_checker: a_reset_values: an output is not 0 while the internal reset is low");

  // A two-state simulator never sees X; the check stands for four-state tools.
  a_known :
  assert property (@(posedge clk) disable iff (pc_off) !$isunknown(
      {code_ready, count_valid, count_value, count_step, count_error, count_last, count_tag}
  ))
  else $error("fx_port_checker: a_known: X on an output after reset");

  final begin
    if (pc_offer_unstable_cnt_q != 0)
      $display(
          "fx_port_checker: %0d code beats withdrawn or changed before ready reported",
          pc_offer_unstable_cnt_q
      );
  end

endmodule
