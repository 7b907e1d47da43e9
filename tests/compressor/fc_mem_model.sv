// fc_mem_model.sv: behavioral accumulation memory behind the read request/grant port.
// Random grant delay (parked grant, short waits, long hold-offs), random read latency from 0
// (answer in the grant cycle) up, or a fixed one; one rd_valid per granted read in order,
// optional stray rd_valid; reset with the block. Checks that a waiting request and its address
// hold until the grant.
module fc_mem_model #(
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              rd_req,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg               rd_gnt,
    output wire [      15:0] rd_data,
    output wire              rd_valid,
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
  integer mm_lat_max;  // longest read latency; the shortest is 0, an answer in the grant cycle
  integer mm_fixed_lat;  // every read answered after exactly this latency; -1 for the random mix
  integer mm_slow_permil;  // chance per read of a long latency
  integer mm_slow_min;
  integer mm_slow_max;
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
  integer mm_zero_count;
  // Latency of the next read to be granted, drawn after each grant.
  integer mm_next_lat;
  // Registered part of the port: an answer from the queue or a stray, and its data.
  reg mm_valid_q;
  reg mm_stray_q;
  reg [15:0] mm_data_q;
  // A read granted in the coming cycle is answered in that cycle (latency 0). Set only with no
  // read queued, so the answer cannot overtake an earlier one or meet it in the same cycle.
  reg mm_zero_q;
  wire mm_post_now;

  initial begin
    mm_rng            = 32'h2545_f491;
    mm_fast           = 1'b0;
    mm_park_pct       = 40;
    mm_gnt_max        = 3;
    mm_holdoff_permil = 0;
    mm_holdoff_min    = 100;
    mm_holdoff_max    = 400;
    mm_lat_max        = 3;
    mm_fixed_lat      = -1;
    mm_slow_permil    = 0;
    mm_slow_min       = 100;
    mm_slow_max       = 400;
    mm_stray_pct      = 0;
    mm_cycle          = 0;
    mm_stray_count    = 0;
    mm_grant_count    = 0;
    mm_zero_count     = 0;
    mm_next_lat       = 1;
    mm_error_count    = 0;
  end

  // An answer of latency 0 is seen in the grant cycle itself: rd_valid and rd_data follow
  // rd_req combinationally (rd_req and rd_addr come from the master's flops, rd_gnt from this
  // model's), so every process samples the settled values at the next edge. A stray planned for
  // a cycle in which a read is granted is withheld: it would be that read's answer.
  assign mm_post_now = rd_req && rd_gnt;
  assign rd_valid    = (mm_valid_q && !(mm_stray_q && mm_post_now)) || (mm_post_now && mm_zero_q);
  assign rd_data     = (mm_post_now && mm_zero_q) ? mm_words[rd_addr] : mm_data_q;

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

  // Fast: grant every cycle, data one cycle after the grant. Otherwise the latency of a read is
  // drawn from 0 .. lat_max, the first after this call being 1. Either until set_fixed_latency;
  // long latencies off until set_slow.
  task automatic set_knobs(input fast, input integer park_pct, input integer gnt_max,
                           input integer holdoff_permil, input integer lat_max,
                           input integer stray_pct);
    mm_fast           = fast;
    mm_park_pct       = park_pct;
    mm_gnt_max        = gnt_max;
    mm_holdoff_permil = holdoff_permil;
    mm_lat_max        = (lat_max < 0) ? 0 : lat_max;
    mm_fixed_lat      = -1;
    mm_slow_permil    = 0;
    mm_stray_pct      = stray_pct;
    // No draw here: the stream must not depend on where a task call falls against an edge.
    mm_next_lat       = 1;
  endtask

  // Every read answered after exactly this latency (0: in its grant cycle); -1 for the mix.
  task automatic set_fixed_latency(input integer latency);
    mm_fixed_lat = latency;
    mm_next_lat  = latency;
  endtask

  // Now and then a read answered after a long latency of slow_min .. slow_max cycles.
  task automatic set_slow(input integer slow_permil, input integer slow_min,
                          input integer slow_max);
    mm_slow_permil = slow_permil;
    mm_slow_min    = slow_min;
    mm_slow_max    = slow_max;
  endtask

  task automatic write_word(input [ADDR_W-1:0] addr, input [15:0] word);
    mm_words[addr] = word;
  endtask

  function [15:0] read_word(input [ADDR_W-1:0] addr);
    read_word = mm_words[addr];
  endfunction

  // Latency of the next read: fixed, one in fast mode, else now and then long, else 0 .. max.
  function integer mm_pick_latency();
    if (mm_fixed_lat >= 0) mm_pick_latency = mm_fixed_lat;
    else if (mm_fast) mm_pick_latency = 1;
    else if (mm_slow_permil != 0 && mm_below(1000) < mm_slow_permil)
      mm_pick_latency = mm_slow_min + mm_below(mm_slow_max - mm_slow_min + 1);
    else mm_pick_latency = mm_below(mm_lat_max + 1);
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
      rd_gnt     <= 1'b0;
      mm_valid_q <= 1'b0;
      mm_stray_q <= 1'b0;
      mm_data_q  <= 16'h0000;
      mm_zero_q  <= 1'b0;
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

      if (mm_valid_q && mm_stray_q && !mm_post_now) mm_stray_count = mm_stray_count + 1;
      if (rd_req && rd_gnt && mm_zero_q) begin
        // Read posted at this edge and answered in its grant cycle: nothing to queue.
        mm_grant_count = mm_grant_count + 1;
        mm_zero_count  = mm_zero_count + 1;
        mm_next_lat    = mm_pick_latency();
        mm_hold        = 1'b0;
        mm_fresh       = 1'b1;
      end else if (rd_req && rd_gnt) begin
        // Read posted at this edge: queue its word for return after the latency. A latency of
        // 0 that could not be given (a read still queued) becomes the shortest one in order.
        mm_grant_count = mm_grant_count + 1;
        if (mm_q_count >= MM_QUEUE) begin
          $display("ERROR: mem model cycle %0d: read queue overflow", mm_cycle);
          mm_error_count = mm_error_count + 1;
        end else begin
          mm_latency = (mm_next_lat < 1) ? 1 : mm_next_lat;
          if (mm_q_count > 0 && mm_cycle + mm_latency <= mm_last_due)
            mm_latency = mm_last_due + 1 - mm_cycle;
          mm_slot            = (mm_q_head + mm_q_count) % MM_QUEUE;
          mm_q_due[mm_slot]  = mm_cycle + mm_latency;
          mm_q_word[mm_slot] = mm_words[rd_addr];
          mm_last_due        = mm_cycle + mm_latency;
          mm_q_count         = mm_q_count + 1;
        end
        mm_next_lat = mm_pick_latency();
        mm_hold     = 1'b0;
        mm_fresh    = 1'b1;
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

      // Return data in order; rd_data carries noise whenever rd_valid is low. A read granted
      // in the coming cycle is answered in it only with nothing queued or returned then.
      mm_zero_q <= 1'b0;
      if (mm_q_count > 0 && mm_q_due[mm_q_head] == mm_cycle + 1) begin
        mm_valid_q <= 1'b1;
        mm_stray_q <= 1'b0;
        mm_data_q  <= mm_q_word[mm_q_head];
        mm_q_head  = (mm_q_head + 1) % MM_QUEUE;
        mm_q_count = mm_q_count - 1;
      end else begin
        mm_zero_q <= (mm_q_count == 0) && (mm_next_lat == 0);
        if (mm_q_count == 0 && mm_stray_pct != 0 && mm_below(100) < mm_stray_pct) begin
          mm_valid_q <= 1'b1;
          mm_stray_q <= 1'b1;
          mm_data_q  <= mm_noise();
        end else begin
          mm_valid_q <= 1'b0;
          mm_stray_q <= 1'b0;
          mm_data_q  <= mm_rng[15:0] ^ mm_cycle[15:0];
        end
      end
    end
  end

endmodule
