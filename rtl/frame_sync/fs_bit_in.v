// fs_bit_in.v: PCM frame synchronizer serial input.
// Bit clock and data through one two-bit synchronizer (matched delay), the
// bit-clock rising-edge detector and the NRZ-L, NRZ-M, NRZ-S and RNRZ-L decoder.

module fs_bit_in (
    input  wire       clk,
    input  wire       rst_n,
    // Serial input, asynchronous to clk
    input  wire       pcm_clk,
    input  wire       pcm_data,
    // Configuration, sampled at fm_cfg_load
    input  wire       fm_cfg_load,
    input  wire [2:0] cfg_line_code,
    // Decoded bits
    output wire       bi_valid,
    output wire       bi_bit
);

  `include "fs_defs.vh"

  wire [1:0] bi_sync;
  wire       bi_clk_sync;
  wire       bi_data_sync;
  reg        bi_clk_prev_q;
  reg        bi_level_prev_q;
  reg  [1:0] bi_arm_q;
  reg  [2:0] bi_code_q;
  reg        bi_bit_d;
  wire       bi_derand_bit;

  // One instance for both pins: the clock and its data pass the same flops at
  // the same edges, so the data sampled with the detected edge is that bit's.
  wp_sync_bit #(
      .WIDTH(2)
  ) u_sync_bit (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_async({pcm_clk, pcm_data}),
      .out_sync(bi_sync)
  );

  assign bi_clk_sync  = bi_sync[1];
  assign bi_data_sync = bi_sync[0];

  // The synchronizer flops come out of reset at 0; edges wait until the
  // previous-clock flop holds a level captured after the release, so a bit
  // clock that is high at release is not read as a rising edge.
  assign bi_valid     = bi_clk_sync & ~bi_clk_prev_q & (bi_arm_q == FS_ARM_DONE);

  // RNRZ-L: the derandomizer takes every bit's raw line level, whatever the
  // code, so its register always holds the last 15 bits received and a change
  // to RNRZ-L at a configuration sample is decoded at once. Self-synchronizing:
  // it is never restarted, only reset (to the randomizer's start state).
  wp_derandomizer u_derandomizer (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(1'b0),
      .bit_en (bi_valid),
      .bit_in (bi_data_sync),
      .bit_out(bi_derand_bit)
  );

  // Differential codes compare with the previous bit's raw line level, which is
  // the same whatever code is selected.
  always @* begin
    case (bi_code_q)
      FS_CODE_NRZM:  bi_bit_d = bi_data_sync ^ bi_level_prev_q;
      FS_CODE_NRZS:  bi_bit_d = ~(bi_data_sync ^ bi_level_prev_q);
      FS_CODE_RNRZL: bi_bit_d = bi_derand_bit;
      default:       bi_bit_d = bi_data_sync;
    endcase
  end

  assign bi_bit = bi_bit_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bi_clk_prev_q   <= 1'b0;
      bi_level_prev_q <= 1'b0;
      bi_arm_q        <= 2'd0;
      bi_code_q       <= FS_CODE_NRZL;
    end else begin
      bi_clk_prev_q <= bi_clk_sync;
      if (bi_arm_q != FS_ARM_DONE) begin
        bi_arm_q <= bi_arm_q + 2'd1;
      end
      if (bi_valid) begin
        bi_level_prev_q <= bi_data_sync;
      end
      if (fm_cfg_load) begin
        bi_code_q <= cfg_line_code;
      end
    end
  end

endmodule
