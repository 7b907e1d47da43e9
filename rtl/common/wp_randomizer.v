// wp_randomizer.v: RNRZ-L randomizer of IRIG 106 Chapter 4, polynomial 1 + x^14 + x^15.
// A 15-stage shift register fed back from its own output: bit_out = bit_in XOR
// stage 14 XOR stage 15, combinational from bit_in and the register, so the
// caller registers it with its line.

module wp_randomizer (
    input  wire clk,
    input  wire rst_n,
    input  wire restart,
    input  wire bit_en,
    input  wire bit_in,
    output wire bit_out
);

  // Stage k of the register is bit k-1: stage 1 holds the newest output bit.
  localparam [14:0] RZ_START = 15'h7fff;

  reg  [14:0] rz_state_q;
  wire        rz_out_c;

  assign rz_out_c = bit_in ^ rz_state_q[13] ^ rz_state_q[14];

  // The all-ones start state keeps a run of zeros from the start from locking
  // the register at zero; restart wins over a bit in the same clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rz_state_q <= RZ_START;
    end else if (restart) begin
      rz_state_q <= RZ_START;
    end else if (bit_en) begin
      rz_state_q <= {rz_state_q[13:0], rz_out_c};
    end
  end

  assign bit_out = rz_out_c;

endmodule
