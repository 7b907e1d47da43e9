// bs_scoreboard.sv: scoreboard of the bit synchronizer's tests. Keeps the generator's data bits;
// once armed and locked it lets the output settle, finds the output's alignment to the data once
// (a window of received bits searched over the last few dozen generated ones), then checks every
// output bit, counting errors and slips (a realignment by a few bits). Plain module: both
// simulators.
// verilator coverage_off
module bs_scoreboard (
    input wire        clk,
    input wire        rst_n,
    input wire [31:0] exp_count,
    input wire        exp_bit,
    input wire        bit_strobe,
    input wire        bit_value,
    input wire        lock
);
  localparam integer RING = 65536;
  // Received bits matched to find the alignment, and the generated bits searched behind the newest.
  localparam integer ALIGN_BITS = 32;
  localparam integer SEARCH_BITS = 64;
  // A slip is looked for once this many of the last 16 checked bits were wrong, over this many
  // received bits, up to this many bits either way.
  localparam integer SLIP_ERRORS = 4;
  localparam integer SLIP_BITS = 24;
  localparam integer SLIP_RANGE = 4;
  localparam integer PRINT_LIMIT = 8;
  localparam integer SB_IDLE = 0;
  localparam integer SB_WAIT_LOCK = 1;
  localparam integer SB_SETTLE = 2;
  localparam integer SB_GATHER = 3;
  localparam integer SB_CHECK = 4;

  // ---------------------------------------------------------------- results, read by the bench
  integer sb_state;
  integer sb_settle;  // output bits skipped after lock before the alignment window
  integer sb_rx_count;  // output bits seen in lock since arming
  integer sb_offset;  // generated index = received index + offset, once aligned
  integer sb_checked;
  integer sb_errors;
  integer sb_slips;
  integer sb_align_fails;
  integer sb_aligned;  // alignments found since reset of the results
  integer sb_lock_drops;  // lock fell while checking
  integer sb_behind;  // output bits with no generated bit yet (output ahead of the line)
  integer sb_lock_exp;  // generated bits at the lock edge seen by the scoreboard
  integer sb_lock_cycle;
  integer sb_cycle;
  reg exp_mem[0:RING-1];
  reg rx_mem[0:RING-1];
  reg [15:0] sb_recent;  // mismatches of the last 16 checked bits
  reg sb_lock_prev;

  always @(exp_count) if (exp_count > 0) exp_mem[(exp_count-1)%RING] = exp_bit;

  function integer sb_ones(input [15:0] value);
    integer i;
    sb_ones = 0;
    for (i = 0; i < 16; i = i + 1) sb_ones = sb_ones + value[i];
  endfunction

  // Received bits first_rx .. first_rx + count - 1 against generated bits from first_rx + offset.
  function integer sb_matches(input integer first_rx, input integer count, input integer offset);
    integer i;
    sb_matches = 1;
    for (i = 0; i < count; i = i + 1) begin
      if (first_rx + offset + i < 0 || first_rx + offset + i >= exp_count) sb_matches = 0;
      else if (rx_mem[(first_rx+i)%RING] != exp_mem[(first_rx+offset+i)%RING]) sb_matches = 0;
    end
  endfunction

  // Clears the figures and waits for lock: the next lock rise (or the lock already held) starts
  // the settle bits, the window, then the checks.
  task automatic sb_arm(input integer settle_bits);
    sb_state      = SB_WAIT_LOCK;
    sb_settle     = settle_bits;
    sb_rx_count   = 0;
    sb_offset     = 0;
    sb_recent     = 16'd0;
    sb_lock_exp   = -1;
    sb_lock_cycle = -1;
  endtask

  task automatic sb_clear();
    sb_checked     = 0;
    sb_errors      = 0;
    sb_slips       = 0;
    sb_align_fails = 0;
    sb_aligned     = 0;
    sb_lock_drops  = 0;
    sb_behind      = 0;
  endtask

  task automatic sb_stop();
    sb_state = SB_IDLE;
  endtask

  // Finds the one offset at which the window matches; none or several is a failed alignment.
  task automatic sb_align();
    integer offset;
    integer found;
    integer hits;
    integer newest;
    hits   = 0;
    found  = 0;
    newest = exp_count - (sb_rx_count - ALIGN_BITS) - ALIGN_BITS;
    for (offset = newest; offset >= newest - SEARCH_BITS; offset = offset - 1) begin
      if (sb_matches(sb_rx_count - ALIGN_BITS, ALIGN_BITS, offset) != 0) begin
        if (hits == 0) found = offset;
        hits = hits + 1;
      end
    end
    if (hits == 1) begin
      sb_offset  = found;
      sb_aligned = sb_aligned + 1;
      sb_state   = SB_CHECK;
      $display(
          "INFO: cycle %0d: output aligned, bit %0d is generated bit %0d (%0d behind the line)",
          sb_cycle, sb_rx_count - 1, sb_rx_count - 1 + found, exp_count - (sb_rx_count + found));
    end else begin
      sb_align_fails = sb_align_fails + 1;
      $display("ERROR: cycle %0d: no unique alignment of the output (%0d matches in %0d bits)",
               sb_cycle, hits, SEARCH_BITS);
      sb_state = SB_IDLE;
    end
  endtask

  // Several recent errors: a slip if the last bits match exactly at a nearby offset.
  task automatic sb_try_slip();
    integer shift;
    integer first;
    first = sb_rx_count - SLIP_BITS;
    for (shift = 1; shift <= SLIP_RANGE; shift = shift + 1) begin
      if (sb_recent != 16'd0 && sb_matches(first, SLIP_BITS, sb_offset + shift) != 0) begin
        sb_slips  = sb_slips + shift;
        sb_offset = sb_offset + shift;
        sb_recent = 16'd0;
        $display("ERROR: cycle %0d: slip, output %0d bit(s) short", sb_cycle, shift);
      end else if (sb_recent != 16'd0 && sb_matches(first, SLIP_BITS, sb_offset - shift) != 0) begin
        sb_slips  = sb_slips + shift;
        sb_offset = sb_offset - shift;
        sb_recent = 16'd0;
        $display("ERROR: cycle %0d: slip, output %0d bit(s) extra", sb_cycle, shift);
      end
    end
  endtask

  initial begin
    sb_cycle     = 0;
    sb_state     = SB_IDLE;
    sb_lock_prev = 1'b0;
    sb_clear();
    sb_arm(0);
    sb_state = SB_IDLE;
  end

  // Outputs as they stand before each edge.
  always @(posedge clk) begin : check
    integer index;
    sb_cycle = sb_cycle + 1;
    if (!rst_n) begin
      sb_lock_prev = 1'b0;
      if (sb_state == SB_CHECK) sb_lock_drops = sb_lock_drops + 1;
      if (sb_state != SB_IDLE) sb_state = SB_WAIT_LOCK;
    end else begin
      if (lock && !sb_lock_prev && sb_state == SB_WAIT_LOCK) begin
        sb_lock_exp   = exp_count;
        sb_lock_cycle = sb_cycle;
      end
      if (lock && sb_state == SB_WAIT_LOCK) begin
        if (sb_lock_exp < 0) begin
          sb_lock_exp   = exp_count;
          sb_lock_cycle = sb_cycle;
        end
        sb_state    = (sb_settle > 0) ? SB_SETTLE : SB_GATHER;
        sb_rx_count = 0;
      end
      if (!lock && sb_lock_prev && sb_state == SB_CHECK) begin
        sb_lock_drops = sb_lock_drops + 1;
        if (sb_lock_drops <= PRINT_LIMIT)
          $display("ERROR: cycle %0d: lock lost while checking, bit %0d", sb_cycle, sb_rx_count);
      end
      if (lock && bit_strobe && sb_state >= SB_SETTLE) begin
        rx_mem[sb_rx_count%RING] = bit_value;
        sb_rx_count              = sb_rx_count + 1;
        if (sb_state == SB_SETTLE && sb_rx_count >= sb_settle) begin
          sb_state    = SB_GATHER;
          sb_rx_count = 0;
        end else if (sb_state == SB_GATHER && sb_rx_count >= ALIGN_BITS) begin
          sb_align();
        end else if (sb_state == SB_CHECK) begin
          index      = sb_rx_count - 1 + sb_offset;
          sb_checked = sb_checked + 1;
          if (index >= exp_count) begin
            sb_behind = sb_behind + 1;
            sb_errors = sb_errors + 1;
            sb_recent = {sb_recent[14:0], 1'b1};
            if (sb_errors <= PRINT_LIMIT)
              $display(
                  "ERROR: cycle %0d: output bit %0d comes before generated bit %0d",
                  sb_cycle,
                  sb_rx_count - 1,
                  index
              );
          end else if (exp_mem[index%RING] != bit_value) begin
            sb_errors = sb_errors + 1;
            sb_recent = {sb_recent[14:0], 1'b1};
            if (sb_errors <= PRINT_LIMIT)
              $display(
                  "ERROR: cycle %0d: output bit %0d is %b, generated bit %0d was %b",
                  sb_cycle,
                  sb_rx_count - 1,
                  bit_value,
                  index,
                  exp_mem[index%RING]
              );
          end else begin
            sb_recent = {sb_recent[14:0], 1'b0};
          end
          if (sb_ones(sb_recent) >= SLIP_ERRORS && sb_rx_count >= SLIP_BITS) sb_try_slip();
        end
      end
      sb_lock_prev = lock;
    end
  end

endmodule
