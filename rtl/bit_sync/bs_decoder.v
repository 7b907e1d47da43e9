// bs_decoder.v: PCM bit synchronizer line-code decoder and output registers.
// NRZ-M and NRZ-S against the previous cell's level, Bi-phase-L/M/S from the
// half-cell decisions (-M and -S one cell late), RNRZ-L through the shared
// derandomizer; the bit strobe and bit, and the regenerated bit clock and data,
// which rises in the middle of each bit.

module bs_decoder (
    input  wire       clk,
    input  wire       rst_n,
    // Cell decisions
    input  wire       id_valid,
    input  wire       id_level,
    input  wire       id_soft,
    input  wire       id_head,
    input  wire       id_head_prev,
    input  wire       id_mid,
    // Sampled line code and acquisition restart
    input  wire [2:0] cf_code,
    input  wire       lk_restart,
    // Outputs
    output wire       out_strobe,
    output wire       out_bit,
    output wire       out_clk,
    output wire       out_data
);

  `include "bs_defs.vh"

  reg  dc_level_prev_q;
  reg  dc_strobe_q;
  reg  dc_bit_q;
  reg  dc_clk_q;
  reg  dc_data_q;
  reg  dc_bit_c;
  wire dc_derand_c;

  // Self-synchronizing: restarted with each acquisition, right from the 16th
  // cell on whatever its start state.
  wp_derandomizer u_derandomizer (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(lk_restart),
      .bit_en (id_valid),
      .bit_in (id_level),
      .bit_out(dc_derand_c)
  );

  always @* begin
    case (cf_code)
      BS_CODE_NRZM:  dc_bit_c = id_level ^ dc_level_prev_q;
      BS_CODE_NRZS:  dc_bit_c = ~(id_level ^ dc_level_prev_q);
      BS_CODE_BIPHL: dc_bit_c = id_soft;
      // The previous cell's mid-cell transition: its first half against the
      // complement of this cell's first half (a boundary transition between).
      BS_CODE_BIPHM: dc_bit_c = ~(id_head_prev ^ id_head);
      BS_CODE_BIPHS: dc_bit_c = id_head_prev ^ id_head;
      BS_CODE_RNRZL: dc_bit_c = dc_derand_c;
      default:       dc_bit_c = id_level;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_level_prev_q <= 1'b0;
      dc_strobe_q     <= 1'b0;
      dc_bit_q        <= 1'b0;
      dc_clk_q        <= 1'b0;
      dc_data_q       <= 1'b0;
    end else begin
      dc_strobe_q <= id_valid;
      if (id_valid) begin
        // The level history is the line's, whatever the code.
        dc_level_prev_q <= id_level;
        dc_bit_q        <= dc_bit_c;
        dc_data_q       <= dc_bit_c;
        dc_clk_q        <= 1'b0;
      end else if (id_mid) begin
        dc_clk_q <= 1'b1;
      end
    end
  end

  assign out_strobe = dc_strobe_q;
  assign out_bit    = dc_bit_q;
  assign out_clk    = dc_clk_q;
  assign out_data   = dc_data_q;

endmodule
