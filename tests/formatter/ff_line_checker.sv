// ff_line_checker.sv: bound checker of the fast_frame_formatter line outputs, written from the
// specification's cell timing: a strobe exactly every P clocks while frames are sent, the bit
// clock low for floor(P/2) clocks of each cell, line edges only where the line code allows
// them, and all three low while idle. P and the code of a frame are taken when its first word
// enters the shift register. Verilator builds only.
module ff_line_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        line_out,
    input logic        bit_clk,
    input logic        bit_strobe,
    input logic        frame_start,
    input logic        sr_begin,
    input logic [15:0] sq_period_m,
    input logic [ 2:0] sr_code
);
  `include "ff_defs.vh"

  // Low at the first edge only: declared with a value, so that flops which the reset has not
  // reached yet (random initial state) are not checked there.
  logic lc_armed_q = 1'b0;
  logic lc_off;

  always @(posedge clk) lc_armed_q <= 1'b1;
  assign lc_off = !rst_n || !lc_armed_q;


  // Period and code of the frame about to start, of the cell in the previous clock.
  logic [16:0] lc_next_per_q;
  logic [ 2:0] lc_next_code_q;
  logic [16:0] lc_per_q;
  logic [ 2:0] lc_code_q;
  logic [16:0] lc_ph_q;
  logic        lc_run_q;
  logic        lc_line_q;
  // This clock: inside a cell, its phase, its period and code.
  logic        lc_in_cell;
  logic [16:0] lc_phase;
  logic [16:0] lc_per;
  logic [ 2:0] lc_code;
  logic        lc_biphase;

  assign lc_in_cell = bit_strobe || (lc_run_q && lc_ph_q + 17'd1 < lc_per_q);
  assign lc_phase = bit_strobe ? 17'd0 : lc_ph_q + 17'd1;
  assign lc_per = (bit_strobe && frame_start) ? lc_next_per_q : lc_per_q;
  assign lc_code = (bit_strobe && frame_start) ? lc_next_code_q : lc_code_q;
  assign lc_biphase = lc_code == FF_CODE_BIPHL || lc_code == FF_CODE_BIPHM ||
      lc_code == FF_CODE_BIPHS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_next_per_q  <= 17'd2;
      lc_next_code_q <= 3'd0;
      lc_per_q       <= 17'd2;
      lc_code_q      <= 3'd0;
      lc_ph_q        <= 17'd0;
      lc_run_q       <= 1'b0;
      lc_line_q      <= 1'b0;
    end else begin
      if (sr_begin) begin
        lc_next_per_q  <= {1'b0, sq_period_m} + 17'd1;
        lc_next_code_q <= sr_code;
      end
      lc_per_q  <= lc_per;
      lc_code_q <= lc_code;
      lc_ph_q   <= lc_phase;
      lc_run_q  <= lc_in_cell;
      lc_line_q <= line_out;
    end
  end

  a_no_early_strobe :
  assert property (@(posedge clk) disable iff (lc_off) lc_run_q && lc_ph_q + 17'd1 < lc_per_q |->
      !bit_strobe)
  else $error("ff_line_checker: a_no_early_strobe: bit_strobe before P clocks of the cell");

  // After the last clock of a cell the next cell starts, or the line idles at the frame end.
  a_strobe_due :
  assert property (@(posedge clk) disable iff (lc_off) lc_run_q && lc_ph_q + 17'd1 == lc_per_q |->
      bit_strobe || (!frame_start && !line_out && !bit_clk))
  else $error("ff_line_checker: a_strobe_due: no bit_strobe P clocks after the last");

  // A run of cells starts only with a frame; a gap inside a frame would restart without one.
  a_run_starts_frame :
  assert property (@(posedge clk) disable iff (lc_off) bit_strobe && !lc_run_q |-> frame_start)
  else $error("ff_line_checker: a_run_starts_frame: cells after idle without frame_start");

  a_frame_start_strobe :
  assert property (@(posedge clk) disable iff (lc_off) frame_start |-> bit_strobe)
  else $error("ff_line_checker: a_frame_start_strobe: frame_start without bit_strobe");

  a_bit_clk :
  assert property (@(posedge clk) disable iff (lc_off) lc_in_cell |-> bit_clk == (lc_phase >= (
      lc_per >> 1)))
  else $error("ff_line_checker: a_bit_clk: bit_clk not low for floor(P/2) clocks, then high");

  a_line_edges :
  assert property (@(posedge clk) disable iff (lc_off) lc_in_cell && !bit_strobe &&
      line_out != lc_line_q |-> lc_biphase && lc_phase == (lc_per >> 1))
  else $error("ff_line_checker: a_line_edges: line_out changed inside a cell");

  a_idle_low :
  assert property (@(posedge clk) disable iff (lc_off) !lc_in_cell |-> !line_out && !bit_clk &&
      !bit_strobe && !frame_start)
  else $error("ff_line_checker: a_idle_low: line, bit clock or strobe high while idle");

  a_biphase_even :
  assert property (@(posedge clk) disable iff (lc_off) lc_in_cell && lc_biphase |-> !lc_per[0])
  else $error("ff_line_checker: a_biphase_even: Bi-phase cell of odd length");

  // Bi-phase-M and -S: a transition at the start of every cell, from idle too.
  a_mark_space_edge :
  assert property (@(posedge clk) disable iff (lc_off) bit_strobe &&
      (lc_code == FF_CODE_BIPHM || lc_code == FF_CODE_BIPHS) |-> line_out != lc_line_q)
  else $error("ff_line_checker: a_mark_space_edge: no transition at a Bi-phase-M or -S cell start");

endmodule
