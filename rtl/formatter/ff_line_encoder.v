// ff_line_encoder.v: frame formatter line encoder.
// NRZ-L, NRZ-M, NRZ-S, Bi-phase-L, -M and -S and RNRZ-L (IRIG 106 conventions)
// from the serial bit and its half-cell phase, into the line output register.

module ff_line_encoder (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       sr_run,
    input  wire       sr_cell_start,
    input  wire       sr_mid,
    input  wire       sr_bit,
    input  wire [2:0] sr_code,
    output wire       line_out
);

  `include "ff_defs.vh"

  reg  le_line_q;
  reg  le_cell_level;
  wire le_mid_flip_c;
  wire le_rz_en_c;
  wire le_rz_bit_c;

  // RNRZ-L: the randomizer restarts whenever the line is idle, so it starts
  // afresh with each frame sent from idle and runs on across frames that follow
  // each other; it advances only with cells sent in RNRZ-L.
  assign le_rz_en_c = sr_cell_start & (sr_code == FF_CODE_RNRZL);

  wp_randomizer u_randomizer (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(~sr_run),
      .bit_en (le_rz_en_c),
      .bit_in (sr_bit),
      .bit_out(le_rz_bit_c)
  );

  // Bi-phase-M and -S: a second transition at mid-cell for a 1 (M) or a 0 (S).
  assign le_mid_flip_c = ((sr_code == FF_CODE_BIPHM) & sr_bit)
      | ((sr_code == FF_CODE_BIPHS) & ~sr_bit);

  // The differential codes take the last level on the line as their reference:
  // the previous cell, of this frame or the one before, or the idle level.
  always @(*) begin
    case (sr_code)
      FF_CODE_NRZM:  le_cell_level = le_line_q ^ sr_bit;
      FF_CODE_NRZS:  le_cell_level = le_line_q ^ ~sr_bit;
      // Bi-phase-M and -S: a transition at the start of every cell.
      FF_CODE_BIPHM: le_cell_level = ~le_line_q;
      FF_CODE_BIPHS: le_cell_level = ~le_line_q;
      FF_CODE_RNRZL: le_cell_level = le_rz_bit_c;
      default:       le_cell_level = sr_bit;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      le_line_q <= FF_IDLE_LEVEL;
    end else if (!sr_run) begin
      le_line_q <= FF_IDLE_LEVEL;
    end else if (sr_cell_start) begin
      le_line_q <= le_cell_level;
    end else if (sr_mid & (sr_code == FF_CODE_BIPHL)) begin
      // Bi-phase-L: the second half cell is the complement of the first.
      le_line_q <= ~sr_bit;
    end else if (sr_mid & le_mid_flip_c) begin
      le_line_q <= ~le_line_q;
    end
  end

  assign line_out = le_line_q;

endmodule
