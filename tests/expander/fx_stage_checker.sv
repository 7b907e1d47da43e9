// fx_stage_checker.sv: bound checker between the two stages of the FAST expander, on the ports
// of fx_place, written from the specification ("Datapath", "Unit interfaces", "Checkers").
module fx_stage_checker #(
    parameter integer TAG_W = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             fx_valid_s1,
    input logic [      3:0] fx_msl_s1,
    input logic [      1:0] fx_pair_s1,
    input logic             fx_lead_s1,
    input logic [      5:0] fx_mant_s1,
    input logic             fx_mid_s1,
    input logic             fx_error_s1,
    input logic             fx_last_s1,
    input logic [TAG_W-1:0] fx_tag_s1,
    input logic             fx_ready_s2,
    input logic             count_valid,
    input logic             count_ready,
    input logic [      3:0] count_step
);
  localparam logic [3:0] STEP_MAX = 4'd10;

  logic       sc_rst_hit_q;
  logic       sc_off;
  // This unit's reset comes from the synchronizer's flops, which hold power-up values until the
  // first clock edge applies the reset; declared with a value so that edge is not judged.
  logic       sc_started_q = 1'b0;
  logic [3:0] sc_width;
  logic       sc_row_ok;

  // Mantissa width of the pair code: 11 six bits, 10 five, 01 four, 00 three.
  assign sc_width = 4'd3 + {2'b00, fx_pair_s1};

  // The (row, width) pairs of the decode tables of all modes: width 6 at row 13, width 5 at
  // rows 8 to 15, width 4 at rows 6 to 11, width 3 at rows 3 to 5. The implied leading one is
  // absent only in the linear bands (row 3 width 3 in 14->8 and 16->8, row 8 width 5 in 12->8).
  always @* begin
    case (fx_pair_s1)
      2'b11: sc_row_ok = fx_msl_s1 == 4'd13 && fx_lead_s1;
      2'b10: sc_row_ok = fx_msl_s1 >= 4'd8 && (fx_lead_s1 || fx_msl_s1 == 4'd8);
      2'b01: sc_row_ok = fx_msl_s1 >= 4'd6 && fx_msl_s1 <= 4'd11 && fx_lead_s1;
      default:
      sc_row_ok = fx_msl_s1 >= 4'd3 && fx_msl_s1 <= 4'd5 && (fx_lead_s1 || fx_msl_s1 == 4'd3);
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sc_rst_hit_q <= 1'b1;
    else sc_rst_hit_q <= 1'b0;
  end

  always @(posedge clk) begin
    sc_started_q <= 1'b1;
  end

  assign sc_off = !rst_n || sc_rst_hit_q || !sc_started_q;

  a_s1_held :
  assert property (@(posedge clk) disable iff (sc_off) fx_valid_s1 && !fx_ready_s2 |=>
      fx_valid_s1 && $stable(
      {fx_msl_s1, fx_pair_s1, fx_lead_s1, fx_mant_s1, fx_mid_s1, fx_error_s1, fx_last_s1, fx_tag_s1}
  ))
  else $error("fx_stage_checker: a_s1_held: stage-1 beat dropped or changed before fx_ready_s2");

  a_ready_s2 :
  assert property (@(posedge clk) fx_ready_s2 == (!count_valid || count_ready))
  else $error("fx_stage_checker: a_ready_s2: fx_ready_s2 is not ~count_valid | count_ready");

  a_row :
  assert property (@(posedge clk) disable iff (sc_off) fx_valid_s1 && !fx_error_s1 |->
      sc_row_ok && fx_msl_s1 >= sc_width)
  else $error("fx_stage_checker: a_row: row and mantissa width are no row of the decode tables");

  // In mode 3 the row fields are 0.
  a_reserved_row :
  assert property (@(posedge clk) disable iff (sc_off) fx_valid_s1 && fx_error_s1 |->
      fx_msl_s1 == 4'd0 && fx_pair_s1 == 2'b00 && !fx_lead_s1)
  else $error("fx_stage_checker: a_reserved_row: reserved-mode beat with row fields set");

  // Judged out of reset only: before the first reset the flops hold whatever power-up gave them.
  a_step_max :
  assert property (@(posedge clk) disable iff (sc_off) count_step <= STEP_MAX)
  else $error("fx_stage_checker: a_step_max: count_step above 10");

endmodule
