// cb_sink_model.sv: behavioral accumulation-memory write port behind fast_counter_bank.
// Random grant delay (parked grant, short waits, long hold-offs), reset with the block.
// Checks that a waiting request and its address and data hold until the grant; the testbench
// scoreboard takes each write from the port at the edge where it is posted.
module cb_sink_model #(
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              wr_req,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [      15:0] wr_data,
    // The grant the block sees; the testbench may override the model's own for a stall.
    input  wire              wr_gnt,
    output reg               sk_gnt,
    output reg  [      31:0] sk_error_count
);

  localparam integer SK_PAYLOAD_W = ADDR_W + 16;

  // Knobs, set through set_knobs; the defaults are moderate random delays.
  reg                        sk_fast;  // grant every cycle
  integer                    sk_park_pct;  // chance in percent that an idle grant is parked high
  integer                    sk_gnt_max;  // longest ordinary grant delay
  integer                    sk_holdoff_permil;  // chance per word of a long hold-off
  integer                    sk_holdoff_min;
  integer                    sk_holdoff_max;

  reg     [            31:0] sk_rng;
  integer                    sk_cycle;
  integer                    sk_wait;
  reg                        sk_hold;
  reg                        sk_fresh;
  reg     [SK_PAYLOAD_W-1:0] sk_hold_payload;
  integer                    sk_write_count;

  wire    [SK_PAYLOAD_W-1:0] sk_payload = {wr_addr, wr_data};

  initial begin
    sk_rng            = 32'h9e37_79b9;
    sk_fast           = 1'b0;
    sk_park_pct       = 40;
    sk_gnt_max        = 3;
    sk_holdoff_permil = 0;
    sk_holdoff_min    = 100;
    sk_holdoff_max    = 400;
    sk_cycle          = 0;
    sk_wait           = 0;
    sk_hold           = 1'b0;
    sk_fresh          = 1'b1;
    sk_hold_payload   = {SK_PAYLOAD_W{1'b0}};
    sk_write_count    = 0;
    sk_error_count    = 0;
    sk_gnt            = 1'b0;
  end

  // xorshift32: the same stream in every simulator for a given seed.
  function [31:0] sk_next(input [31:0] state);
    reg [31:0] value;
    value   = state;
    value   = value ^ (value << 13);
    value   = value ^ (value >> 17);
    value   = value ^ (value << 5);
    sk_next = value;
  endfunction

  // Uniform value in 0 .. limit-1 (0 for a limit below 1).
  function integer sk_below(input integer limit);
    sk_rng = sk_next(sk_rng);
    if (limit < 1) sk_below = 0;
    else sk_below = {1'b0, sk_rng[30:0]} % limit;
  endfunction

  task automatic set_seed(input [31:0] seed);
    sk_rng = (seed ^ 32'h85eb_ca6b) | 32'h1;
  endtask

  task automatic set_knobs(input fast, input integer park_pct, input integer gnt_max,
                           input integer holdoff_permil);
    sk_fast           = fast;
    sk_park_pct       = park_pct;
    sk_gnt_max        = gnt_max;
    sk_holdoff_permil = holdoff_permil;
  endtask

  task automatic set_holdoff(input integer holdoff_min, input integer holdoff_max);
    sk_holdoff_min = holdoff_min;
    sk_holdoff_max = holdoff_max;
  endtask

  // Grant delay for the next word: long hold-off now and then, else 0 .. sk_gnt_max.
  function integer sk_pick_wait();
    if (sk_below(1000) < sk_holdoff_permil)
      sk_pick_wait = sk_holdoff_min + sk_below(sk_holdoff_max - sk_holdoff_min + 1);
    else sk_pick_wait = sk_below(sk_gnt_max + 1);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Reset with the block: a grant in flight is dropped.
      sk_gnt <= 1'b0;
      sk_hold  = 1'b0;
      sk_fresh = 1'b1;
      sk_wait  = 0;
    end else begin
      sk_cycle = sk_cycle + 1;
      // A request seen waiting at the last edge must still be there with the same payload.
      if (sk_hold) begin
        if (!wr_req) begin
          $display("ERROR: sink model cycle %0d: wr_req withdrawn before grant", sk_cycle);
          sk_error_count = sk_error_count + 1;
        end else if (sk_payload !== sk_hold_payload) begin
          $display("ERROR: sink model cycle %0d: write payload changed before grant: %h -> %h",
                   sk_cycle, sk_hold_payload, sk_payload);
          sk_error_count = sk_error_count + 1;
        end
      end
      if (wr_req === 1'bx || (wr_req && (^sk_payload === 1'bx))) begin
        $display("ERROR: sink model cycle %0d: unknown wr_req or write payload", sk_cycle);
        sk_error_count = sk_error_count + 1;
      end

      if (wr_req && wr_gnt) begin
        sk_write_count = sk_write_count + 1;
        sk_hold        = 1'b0;
        sk_fresh       = 1'b1;
      end else begin
        sk_hold         = wr_req;
        sk_hold_payload = sk_payload;
      end

      // Grant for the next edge.
      if (sk_fast) begin
        sk_gnt <= 1'b1;
      end else if (!sk_hold) begin
        // No word waits: after a post or reset, choose the delay of the next word; a parked
        // grant means delay 0. Drawn once per word, to keep the model cheap.
        if (sk_fresh) begin
          sk_gnt <= (sk_below(100) < sk_park_pct);
          sk_wait  = sk_pick_wait();
          sk_fresh = 1'b0;
        end
      end else if (sk_wait == 0) begin
        sk_gnt <= 1'b1;
      end else begin
        sk_gnt <= 1'b0;
        sk_wait = sk_wait - 1;
      end
    end
  end

endmodule
