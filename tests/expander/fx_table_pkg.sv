// fx_table_pkg.sv: table model of the FAST expander, typed from "FAST Compression Maps" (D. W.
// Curtis, 7 April 1993), its three maps, with the settled rows of "FAST expander block:
// specification", section "The three maps". Each legal map row is held as its constant leading
// bits and the highest count bit it carries; a code is expanded by searching every row for the
// words that give it, not by decoding it.
package fx_table_pkg;

  localparam logic [1:0] TM_MODE_14TO8 = 2'd0;
  localparam logic [1:0] TM_MODE_16TO8 = 2'd1;
  localparam logic [1:0] TM_MODE_12TO8 = 2'd2;
  localparam logic [1:0] TM_MODE_RSVD = 2'd3;

  // One legal map row: {legal, prefix length k (0 to 8), prefix (k bits, right-aligned), top}.
  // The byte is the k prefix bits, then D(top), D(top-1), ... down to byte bit 0. Rows the map
  // flags illegal (14->8 MSL 14 and 15, 12->8 MSL 15) are not legal rows: no legal word uses them.
  // verilog_format: off  // one map row per line, in the maps' order
  function automatic logic [16:0] tm_row(input logic [1:0] mode, input int msl);
    logic [3:0] row;
    row = msl[3:0];
    case ({mode, row})
      //                              legal  k     prefix        top
      // 14->8 (ESA burst, WPC, TEAMS)
      {TM_MODE_14TO8, 4'd0}:  return {1'b1, 4'd7, 8'b0000000,   4'd0};   // 0000000 D0
      {TM_MODE_14TO8, 4'd1}:  return {1'b1, 4'd6, 8'b000000,    4'd1};   // 000000 D1 D0
      {TM_MODE_14TO8, 4'd2}:  return {1'b1, 4'd5, 8'b00000,     4'd2};   // 00000 D2 D1 D0
      {TM_MODE_14TO8, 4'd3}:  return {1'b1, 4'd5, 8'b00001,     4'd2};   // 00001 D2 D1 D0
      {TM_MODE_14TO8, 4'd4}:  return {1'b1, 4'd5, 8'b00010,     4'd3};   // 00010 D3 D2 D1
      {TM_MODE_14TO8, 4'd5}:  return {1'b1, 4'd5, 8'b00011,     4'd4};   // 00011 D4 D3 D2
      {TM_MODE_14TO8, 4'd6}:  return {1'b1, 4'd4, 8'b0010,      4'd5};   // 0010 D5 .. D2
      {TM_MODE_14TO8, 4'd7}:  return {1'b1, 4'd4, 8'b0011,      4'd6};   // 0011 D6 .. D3
      {TM_MODE_14TO8, 4'd8}:  return {1'b1, 4'd4, 8'b0100,      4'd7};   // 0100 D7 .. D4
      {TM_MODE_14TO8, 4'd9}:  return {1'b1, 4'd4, 8'b0101,      4'd8};   // 0101 D8 .. D5
      {TM_MODE_14TO8, 4'd10}: return {1'b1, 4'd3, 8'b011,       4'd9};   // 011 D9 .. D5
      {TM_MODE_14TO8, 4'd11}: return {1'b1, 4'd3, 8'b100,       4'd10};  // 100 D10 .. D6
      {TM_MODE_14TO8, 4'd12}: return {1'b1, 4'd3, 8'b101,       4'd11};  // 101 D11 .. D7
      {TM_MODE_14TO8, 4'd13}: return {1'b1, 4'd2, 8'b11,        4'd12};  // 11 D12 .. D7
      // 16->8 (ESA average, TEAMS)
      {TM_MODE_16TO8, 4'd0}:  return {1'b1, 4'd7, 8'b0000000,   4'd0};
      {TM_MODE_16TO8, 4'd1}:  return {1'b1, 4'd6, 8'b000000,    4'd1};
      {TM_MODE_16TO8, 4'd2}:  return {1'b1, 4'd5, 8'b00000,     4'd2};
      {TM_MODE_16TO8, 4'd3}:  return {1'b1, 4'd5, 8'b00001,     4'd2};
      {TM_MODE_16TO8, 4'd4}:  return {1'b1, 4'd5, 8'b00010,     4'd3};
      {TM_MODE_16TO8, 4'd5}:  return {1'b1, 4'd5, 8'b00011,     4'd4};
      {TM_MODE_16TO8, 4'd6}:  return {1'b1, 4'd4, 8'b0010,      4'd5};
      {TM_MODE_16TO8, 4'd7}:  return {1'b1, 4'd4, 8'b0011,      4'd6};
      {TM_MODE_16TO8, 4'd8}:  return {1'b1, 4'd4, 8'b0100,      4'd7};
      {TM_MODE_16TO8, 4'd9}:  return {1'b1, 4'd4, 8'b0101,      4'd8};
      {TM_MODE_16TO8, 4'd10}: return {1'b1, 4'd4, 8'b0110,      4'd9};   // 0110 D9 .. D6
      {TM_MODE_16TO8, 4'd11}: return {1'b1, 4'd4, 8'b0111,      4'd10};  // 0111 D10 .. D7
      {TM_MODE_16TO8, 4'd12}: return {1'b1, 4'd3, 8'b100,       4'd11};  // 100 D11 .. D7
      {TM_MODE_16TO8, 4'd13}: return {1'b1, 4'd3, 8'b101,       4'd12};  // 101 D12 .. D8
      {TM_MODE_16TO8, 4'd14}: return {1'b1, 4'd3, 8'b110,       4'd13};  // 110 D13 .. D9
      {TM_MODE_16TO8, 4'd15}: return {1'b1, 4'd3, 8'b111,       4'd14};  // 111 D14 .. D10
      // 12->8 (BBF); MSL 0 to 2 settled as byte 0
      {TM_MODE_12TO8, 4'd0}:  return {1'b1, 4'd8, 8'b00000000,  4'd0};   // 00000000
      {TM_MODE_12TO8, 4'd1}:  return {1'b1, 4'd8, 8'b00000000,  4'd0};   // 00000000
      {TM_MODE_12TO8, 4'd2}:  return {1'b1, 4'd8, 8'b00000000,  4'd0};   // 00000000
      {TM_MODE_12TO8, 4'd3}:  return {1'b1, 4'd7, 8'b0000000,   4'd3};   // 0000000 D3
      {TM_MODE_12TO8, 4'd4}:  return {1'b1, 4'd6, 8'b000000,    4'd4};   // 000000 D4 D3
      {TM_MODE_12TO8, 4'd5}:  return {1'b1, 4'd5, 8'b00000,     4'd5};   // 00000 D5 D4 D3
      {TM_MODE_12TO8, 4'd6}:  return {1'b1, 4'd4, 8'b0000,      4'd6};   // 0000 D6 .. D3
      {TM_MODE_12TO8, 4'd7}:  return {1'b1, 4'd3, 8'b000,       4'd7};   // 000 D7 .. D3
      {TM_MODE_12TO8, 4'd8}:  return {1'b1, 4'd3, 8'b001,       4'd7};   // 001 D7 .. D3
      {TM_MODE_12TO8, 4'd9}:  return {1'b1, 4'd3, 8'b010,       4'd8};   // 010 D8 .. D4
      {TM_MODE_12TO8, 4'd10}: return {1'b1, 4'd3, 8'b011,       4'd9};   // 011 D9 .. D5
      {TM_MODE_12TO8, 4'd11}: return {1'b1, 4'd3, 8'b100,       4'd10};  // 100 D10 .. D6
      {TM_MODE_12TO8, 4'd12}: return {1'b1, 4'd3, 8'b101,       4'd11};  // 101 D11 .. D7
      {TM_MODE_12TO8, 4'd13}: return {1'b1, 4'd3, 8'b110,       4'd12};  // 110 D12 .. D8
      {TM_MODE_12TO8, 4'd14}: return {1'b1, 4'd3, 8'b111,       4'd13};  // 111 D13 .. D9
      default:                return {1'b0, 4'd0, 8'b0,         4'd0};
    endcase
  endfunction
  // verilog_format: on

  // Words of one legal row that give the code: {count (17 bits), lowest word, highest word}, or
  // a count of 0. A word of row r has bit r set (word 0 belongs to row 0) and nothing above it;
  // the code fixes the bits the row carries; the bits below those are free.
  function automatic logic [48:0] tm_row_words(input logic [1:0] mode, input int msl,
                                               input logic [7:0] code);
    logic [16:0] row;
    int          prefix_len;
    logic [ 7:0] prefix;
    int          top;
    logic [15:0] fixed_mask;
    logic [15:0] fixed_value;
    logic [16:0] count;
    int          bit_pos;
    logic        code_bit;
    row        = tm_row(mode, msl);
    prefix_len = int'(row[15:12]);
    prefix     = row[11:4];
    top        = int'(row[3:0]);
    if (!row[16]) return 49'd0;
    // The code must open with the row's constant bits.
    for (int j = 0; j < prefix_len; j++) begin
      if (code[7-j] != prefix[prefix_len-1-j]) return 49'd0;
    end
    fixed_mask  = 16'h0000;
    fixed_value = 16'h0000;
    for (int n = 15; n > msl; n--) fixed_mask[n] = 1'b1;
    if (msl > 0) begin
      fixed_mask[msl]  = 1'b1;
      fixed_value[msl] = 1'b1;
    end
    // Byte bit 7-k-j carries D(top-j); a bit the row already fixes must agree.
    for (int j = 0; j < 8 - prefix_len; j++) begin
      bit_pos  = top - j;
      code_bit = code[7-prefix_len-j];
      if (fixed_mask[bit_pos] && fixed_value[bit_pos] != code_bit) return 49'd0;
      fixed_mask[bit_pos]  = 1'b1;
      fixed_value[bit_pos] = code_bit;
    end
    count = 17'd1;
    for (int n = 0; n < 16; n++) begin
      if (!fixed_mask[n]) count = count << 1;
    end
    return {count, fixed_value, fixed_value | ~fixed_mask};
  endfunction

  // Every legal word of the mode that gives the code, over all rows: {count (17 bits), span (17
  // bits: highest - lowest + 1), lowest word}. Count 0: no legal word gives the code. The words
  // form one run of 2^s counts exactly when count is a power of two and equals the span.
  function automatic logic [49:0] tm_search(input logic [1:0] mode, input logic [7:0] code);
    logic [48:0] words;
    logic [16:0] count;
    logic [15:0] lowest;
    logic [15:0] highest;
    count   = 17'd0;
    lowest  = 16'hffff;
    highest = 16'h0000;
    for (int msl = 0; msl < 16; msl++) begin
      words = tm_row_words(mode, msl, code);
      if (words[48:32] != 17'd0) begin
        count = count + words[48:32];
        if (words[31:16] < lowest) lowest = words[31:16];
        if (words[15:0] > highest) highest = words[15:0];
      end
    end
    if (count == 17'd0) return 50'd0;
    return {count, {1'b0, highest} - {1'b0, lowest} + 17'd1, lowest};
  endfunction

  // Expansion of one beat: {model fault, error, step (4 bits), value (16 bits)}. A fault means
  // the rows give the code no legal word, or words that are not one run of 2^s counts.
  function automatic logic [21:0] tm_expand(input logic [1:0] mode, input logic [7:0] code,
                                            input logic rule_mid);
    logic [49:0] found;
    logic [16:0] count;
    logic [15:0] value;
    int          step;
    if (mode == TM_MODE_RSVD) return {1'b0, 1'b1, 4'd0, 16'd0};
    found = tm_search(mode, code);
    count = found[49:33];
    if (count == 17'd0 || count != found[32:16] || (count & (count - 17'd1)) != 17'd0)
      return {1'b1, 1'b0, 4'd0, 16'd0};
    step = 0;
    while ((17'd1 << step) != count) step++;
    value = found[15:0];
    // Mid-step: half the step rounded down, nothing where the step is one count.
    if (rule_mid && step > 0) value = value + (16'd1 << (step - 1));
    return {1'b0, 1'b0, 4'(step), value};
  endfunction

endpackage
