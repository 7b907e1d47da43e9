// bs_line_gen.sv: line generator of the bit synchronizer's tests, in its own time base (1 unit is
// 1 ps, asynchronous to clk): real-valued bit period, rate offset and steps, uniform edge jitter,
// one-clock glitches, runs without transitions (also between two set transitions), dropouts, stray
// transitions, placed cells (set data, transitions displaced by set amounts), all seven line codes.
// Every data bit is handed on (exp_count, exp_bit) as the expected output and kept with its cell's
// start. Plain module: both simulators.
// verilator coverage_off
module bs_line_gen (
    output reg        line,
    output reg [31:0] exp_count,
    output reg        exp_bit
);
  // Waits computed from real times may come out zero; that is intended.
  /* verilator lint_off ZERODLY */
  localparam integer CODE_NRZL = 0;
  localparam integer CODE_NRZM = 1;
  localparam integer CODE_NRZS = 2;
  localparam integer CODE_BIPHL = 3;
  localparam integer CODE_BIPHM = 4;
  localparam integer CODE_BIPHS = 5;
  localparam integer CODE_RNRZL = 6;
  localparam integer RING = 65536;
  localparam integer PLACE_MAX = 8;
  // Time base: the bench's clk period in units of 1 ps.
  localparam real CLK_PS = 20000.0;

  // ---------------------------------------------------------------- settings, set by the bench
  // They are read at each cell start, so a change applies from the next cell on.
  integer gen_code;  // line code, 0 to 6
  real gen_bit_ps;  // bit period of the line, offset included
  real gen_jitter;  // largest edge displacement, in bits (uniform, independent per edge)
  integer gen_glitch_pct;  // percent of cells with one glitch
  integer gen_run_left;  // cells still to send as a run without transitions
  integer gen_run_level;  // NRZ-L and RNRZ-L run: line level 0 or 1 (cells to reach it
                          // are not counted); -1 keeps the level the run starts at; dense
                          // Bi-phase-L run: the repeated bit, -1 the bit before the run
  reg gen_run_dense;  // Bi-phase run: the densest pattern instead of the sparsest
  // Framed run (NRZ codes and RNRZ-L): nonzero asks for a run of this many cells between two
  // transitions, taken at the next cell start: a transition, the cells after it at the level it
  // starts, then a cell at the other level. The opening transition comes gen_frame_shift bits
  // after its cell's start (negative: early; shift and jitter together within 1/4 bit), the
  // closing one on time.
  integer gen_frame_cells;
  real gen_frame_shift;
  // Placed cells: gen_place_cells (1 to PLACE_MAX) asks for that many cells from the table below,
  // taken at the next cell start that is no dropout, framed run or run. Cell i carries data
  // gen_place_data[i] (0 or 1; -1 random), its boundary transition (at the cell's start) comes
  // gen_place_boundary[i] bits and its mid-cell transition (Bi-phase) gen_place_mid[i] bits from
  // their times, positive late, jitter added. A cell with no transition there ignores its entry.
  // The edges keep their order while each edge's displacement and jitter together stay within 1/5
  // bit for Bi-phase and 1/4 bit for the others (the cell before a placed one returns early by as
  // much as its boundary is early).
  integer gen_place_cells;
  integer gen_place_data[0:PLACE_MAX-1];
  real gen_place_boundary[0:PLACE_MAX-1];
  real gen_place_mid[0:PLACE_MAX-1];
  integer gen_hold_left;  // cell times still to hold the line still (dropout)
  real gen_hold_shift;  // after a dropout, the next cell starts this many bits later
  reg gen_on;  // 1: send cells; 0: the line holds its level

  // ---------------------------------------------------------------- record, read by the bench
  real gen_start_ps[0:RING-1];  // ideal start of each bit
  reg gen_data[0:RING-1];  // each data bit
  integer gen_frames;  // framed runs sent, counted as the closing cell is decided
  real gen_frame_open_ps;  // time of the last framed run's opening transition
  real gen_frame_close_ps;  // and of its closing one
  integer gen_glitches;
  integer gen_held;  // cell times held in dropouts
  integer gen_run_cells;
  integer gen_placed;  // placed cells sent
  integer gen_place_first;  // index (exp_count) of the first cell of the last placed series
  reg [15:1] gen_scrambler;  // randomizer stages 1 to 15, stage 1 newest
  reg [31:0] gen_rng;
  reg gen_level_prev;  // line level at the end of the previous cell
  real gen_next_ps;  // ideal start of the next cell
  integer gen_frame_left;  // cells of the framed run in progress, the closing one included
  reg gen_frame_level;
  integer gen_place_left;  // cells of the placed series in progress
  integer gen_place_index;  // table entry of the next placed cell

  function [31:0] gen_step(input [31:0] state);
    reg [31:0] value;
    value    = state;
    value    = value ^ (value << 13);
    value    = value ^ (value >> 17);
    value    = value ^ (value << 5);
    gen_step = value;
  endfunction

  // Uniform in [0, 1).
  function real gen_uniform(input integer dummy);
    gen_rng     = gen_step(gen_rng);
    gen_uniform = $itor({1'b0, gen_rng[30:0]}) / 2147483648.0;
  endfunction

  // Jitter of one edge, in units: uniform in [-J, +J] of the bit period.
  function real gen_edge_jitter(input integer dummy);
    gen_edge_jitter = (2.0 * gen_uniform(0) - 1.0) * gen_jitter * gen_bit_ps;
  endfunction

  task automatic wait_until(input real when_ps);
    if (when_ps > $realtime) #(when_ps - $realtime);
  endtask

  // Seeds the data and the jitter, sets the line idle, resets the record.
  task automatic gen_reset(input integer seed, input reg [15:1] scrambler_start);
    gen_rng            = gen_step(seed ^ 32'h2545_f491);
    gen_scrambler      = scrambler_start;
    gen_level_prev     = 1'b0;
    line               = 1'b0;
    exp_count          = 32'd0;
    exp_bit            = 1'b0;
    gen_glitches       = 0;
    gen_held           = 0;
    gen_run_cells      = 0;
    gen_run_left       = 0;
    gen_run_level      = -1;
    gen_hold_left      = 0;
    gen_hold_shift     = 0.0;
    gen_frames         = 0;
    gen_frame_left     = 0;
    gen_frame_cells    = 0;
    gen_frame_shift    = 0.0;
    gen_frame_open_ps  = 0.0;
    gen_frame_close_ps = 0.0;
    gen_place_cells    = 0;
    gen_place_left     = 0;
    gen_place_index    = 0;
    gen_placed         = 0;
    gen_place_first    = -1;
  endtask

  // The data bit of a cell in a run without transitions: for the NRZ codes a cell at the
  // previous level (RNRZ-L: the data that the randomizer turns into that level); for Bi-phase
  // the sparse run has one transition per cell (-L alternating bits, only mid-cell; -M zeros and
  // -S ones, only at the boundary), the dense run two, the half-bit phase ambiguous from the line
  // (-L equal bits, -M ones, -S zeros).
  function gen_run_bit(input integer dummy);
    case (gen_code)
      CODE_NRZL: gen_run_bit = (gen_run_level < 0) ? gen_level_prev : gen_run_level[0];
      CODE_NRZM: gen_run_bit = 1'b0;
      CODE_NRZS: gen_run_bit = 1'b1;
      CODE_RNRZL:
      gen_run_bit = ((gen_run_level < 0) ? gen_level_prev : gen_run_level[0]) ^
          gen_scrambler[14] ^ gen_scrambler[15];
      CODE_BIPHL:
      gen_run_bit = gen_run_dense ? ((gen_run_level < 0) ? exp_bit : gen_run_level[0]) : ~exp_bit;
      CODE_BIPHM: gen_run_bit = gen_run_dense;
      default: gen_run_bit = ~gen_run_dense;
    endcase
  endfunction

  // The data bit that puts an NRZ code's or RNRZ-L's line at the given level in the next cell.
  function gen_level_bit(input reg level);
    case (gen_code)
      CODE_NRZM:  gen_level_bit = level ^ gen_level_prev;
      CODE_NRZS:  gen_level_bit = ~(level ^ gen_level_prev);
      CODE_RNRZL: gen_level_bit = level ^ gen_scrambler[14] ^ gen_scrambler[15];
      default:    gen_level_bit = level;
    endcase
  endfunction

  // A stray transition: the idle line changes level once, outside any cell.
  task automatic gen_toggle();
    line           = ~line;
    gen_level_prev = line;
  endtask

  // A one-clock glitch: the line inverted for one clk period from the given time.
  task automatic gen_glitch(input real when_ps, input reg level);
    wait_until(when_ps);
    line = ~level;
    #(CLK_PS);
    line         = level;
    gen_glitches = gen_glitches + 1;
  endtask

  // One cell: decide the bit, code it into the two half-cell levels, record it, then drive the
  // boundary edge, the mid-cell edge at their jittered times, and a glitch where one is due: in
  // the middle half of an NRZ cell, or of a Bi-phase half cell, clear of the jittered edges.
  task automatic gen_cell();
    reg  data;
    reg  coded;
    reg  first_half;
    reg  second_half;
    real start_ps;
    real glitch_ps;
    reg  glitch_due;
    reg  glitch_late;
    reg  biphase;
    reg  run_counts;
    real shift_ps;
    real boundary_ps;
    real mid_ps;
    real return_bits;
    start_ps    = gen_next_ps;
    shift_ps    = 0.0;
    boundary_ps = 0.0;
    mid_ps      = 0.0;
    biphase     = gen_code == CODE_BIPHL || gen_code == CODE_BIPHM || gen_code == CODE_BIPHS;
    if (gen_hold_left > 0) begin
      // Dropout: no edge, no bit.
      gen_hold_left = gen_hold_left - 1;
      gen_held      = gen_held + 1;
      gen_next_ps   = start_ps + gen_bit_ps;
      if (gen_hold_left == 0) gen_next_ps = gen_next_ps + gen_hold_shift * gen_bit_ps;
      wait_until(start_ps + gen_bit_ps / 2.0);
    end else begin
      if (gen_frame_left == 0 && gen_frame_cells > 0) begin
        gen_frame_left    = gen_frame_cells + 1;
        gen_frame_cells   = 0;
        gen_frame_level   = ~gen_level_prev;
        shift_ps          = gen_frame_shift * gen_bit_ps;
        gen_frame_open_ps = start_ps + shift_ps;
      end
      if (gen_frame_left > 0) begin
        data           = gen_level_bit((gen_frame_left > 1) ? gen_frame_level : ~gen_frame_level);
        gen_frame_left = gen_frame_left - 1;
        if (gen_frame_left == 0) begin
          gen_frame_close_ps = start_ps;
          gen_frames         = gen_frames + 1;
        end
      end else if (gen_run_left > 0) begin
        data = gen_run_bit(0);
        // A cell that first brings an NRZ-L or RNRZ-L run to its level is not one of the run.
        run_counts = !((gen_code == CODE_NRZL || gen_code == CODE_RNRZL) && gen_run_level >= 0 &&
                       gen_run_level[0] != gen_level_prev);
        if (run_counts) begin
          gen_run_left  = gen_run_left - 1;
          gen_run_cells = gen_run_cells + 1;
        end
      end else if (gen_place_left > 0 || gen_place_cells > 0) begin
        if (gen_place_left == 0) begin
          gen_place_left  = gen_place_cells;
          gen_place_index = 0;
          gen_place_cells = 0;
          gen_place_first = exp_count;
        end
        if (gen_place_data[gen_place_index] < 0) begin
          gen_rng = gen_step(gen_rng);
          data    = gen_rng[16];
        end else begin
          data = gen_place_data[gen_place_index] != 0;
        end
        boundary_ps     = gen_place_boundary[gen_place_index] * gen_bit_ps;
        mid_ps          = gen_place_mid[gen_place_index] * gen_bit_ps;
        gen_place_index = gen_place_index + 1;
        gen_place_left  = gen_place_left - 1;
        gen_placed      = gen_placed + 1;
      end else begin
        gen_rng = gen_step(gen_rng);
        data    = gen_rng[16];
      end
      case (gen_code)
        CODE_NRZL: begin
          first_half  = data;
          second_half = data;
        end
        CODE_NRZM: begin
          first_half  = gen_level_prev ^ data;
          second_half = first_half;
        end
        CODE_NRZS: begin
          first_half  = gen_level_prev ^ ~data;
          second_half = first_half;
        end
        CODE_BIPHL: begin
          first_half  = data;
          second_half = ~data;
        end
        CODE_BIPHM: begin
          first_half  = ~gen_level_prev;
          second_half = first_half ^ data;
        end
        CODE_BIPHS: begin
          first_half  = ~gen_level_prev;
          second_half = first_half ^ ~data;
        end
        default: begin
          // RNRZ-L: randomized bit = data ^ stage 14 ^ stage 15, and it is shifted in.
          coded         = data ^ gen_scrambler[14] ^ gen_scrambler[15];
          gen_scrambler = {gen_scrambler[14:1], coded};
          first_half    = coded;
          second_half   = coded;
        end
      endcase
      gen_start_ps[exp_count%RING] = start_ps;
      gen_data[exp_count%RING]     = data;
      exp_bit                      = data;
      exp_count                    = exp_count + 32'd1;
      gen_next_ps                  = start_ps + gen_bit_ps;
      glitch_due                   = gen_uniform(0) * 100.0 < $itor(gen_glitch_pct);
      glitch_late                  = biphase && gen_uniform(0) >= 0.5;
      if (biphase)
        glitch_ps = start_ps + gen_bit_ps * ((glitch_late ? 0.5 : 0.0) + 0.125 + 0.25 * gen_uniform(
            0
        )) - CLK_PS / 2.0;
      else glitch_ps = start_ps + gen_bit_ps * (0.25 + 0.5 * gen_uniform(0)) - CLK_PS / 2.0;
      // The displacements are 0.0 in a cell that is not placed, which leaves its times exact.
      if (first_half != gen_level_prev) begin
        wait_until(start_ps + shift_ps + boundary_ps + gen_edge_jitter(0));
        line = first_half;
      end
      if (glitch_due && !glitch_late) gen_glitch(glitch_ps, first_half);
      if (second_half != first_half) begin
        wait_until(start_ps + gen_bit_ps / 2.0 + mid_ps + gen_edge_jitter(0));
        line = second_half;
      end
      if (glitch_due && glitch_late) gen_glitch(glitch_ps, second_half);
      gen_level_prev = second_half;
      // Return past the cell's middle (and its glitch), before the next boundary edge can come,
      // however early its jitter, and a placed cell's displacement, put it.
      return_bits    = biphase ? 0.8 : 0.75;
      if (gen_place_left > 0 && gen_place_boundary[gen_place_index] < 0.0)
        return_bits = return_bits + gen_place_boundary[gen_place_index];
      wait_until(start_ps + gen_bit_ps * return_bits);
    end
  endtask

  // Sends cells while gen_on is set; the first cell starts at the time gen_next_ps holds.
  initial begin : sender
    integer i;
    gen_on         = 1'b0;
    gen_code       = CODE_NRZL;
    gen_bit_ps     = 8.0 * CLK_PS;
    gen_jitter     = 0.0;
    gen_glitch_pct = 0;
    gen_run_dense  = 1'b0;
    gen_next_ps    = 0.0;
    for (i = 0; i < PLACE_MAX; i = i + 1) begin
      gen_place_data[i]     = -1;
      gen_place_boundary[i] = 0.0;
      gen_place_mid[i]      = 0.0;
    end
    gen_reset(1, 15'h7fff);
    forever begin
      if (gen_on) begin
        if (gen_next_ps < $realtime) gen_next_ps = $realtime;
        gen_cell();
      end else begin
        #(CLK_PS);
      end
    end
  end

  // Starts sending at a random phase against clk, a little after now.
  task automatic gen_start();
    gen_next_ps = $realtime + CLK_PS * (1.0 + 3.0 * gen_uniform(0));
    gen_on      = 1'b1;
  endtask

endmodule
