// wp_derandomizer.v: self-synchronizing RNRZ-L derandomizer of IRIG 106 Chapter 4.
// A 15-stage shift register of the received bits: bit_out = bit_in XOR stage 14
// XOR stage 15, combinational from bit_in and the register, so the caller
// registers it. Whatever the register holds, bit_out is right from the 16th bit.

module wp_derandomizer (
    input  wire clk,
    input  wire rst_n,
    input  wire restart,
    input  wire bit_en,
    input  wire bit_in,
    output wire bit_out
);

  // Stage k of the register is bit k-1: stage 1 holds the newest input bit.
  localparam [14:0] DZ_START = 15'h7fff;

  reg  [14:0] dz_state_q;
  wire        dz_out_c;

  assign dz_out_c = bit_in ^ dz_state_q[13] ^ dz_state_q[14];

  // The start state matches the randomizer's, so a stream randomized from its
  // restart is recovered from its first bit; restart wins over a bit in the
  // same clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dz_state_q <= DZ_START;
    end else if (restart) begin
      dz_state_q <= DZ_START;
    end else if (bit_en) begin
      dz_state_q <= {dz_state_q[13:0], bit_in};
    end
  end

  assign bit_out = dz_out_c;

endmodule
