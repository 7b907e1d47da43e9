// fx_port_checker.sv: bound checker for the fast_expander ports, written from the specification
// ("Flow control and ordering", "Reset", "Checkers"). It counts beats in and out from the ports
// alone and keeps last, tag and mode of the beats inside. The sender's hold rule is reported with
// $warning and counted, never assumed: the block must take whatever is on the port at its edge.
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

  logic                pc_take;
  logic                pc_give;
  // Beats accepted less beats delivered since reset; wide enough to show an overflow.
  logic [         2:0] pc_inside_q;
  // {last, reserved, tag} of the beats inside, oldest at pc_rd_q.
  logic [  INFO_W-1:0] pc_info_q               [0:ORDER_DEPTH-1];
  logic [         1:0] pc_rd_q;
  logic [         1:0] pc_wr_q;
  logic [  INFO_W-1:0] pc_oldest;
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
