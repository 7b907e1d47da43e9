// fs_correlator.v: PCM frame synchronizer correlator.
// A shift register of the received bits; s1 registers the mismatch with the
// pattern under the sync-length mask, s2 its population count (errors against
// the pattern) and the sync length minus it (errors against the complement).

module fs_correlator (
    input  wire        clk,
    input  wire        rst_n,
    // Decoded bits
    input  wire        bi_valid,
    input  wire        bi_bit,
    // Configuration, sampled at fm_cfg_load
    input  wire        fm_cfg_load,
    input  wire [31:0] cfg_sync_pattern,
    input  wire [ 1:0] fm_sync_len_m1,
    // Restart: bits in flight are dropped
    input  wire        fm_flush,
    // Results of one bit, for one clock
    output wire        co_valid,
    output wire [ 5:0] co_err_norm,
    output wire [ 5:0] co_err_comp,
    output wire [ 7:0] co_byte
);

  `include "fs_defs.vh"

  reg  [FS_SHIFT_W-1:0] co_shift_q;
  reg  [  FS_WIN_W-1:0] co_pattern_q;
  reg                   co_valid_s0_q;
  reg                   co_valid_s1_q;
  reg  [  FS_WIN_W-1:0] co_diff_s1_q;
  reg  [           1:0] co_len_m1_s1_q;
  reg  [ FS_WORD_W-1:0] co_byte_s1_q;
  reg                   co_valid_s2_q;
  reg  [  FS_ERR_W-1:0] co_err_norm_s2_q;
  reg  [  FS_ERR_W-1:0] co_err_comp_s2_q;
  reg  [ FS_WORD_W-1:0] co_byte_s2_q;

  reg  [  FS_WIN_W-1:0] co_mask;
  reg  [ FS_WORD_W-1:0] co_tap;
  wire [  FS_ERR_W-1:0] co_count;
  wire [  FS_ERR_W-1:0] co_len_bits;

  // Sync of S words: the low 8 x S bits of the window.
  always @* begin
    case (fm_sync_len_m1)
      2'd0:    co_mask = 32'h0000_00FF;
      2'd1:    co_mask = 32'h0000_FFFF;
      2'd2:    co_mask = 32'h00FF_FFFF;
      default: co_mask = 32'hFFFF_FFFF;
    endcase
  end

  // Word tap: the 8 bits that ended 8 x S bits before the newest bit, so a word
  // leaves only after its frame's sync has been decided.
  always @* begin
    case (fm_sync_len_m1)
      2'd0:    co_tap = co_shift_q[15:8];
      2'd1:    co_tap = co_shift_q[23:16];
      2'd2:    co_tap = co_shift_q[31:24];
      default: co_tap = co_shift_q[39:32];
    endcase
  end

  // Population count as an adder tree, five levels deep, alone between the s1
  // and s2 registers.
  function [FS_ERR_W-1:0] co_popcount;
    input [FS_WIN_W-1:0] bits;
    reg     [31:0] level1;  // 16 sums of 2 bits, 2 bits each
    reg     [23:0] level2;  // 8 sums of 4 bits, 3 bits each
    reg     [15:0] level3;  // 4 sums of 8 bits, 4 bits each
    reg     [ 9:0] level4;  // 2 sums of 16 bits, 5 bits each
    integer        i;
    begin
      for (i = 0; i < 16; i = i + 1) begin
        level1[2*i+:2] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      end
      for (i = 0; i < 8; i = i + 1) begin
        level2[3*i+:3] = {1'b0, level1[4*i+:2]} + {1'b0, level1[4*i+2+:2]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        level3[4*i+:4] = {1'b0, level2[6*i+:3]} + {1'b0, level2[6*i+3+:3]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        level4[5*i+:5] = {1'b0, level3[8*i+:4]} + {1'b0, level3[8*i+4+:4]};
      end
      co_popcount = {1'b0, level4[4:0]} + {1'b0, level4[9:5]};
    end
  endfunction

  assign co_count    = co_popcount(co_diff_s1_q);

  assign co_len_bits = {({1'b0, co_len_m1_s1_q} + 3'd1), 3'b000};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      co_shift_q       <= {FS_SHIFT_W{1'b0}};
      co_pattern_q     <= {FS_WIN_W{1'b0}};
      co_valid_s0_q    <= 1'b0;
      co_valid_s1_q    <= 1'b0;
      co_diff_s1_q     <= {FS_WIN_W{1'b0}};
      co_len_m1_s1_q   <= 2'd0;
      co_byte_s1_q     <= {FS_WORD_W{1'b0}};
      co_valid_s2_q    <= 1'b0;
      co_err_norm_s2_q <= {FS_ERR_W{1'b0}};
      co_err_comp_s2_q <= {FS_ERR_W{1'b0}};
      co_byte_s2_q     <= {FS_WORD_W{1'b0}};
    end else begin
      // The newest bit enters at bit 0; the history survives restart.
      if (bi_valid) begin
        co_shift_q <= {co_shift_q[FS_SHIFT_W-2:0], bi_bit};
      end
      if (fm_cfg_load) begin
        co_pattern_q <= cfg_sync_pattern;
      end
      co_valid_s0_q <= bi_valid & ~fm_flush;
      co_valid_s1_q <= co_valid_s0_q & ~fm_flush;
      co_valid_s2_q <= co_valid_s1_q & ~fm_flush;
      if (co_valid_s0_q) begin
        co_diff_s1_q   <= (co_shift_q[FS_WIN_W-1:0] ^ co_pattern_q) & co_mask;
        co_len_m1_s1_q <= fm_sync_len_m1;
        co_byte_s1_q   <= co_tap;
      end
      if (co_valid_s1_q) begin
        co_err_norm_s2_q <= co_count;
        co_err_comp_s2_q <= co_len_bits - co_count;
        co_byte_s2_q     <= co_byte_s1_q;
      end
    end
  end

  assign co_valid    = co_valid_s2_q;
  assign co_err_norm = co_err_norm_s2_q;
  assign co_err_comp = co_err_comp_s2_q;
  assign co_byte     = co_byte_s2_q;

endmodule
