// ff_line_encoder.v: frame formatter line encoder.
// NRZ-L, NRZ-M, NRZ-S and Bi-phase-L (IRIG 106 conventions) from the serial
// bit and its half-cell phase, into the line output register.

module ff_line_encoder (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       sr_run,
    input  wire       sr_cell_start,
    input  wire       sr_mid,
    input  wire       sr_bit,
    input  wire [1:0] sr_code,
    output wire       line_out
);

  `include "ff_defs.vh"

  reg le_line_q;
  reg le_cell_level;

  // The differential codes take the last level on the line as their reference:
  // the previous cell, of this frame or the one before, or the idle level.
  always @(*) begin
    case (sr_code)
      FF_CODE_NRZM: le_cell_level = le_line_q ^ sr_bit;
      FF_CODE_NRZS: le_cell_level = le_line_q ^ ~sr_bit;
      default:      le_cell_level = sr_bit;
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
    end
  end

  assign line_out = le_line_q;

endmodule
