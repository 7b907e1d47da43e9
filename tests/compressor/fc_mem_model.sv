// fc_mem_model.sv: behavioral accumulation memory behind the read request/grant port.
// Random grant delay (parked grant, short waits, long hold-offs), random read latency,
// one rd_valid per granted read in order, optional stray rd_valid; reset with the block.
// Checks that a waiting request and its address hold until the grant.
module fc_mem_model #(
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              rd_req,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg               rd_gnt,
    output reg  [      15:0] rd_data,
    output reg               rd_valid,
    output reg  [      31:0] mm_error_count
);

  localparam integer MM_WORDS = 1 << ADDR_W;
  // Deep enough for a misbehaving master; the scoreboard flags a second outstanding read.
  localparam integer MM_QUEUE = 16;

  reg [15:0] mm_words[0:MM_WORDS-1];

  // Knobs, set through set_knobs; the defaults are moderate random delays.
  reg mm_fast;  // grant every cycle, data one cycle after the grant
  integer mm_park_pct;  // chance in percent that an idle grant is parked high
  integer mm_gnt_max;  // longest ordinary grant delay
  integer mm_holdoff_permil;  // chance per request of a long hold-off
  integer mm_holdoff_min;
  integer mm_holdoff_max;
  integer mm_lat_max;  // longest read latency; the shortest is one cycle
  integer mm_stray_pct;  // chance per idle cycle of a stray rd_valid

  reg [31:0] mm_rng;
  integer mm_cycle;
  integer mm_wait;
  reg mm_hold;
  reg mm_fresh;
  reg [ADDR_W-1:0] mm_hold_addr;
  integer mm_q_count;
  integer mm_q_head;
  integer mm_q_due[0:MM_QUEUE-1];
  reg [15:0] mm_q_word[0:MM_QUEUE-1];
  integer mm_last_due;
  integer mm_slot;
  integer mm_latency;
  integer mm_stray_count;
  integer mm_grant_count;

  initial begin
    mm_rng            = 32'h2545_f491;
    mm_fast           = 1'b0;
    mm_park_pct       = 40;
    mm_gnt_max        = 3;
    mm_holdoff_permil = 0;
    mm_holdoff_min    = 100;
    mm_holdoff_max    = 400;
    mm_lat_max        = 3;
    mm_stray_pct      = 0;
    mm_cycle          = 0;
    mm_stray_count    = 0;
    mm_grant_count    = 0;
    mm_error_count    = 0;
  end

  // xorshift32: the same stream in every simulator for a given seed.
  function [31:0] mm_next(input [31:0] state);
    reg [31:0] value;
    value   = state;
    value   = value ^ (value << 13);
    value   = value ^ (value >> 17);
    value   = value ^ (value << 5);
    mm_next = value;
  endfunction

  // Uniform value in 0 .. limit-1 (0 for a limit below 1).
  function integer mm_below(input integer limit);
    mm_rng = mm_next(mm_rng);
    if (limit < 1) mm_below = 0;
    else mm_below = {1'b0, mm_rng[30:0]} % limit;
  endfunction

  function [15:0] mm_noise();
    mm_rng   = mm_next(mm_rng);
    mm_noise = mm_rng[23:8];
  endfunction

  task automatic set_seed(input [31:0] seed);
    mm_rng = (seed ^ 32'h6d2b_79f5) | 32'h1;
  endtask

  task automatic set_knobs(input fast, input integer park_pct, input integer gnt_max,
                           input integer holdoff_permil, input integer lat_max,
                           input integer stray_pct);
    mm_fast           = fast;
    mm_park_pct       = park_pct;
    mm_gnt_max        = gnt_max;
    mm_holdoff_permil = holdoff_permil;
    mm_lat_max        = (lat_max < 1) ? 1 : lat_max;
    mm_stray_pct      = stray_pct;
  endtask

  task automatic write_word(input [ADDR_W-1:0] addr, input [15:0] word);
    mm_words[addr] = word;
  endtask

  function [15:0] read_word(input [ADDR_W-1:0] addr);
    read_word = mm_words[addr];
  endfunction

  // Grant delay for the next request: long hold-off now and then, else 0 .. mm_gnt_max.
  function integer mm_pick_wait();
    if (mm_below(1000) < mm_holdoff_permil)
      mm_pick_wait = mm_holdoff_min + mm_below(mm_holdoff_max - mm_holdoff_min + 1);
    else mm_pick_wait = mm_below(mm_gnt_max + 1);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Reset with the block: grants and reads in flight are dropped.
      rd_gnt   <= 1'b0;
      rd_valid <= 1'b0;
      rd_data  <= 16'h0000;
      mm_hold    = 1'b0;
      mm_fresh   = 1'b1;
      mm_wait    = 0;
      mm_q_count = 0;
      mm_q_head  = 0;
    end else begin
      mm_cycle = mm_cycle + 1;
      // A request seen waiting at the last edge must still be there, unchanged.
      if (mm_hold) begin
        if (!rd_req) begin
          $display("ERROR: mem model cycle %0d: rd_req withdrawn before grant (addr %0d)",
                   mm_cycle, mm_hold_addr);
          mm_error_count = mm_error_count + 1;
        end else if (rd_addr !== mm_hold_addr) begin
          $display("ERROR: mem model cycle %0d: rd_addr changed before grant: %0d -> %0d",
                   mm_cycle, mm_hold_addr, rd_addr);
          mm_error_count = mm_error_count + 1;
        end
      end
      if (rd_req === 1'bx || (rd_req && (^rd_addr === 1'bx))) begin
        $display("ERROR: mem model cycle %0d: unknown rd_req or rd_addr", mm_cycle);
        mm_error_count = mm_error_count + 1;
      end

      if (rd_req && rd_gnt) begin
        // Read posted at this edge: queue its word for return after the latency.
        mm_grant_count = mm_grant_count + 1;
        if (mm_q_count >= MM_QUEUE) begin
          $display("ERROR: mem model cycle %0d: read queue overflow", mm_cycle);
          mm_error_count = mm_error_count + 1;
        end else begin
          mm_latency = mm_fast ? 1 : 1 + mm_below(mm_lat_max);
          if (mm_q_count > 0 && mm_cycle + mm_latency <= mm_last_due)
            mm_latency = mm_last_due + 1 - mm_cycle;
          mm_slot            = (mm_q_head + mm_q_count) % MM_QUEUE;
          mm_q_due[mm_slot]  = mm_cycle + mm_latency;
          mm_q_word[mm_slot] = mm_words[rd_addr];
          mm_last_due        = mm_cycle + mm_latency;
          mm_q_count         = mm_q_count + 1;
        end
        mm_hold  = 1'b0;
        mm_fresh = 1'b1;
      end else begin
        mm_hold      = rd_req;
        mm_hold_addr = rd_addr;
      end

      // Grant for the next edge.
      if (mm_fast) begin
        rd_gnt <= 1'b1;
      end else if (!mm_hold) begin
        // No request waits: after a grant or reset, choose the delay of the next request;
        // a parked grant means delay 0. Drawn once per request, to keep the model cheap.
        if (mm_fresh) begin
          rd_gnt <= (mm_below(100) < mm_park_pct);
          mm_wait  = mm_pick_wait();
          mm_fresh = 1'b0;
        end
      end else if (mm_wait == 0) begin
        rd_gnt <= 1'b1;
      end else begin
        rd_gnt <= 1'b0;
        mm_wait = mm_wait - 1;
      end

      // Return data in order; rd_data carries noise whenever rd_valid is low.
      if (mm_q_count > 0 && mm_q_due[mm_q_head] == mm_cycle + 1) begin
        rd_valid <= 1'b1;
        rd_data  <= mm_q_word[mm_q_head];
        mm_q_head  = (mm_q_head + 1) % MM_QUEUE;
        mm_q_count = mm_q_count - 1;
      end else if (mm_q_count == 0 && mm_stray_pct != 0 && mm_below(100) < mm_stray_pct) begin
        rd_valid <= 1'b1;
        rd_data  <= mm_noise();
        mm_stray_count = mm_stray_count + 1;
      end else begin
        rd_valid <= 1'b0;
        rd_data  <= mm_rng[15:0] ^ mm_cycle[15:0];
      end
    end
  end

endmodule
