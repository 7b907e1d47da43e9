// ff_serializer.v: frame formatter serializer.
// A word register loaded one word ahead feeds an 8-bit shift register, MSB
// first; a phase counter times each cell to the frame's bit period and drives
// the bit clock and bit strobe.

module ff_serializer (
    input  wire        clk,
    input  wire        rst_n,
    // Next word and the committed frame's cell settings, from the sequencer
    input  wire        sq_word_load,
    input  wire [ 7:0] sq_word,
    input  wire        sq_word_first,
    input  wire [15:0] sq_period_m,
    input  wire [ 2:0] sq_line_code,
    // To the sequencer
    output wire        sr_take,
    output wire        sr_run,
    output wire        sr_begin,
    output wire        sr_end,
    // To the line encoder
    output wire        sr_cell_start,
    output wire        sr_mid,
    output wire        sr_bit,
    output wire [ 2:0] sr_code,
    // Serial timing outputs
    output wire        bit_clk,
    output wire        bit_strobe
);

  `include "ff_defs.vh"

  // Cell timing of the word in the shift register
  reg                     sr_run_q;
  reg  [ FF_PERIOD_W-1:0] sr_phase_q;
  reg  [FF_BIT_IDX_W-1:0] sr_bit_idx_q;
  reg  [ FF_PERIOD_W-1:0] sr_period_m_q;
  reg  [ FF_PERIOD_W-1:0] sr_half_q;
  reg  [   FF_CODE_W-1:0] sr_code_q;
  // Word register and shift register; read only while full or running.
  reg                     sr_word_full_q;
  reg                     sr_word_first_q;
  reg  [   FF_WORD_W-1:0] sr_word_q;
  reg  [   FF_WORD_W-1:0] sr_shift_q;
  // Registered outputs
  reg                     sr_begin_q;
  reg                     sr_end_q;
  reg                     sr_bit_clk_q;
  reg                     sr_bit_strobe_q;

  wire                    sr_cell_end;
  wire                    sr_word_end;
  wire                    sr_take_now;
  wire [ FF_PERIOD_W-1:0] sr_half_d;

  assign sr_cell_end = sr_run_q & (sr_phase_q == sr_period_m_q);
  assign sr_word_end = sr_cell_end & (sr_bit_idx_q == {FF_BIT_IDX_W{1'b1}});
  // The shift register takes the word register at the end of the last cell of
  // its word, or at once when idle.
  assign sr_take_now = sr_word_full_q & (~sr_run_q | sr_word_end);
  // H = floor(P/2) = floor((P - 1 + 1) / 2), at most 32,768.
  assign sr_half_d   = {1'b0, sq_period_m[FF_PERIOD_W-1:1]}
      + {{(FF_PERIOD_W - 1) {1'b0}}, sq_period_m[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_run_q      <= 1'b0;
      sr_phase_q    <= {FF_PERIOD_W{1'b0}};
      sr_bit_idx_q  <= {FF_BIT_IDX_W{1'b0}};
      sr_period_m_q <= {FF_PERIOD_W{1'b0}};
      sr_half_q     <= {FF_PERIOD_W{1'b0}};
      sr_code_q     <= FF_CODE_NRZL;
    end else if (sr_take_now) begin
      sr_run_q     <= 1'b1;
      sr_phase_q   <= {FF_PERIOD_W{1'b0}};
      sr_bit_idx_q <= {FF_BIT_IDX_W{1'b0}};
      // A frame's settings change with its first word, at its first cell.
      if (sr_word_first_q) begin
        sr_period_m_q <= sq_period_m;
        sr_half_q     <= sr_half_d;
        sr_code_q     <= sq_line_code;
      end
    end else if (sr_word_end) begin
      sr_run_q <= 1'b0;
    end else if (sr_cell_end) begin
      sr_phase_q   <= {FF_PERIOD_W{1'b0}};
      sr_bit_idx_q <= sr_bit_idx_q + 3'd1;
    end else if (sr_run_q) begin
      sr_phase_q <= sr_phase_q + 16'd1;
    end
  end

  always @(posedge clk) begin
    if (sr_take_now) begin
      sr_shift_q <= sr_word_q;
    end else if (sr_cell_end) begin
      sr_shift_q <= {sr_shift_q[FF_WORD_W-2:0], 1'b0};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_word_full_q  <= 1'b0;
      sr_word_first_q <= 1'b0;
    end else if (sq_word_load) begin
      sr_word_full_q  <= 1'b1;
      sr_word_first_q <= sq_word_first;
    end else if (sr_take_now) begin
      sr_word_full_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sq_word_load) begin
      sr_word_q <= sq_word;
    end
  end

  // The outputs are loaded from this cycle's phase, as the line encoder's
  // register is, so the three serial outputs line up.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_begin_q      <= 1'b0;
      sr_end_q        <= 1'b0;
      sr_bit_clk_q    <= 1'b0;
      sr_bit_strobe_q <= 1'b0;
    end else begin
      sr_begin_q      <= sr_take_now & sr_word_first_q;
      // A frame ends where its last word ends and no word of the same frame follows.
      sr_end_q        <= sr_word_end & (~sr_word_full_q | sr_word_first_q);
      sr_bit_strobe_q <= sr_cell_start;
      if (~sr_run_q | sr_cell_start) begin
        sr_bit_clk_q <= 1'b0;
      end else if (sr_mid) begin
        sr_bit_clk_q <= 1'b1;
      end
    end
  end

  assign sr_cell_start = sr_run_q & (sr_phase_q == {FF_PERIOD_W{1'b0}});
  assign sr_mid        = sr_run_q & (sr_phase_q == sr_half_q);
  assign sr_bit        = sr_shift_q[FF_WORD_W-1];
  assign sr_code       = sr_code_q;
  assign sr_take       = sr_take_now;
  assign sr_run        = sr_run_q;
  assign sr_begin      = sr_begin_q;
  assign sr_end        = sr_end_q;
  assign bit_clk       = sr_bit_clk_q;
  assign bit_strobe    = sr_bit_strobe_q;

endmodule
