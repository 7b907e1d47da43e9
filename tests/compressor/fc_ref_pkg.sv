// fc_ref_pkg.sv: table reference model of the FAST compression maps (14->8, 16->8, 12->8 BBF).
// Rows typed from "FAST Compression Maps" (D. W. Curtis, 7 April 1993) and the settled rows of
// the compressor specification (sections "The three maps" and "Settled gaps"). A table and a
// loop, kept apart from the engine's shift-and-count structure on purpose.
package fc_ref_pkg;

  // Mode codes of the job descriptor (specification, "Top-level ports", job_mode).
  localparam logic [1:0] REF_MODE_14TO8 = 2'd0;
  localparam logic [1:0] REF_MODE_16TO8 = 2'd1;
  localparam logic [1:0] REF_MODE_12TO8 = 2'd2;

  // Source of one output bit: input bit Dn (n = 0..15), or a constant bit of the characteristic.
  localparam logic [4:0] D0 = 5'd0;
  localparam logic [4:0] D1 = 5'd1;
  localparam logic [4:0] D2 = 5'd2;
  localparam logic [4:0] D3 = 5'd3;
  localparam logic [4:0] D4 = 5'd4;
  localparam logic [4:0] D5 = 5'd5;
  localparam logic [4:0] D6 = 5'd6;
  localparam logic [4:0] D7 = 5'd7;
  localparam logic [4:0] D8 = 5'd8;
  localparam logic [4:0] D9 = 5'd9;
  localparam logic [4:0] D10 = 5'd10;
  localparam logic [4:0] D11 = 5'd11;
  localparam logic [4:0] D12 = 5'd12;
  localparam logic [4:0] D13 = 5'd13;
  localparam logic [4:0] D14 = 5'd14;
  localparam logic [4:0] C0 = 5'd16;
  localparam logic [4:0] C1 = 5'd17;
  // Illegal-input flag of a row.
  localparam logic OK = 1'b0;
  localparam logic ILL = 1'b1;

  // One map row: {illegal, source of byte bit 7, ..., source of byte bit 0}.
  // verilog_format: off  // the rows stay in the maps' own column layout
  function automatic logic [40:0] fc_ref_row(input logic [1:0] mode, input logic [3:0] msl);
    case ({mode, msl})
      //                              ill  b7   b6   b5   b4   b3   b2   b1   b0
      // 14->8 (ESA burst, WPC, TEAMS); MSL 14 and 15 exactly as listed, D12 left out.
      {REF_MODE_14TO8, 4'd0}:  return {OK,  C0,  C0,  C0,  C0,  C0,  C0,  C0,  D0 };
      {REF_MODE_14TO8, 4'd1}:  return {OK,  C0,  C0,  C0,  C0,  C0,  C0,  D1,  D0 };
      {REF_MODE_14TO8, 4'd2}:  return {OK,  C0,  C0,  C0,  C0,  C0,  D2,  D1,  D0 };
      {REF_MODE_14TO8, 4'd3}:  return {OK,  C0,  C0,  C0,  C0,  C1,  D2,  D1,  D0 };
      {REF_MODE_14TO8, 4'd4}:  return {OK,  C0,  C0,  C0,  C1,  C0,  D3,  D2,  D1 };
      {REF_MODE_14TO8, 4'd5}:  return {OK,  C0,  C0,  C0,  C1,  C1,  D4,  D3,  D2 };
      {REF_MODE_14TO8, 4'd6}:  return {OK,  C0,  C0,  C1,  C0,  D5,  D4,  D3,  D2 };
      {REF_MODE_14TO8, 4'd7}:  return {OK,  C0,  C0,  C1,  C1,  D6,  D5,  D4,  D3 };
      {REF_MODE_14TO8, 4'd8}:  return {OK,  C0,  C1,  C0,  C0,  D7,  D6,  D5,  D4 };
      {REF_MODE_14TO8, 4'd9}:  return {OK,  C0,  C1,  C0,  C1,  D8,  D7,  D6,  D5 };
      {REF_MODE_14TO8, 4'd10}: return {OK,  C0,  C1,  C1,  D9,  D8,  D7,  D6,  D5 };
      {REF_MODE_14TO8, 4'd11}: return {OK,  C1,  C0,  C0,  D10, D9,  D8,  D7,  D6 };
      {REF_MODE_14TO8, 4'd12}: return {OK,  C1,  C0,  C1,  D11, D10, D9,  D8,  D7 };
      {REF_MODE_14TO8, 4'd13}: return {OK,  C1,  C1,  D12, D11, D10, D9,  D8,  D7 };
      {REF_MODE_14TO8, 4'd14}: return {ILL, C1,  C0,  C1,  D13, D11, D10, D9,  D8 };
      {REF_MODE_14TO8, 4'd15}: return {ILL, C1,  C0,  C0,  D14, D13, D11, D10, D9 };
      // 16->8 (ESA average, TEAMS).
      {REF_MODE_16TO8, 4'd0}:  return {OK,  C0,  C0,  C0,  C0,  C0,  C0,  C0,  D0 };
      {REF_MODE_16TO8, 4'd1}:  return {OK,  C0,  C0,  C0,  C0,  C0,  C0,  D1,  D0 };
      {REF_MODE_16TO8, 4'd2}:  return {OK,  C0,  C0,  C0,  C0,  C0,  D2,  D1,  D0 };
      {REF_MODE_16TO8, 4'd3}:  return {OK,  C0,  C0,  C0,  C0,  C1,  D2,  D1,  D0 };
      {REF_MODE_16TO8, 4'd4}:  return {OK,  C0,  C0,  C0,  C1,  C0,  D3,  D2,  D1 };
      {REF_MODE_16TO8, 4'd5}:  return {OK,  C0,  C0,  C0,  C1,  C1,  D4,  D3,  D2 };
      {REF_MODE_16TO8, 4'd6}:  return {OK,  C0,  C0,  C1,  C0,  D5,  D4,  D3,  D2 };
      {REF_MODE_16TO8, 4'd7}:  return {OK,  C0,  C0,  C1,  C1,  D6,  D5,  D4,  D3 };
      {REF_MODE_16TO8, 4'd8}:  return {OK,  C0,  C1,  C0,  C0,  D7,  D6,  D5,  D4 };
      {REF_MODE_16TO8, 4'd9}:  return {OK,  C0,  C1,  C0,  C1,  D8,  D7,  D6,  D5 };
      {REF_MODE_16TO8, 4'd10}: return {OK,  C0,  C1,  C1,  C0,  D9,  D8,  D7,  D6 };
      {REF_MODE_16TO8, 4'd11}: return {OK,  C0,  C1,  C1,  C1,  D10, D9,  D8,  D7 };
      {REF_MODE_16TO8, 4'd12}: return {OK,  C1,  C0,  C0,  D11, D10, D9,  D8,  D7 };
      {REF_MODE_16TO8, 4'd13}: return {OK,  C1,  C0,  C1,  D12, D11, D10, D9,  D8 };
      {REF_MODE_16TO8, 4'd14}: return {OK,  C1,  C1,  C0,  D13, D12, D11, D10, D9 };
      {REF_MODE_16TO8, 4'd15}: return {OK,  C1,  C1,  C1,  D14, D13, D12, D11, D10};
      // 12->8 (BBF). MSL 0 to 2 settled as byte 0, legal; MSL 15 is handled in fc_ref_code.
      {REF_MODE_12TO8, 4'd0}:  return {OK,  C0,  C0,  C0,  C0,  C0,  C0,  C0,  C0 };
      {REF_MODE_12TO8, 4'd1}:  return {OK,  C0,  C0,  C0,  C0,  C0,  C0,  C0,  C0 };
      {REF_MODE_12TO8, 4'd2}:  return {OK,  C0,  C0,  C0,  C0,  C0,  C0,  C0,  C0 };
      {REF_MODE_12TO8, 4'd3}:  return {OK,  C0,  C0,  C0,  C0,  C0,  C0,  C0,  D3 };
      {REF_MODE_12TO8, 4'd4}:  return {OK,  C0,  C0,  C0,  C0,  C0,  C0,  D4,  D3 };
      {REF_MODE_12TO8, 4'd5}:  return {OK,  C0,  C0,  C0,  C0,  C0,  D5,  D4,  D3 };
      {REF_MODE_12TO8, 4'd6}:  return {OK,  C0,  C0,  C0,  C0,  D6,  D5,  D4,  D3 };
      {REF_MODE_12TO8, 4'd7}:  return {OK,  C0,  C0,  C0,  D7,  D6,  D5,  D4,  D3 };
      {REF_MODE_12TO8, 4'd8}:  return {OK,  C0,  C0,  C1,  D7,  D6,  D5,  D4,  D3 };
      {REF_MODE_12TO8, 4'd9}:  return {OK,  C0,  C1,  C0,  D8,  D7,  D6,  D5,  D4 };
      {REF_MODE_12TO8, 4'd10}: return {OK,  C0,  C1,  C1,  D9,  D8,  D7,  D6,  D5 };
      {REF_MODE_12TO8, 4'd11}: return {OK,  C1,  C0,  C0,  D10, D9,  D8,  D7,  D6 };
      {REF_MODE_12TO8, 4'd12}: return {OK,  C1,  C0,  C1,  D11, D10, D9,  D8,  D7 };
      {REF_MODE_12TO8, 4'd13}: return {OK,  C1,  C1,  C0,  D12, D11, D10, D9,  D8 };
      {REF_MODE_12TO8, 4'd14}: return {OK,  C1,  C1,  C1,  D13, D12, D11, D10, D9 };
      default:                 return {OK,  C0,  C0,  C0,  C0,  C0,  C0,  C0,  C0 };
    endcase
  endfunction
  // verilog_format: on

  // MSL: number of the most significant non-zero bit; a word of zero takes the MSL 0 row.
  function automatic int fc_ref_msl(input logic [15:0] word);
    int msl;
    msl = 0;
    for (int i = 0; i < 16; i++) begin
      if (word[i]) msl = i;
    end
    return msl;
  endfunction

  // Code of one word: {illegal, byte}. Mode 3 is reserved and gives 9'h000.
  function automatic logic [8:0] fc_ref_code(input logic [1:0] mode, input logic [15:0] word);
    logic [15:0] field;
    logic [40:0] row;
    logic        illegal;
    logic [ 7:0] code_byte;
    logic [ 4:0] source;
    if (mode != REF_MODE_14TO8 && mode != REF_MODE_16TO8 && mode != REF_MODE_12TO8) return 9'h000;
    field   = word;
    illegal = 1'b0;
    // 12->8 MSL 15: D15 lies outside the 12-bit field; the byte is the row of D14..D0, flagged.
    if (mode == REF_MODE_12TO8 && word[15]) begin
      field   = {1'b0, word[14:0]};
      illegal = 1'b1;
    end
    row     = fc_ref_row(mode, 4'(fc_ref_msl(field)));
    illegal = illegal | row[40];
    for (int i = 0; i < 8; i++) begin
      source = row[5*i+:5];
      if (source == C0) code_byte[i] = 1'b0;
      else if (source == C1) code_byte[i] = 1'b1;
      else code_byte[i] = field[source[3:0]];
    end
    return {illegal, code_byte};
  endfunction

endpackage
