// tb_ff_serializer.sv: unit testbench of ff_serializer. +test=ff_serializer_cells, +seed=<n>.
// A word-source model loads the word register one edge after each take, as the sequencer does;
// frames of random length, period and code, some after idle. A model of the specification's
// "Serializer" and "Cell timing" runs in lockstep; every output is compared at every clock.
// P = 2, 3, 4, 5 and 65,536, then random.
module tb_ff_serializer;

  reg         clk;
  reg         rst_n;
  reg         sq_word_load;
  reg  [ 7:0] sq_word;
  reg         sq_word_first;
  reg  [15:0] sq_period_m;
  reg  [ 2:0] sq_line_code;
  wire        sr_take;
  wire        sr_run;
  wire        sr_begin;
  wire        sr_end;
  wire        sr_cell_start;
  wire        sr_mid;
  wire        sr_bit;
  wire [ 2:0] sr_code;
  wire        bit_clk;
  wire        bit_strobe;

  ff_serializer u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sq_word_load (sq_word_load),
      .sq_word      (sq_word),
      .sq_word_first(sq_word_first),
      .sq_period_m  (sq_period_m),
      .sq_line_code (sq_line_code),
      .sr_take      (sr_take),
      .sr_run       (sr_run),
      .sr_begin     (sr_begin),
      .sr_end       (sr_end),
      .sr_cell_start(sr_cell_start),
      .sr_mid       (sr_mid),
      .sr_bit       (sr_bit),
      .sr_code      (sr_code),
      .bit_clk      (bit_clk),
      .bit_strobe   (bit_strobe)
  );

  string         tb_test;
  integer        tb_seed;
  integer        tb_cycle;
  reg            tb_finished;
  reg     [31:0] tb_rng;

  // Model state, as it stands in the clock before the coming edge.
  reg            md_run;
  integer        md_phase;
  integer        md_bit;  // cells of the word already sent, 0 to 7
  integer        md_pm;
  integer        md_half;
  reg     [ 2:0] md_code;
  reg            md_full;
  reg     [ 7:0] md_word;
  reg            md_first;
  reg     [ 7:0] md_shift;
  reg            md_strobe;
  reg            md_bclk;
  reg            md_begin;
  reg            md_end;
  reg            md_take;
  reg            md_last_cell;

  // Word source: words left in the frame, frames to come, idle clocks before the next frame.
  integer        ws_left;
  integer        ws_idle;
  integer        ws_frames;
  integer        ws_words;
  integer        ws_takes;
  reg            ws_load_next;
  integer        tb_step;
  integer        tb_cov_p                                          [0:4];
  integer        tb_cov_stop;
  integer        tb_cov_b2b;

  function [31:0] tb_next(input [31:0] state);
    reg [31:0] value;
    value   = state;
    value   = value ^ (value << 13);
    value   = value ^ (value >> 17);
    value   = value ^ (value << 5);
    tb_next = value;
  endfunction

  function integer tb_below(input integer limit);
    tb_rng   = tb_next(tb_rng);
    tb_below = {1'b0, tb_rng[30:0]} % limit;
  endfunction

  function [7:0] tb_byte();
    reg [31:0] value;
    value   = tb_next(tb_rng);
    tb_rng  = value;
    tb_byte = value[7:0];
  endfunction

  task automatic tb_fail(input string reason);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: FAIL %s %s", tb_test, reason);
      $fatal(1);
    end
  endtask

  // Settings of the next frame: the fixed periods first, then random ones.
  task automatic tb_next_frame();
    integer        period;
    reg     [31:0] value;
    if (tb_step < 5) period = (tb_step == 4) ? 65536 : tb_step + 2;
    else period = 2 + tb_below((tb_below(4) == 0) ? 40 : 6);
    if (tb_step < 5) tb_cov_p[tb_step] = tb_cov_p[tb_step] + 1;
    tb_step      = tb_step + 1;
    value        = period - 1;
    sq_period_m  = value[15:0];
    value        = tb_below(4);
    sq_line_code = {1'b0, value[1:0]};
    // One word at P = 65,536 (524,288 clocks); frames of 1 to 5 words otherwise.
    ws_left      = (period == 65536) ? 1 : 1 + tb_below(5);
  endtask

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    tb_cycle = tb_cycle + 1;
    if (tb_cycle > 900000) tb_fail("watchdog");
    if (!rst_n) begin
      md_run    = 1'b0;
      md_phase  = 0;
      md_bit    = 0;
      md_full   = 1'b0;
      md_strobe = 1'b0;
      md_bclk   = 1'b0;
      md_begin  = 1'b0;
      md_end    = 1'b0;
      md_code   = 3'd0;
      md_first  = 1'b0;
    end else begin
      // Compare the clock before this edge.
      md_last_cell = md_run && md_phase == md_pm && md_bit == 7;
      md_take      = md_full && (!md_run || md_last_cell);
      if (tb_cycle > 2) begin
        if (sr_take !== md_take || sr_run !== md_run || bit_strobe !== md_strobe ||
            bit_clk !== md_bclk || sr_begin !== md_begin || sr_end !== md_end) begin
          $display("ERROR: cycle %0d: take %b run %b strobe %b bit_clk %b begin %b end %b",
                   tb_cycle, sr_take, sr_run, bit_strobe, bit_clk, sr_begin, sr_end);
          $display("ERROR:   model: take %b run %b strobe %b bit_clk %b begin %b end %b", md_take,
                   md_run, md_strobe, md_bclk, md_begin, md_end);
          tb_fail("timing");
        end
        if (md_run && (sr_cell_start !== (md_phase == 0) || sr_mid !== (md_phase == md_half) ||
                       sr_bit !== md_shift[7] || sr_code !== md_code)) begin
          $display("ERROR: cycle %0d: cell_start %b mid %b bit %b code %0d, phase %0d of %0d",
                   tb_cycle, sr_cell_start, sr_mid, sr_bit, sr_code, md_phase, md_pm + 1);
          tb_fail("cell");
        end
        if (!md_run && (sr_cell_start !== 1'b0 || sr_mid !== 1'b0)) tb_fail("cell_idle");
      end
      // Registered outputs of the coming clock.
      md_strobe = md_run && md_phase == 0;
      md_bclk   = md_run && md_phase >= md_half;
      md_end    = md_last_cell && (!md_full || md_first);
      md_begin  = md_take && md_first;
      if (md_take) begin
        ws_takes = ws_takes + 1;
        md_shift = md_word;
        md_bit   = 0;
        md_phase = 0;
        md_run   = 1'b1;
        md_full  = 1'b0;
        if (md_first) begin
          md_pm   = {16'd0, sq_period_m};
          md_half = (md_pm + 1) / 2;
          md_code = sq_line_code;
        end
      end else if (md_run) begin
        if (md_phase == md_pm) begin
          md_phase = 0;
          if (md_bit == 7) begin
            md_run      = 1'b0;
            tb_cov_stop = tb_cov_stop + 1;
          end else begin
            md_bit   = md_bit + 1;
            md_shift = {md_shift[6:0], 1'b0};
          end
        end else md_phase = md_phase + 1;
      end
      if (sq_word_load) begin
        md_full  = 1'b1;
        md_word  = sq_word;
        md_first = sq_word_first;
      end
    end
  end

  // Word source: the word register is loaded at the edge after each take (sq_word_load high in
  // the clock after the take edge); a new frame after idle is loaded at any clock.
  always @(posedge clk) begin
    #1;
    sq_word_load = 1'b0;
    if (rst_n && ws_frames > 0) begin
      if (ws_load_next || (!md_run && !md_full && ws_idle == 0 && !md_take)) begin
        if (ws_left == 0) begin
          // Frame done: the next follows back to back, or after an idle gap.
          ws_frames = ws_frames - 1;
          if (ws_frames > 0) begin
            tb_next_frame();
            if (tb_below(3) == 0 && ws_load_next) begin
              ws_idle = 1 + tb_below(10);
            end else begin
              if (ws_load_next) tb_cov_b2b = tb_cov_b2b + 1;
              sq_word_load  = 1'b1;
              sq_word       = tb_byte();
              sq_word_first = 1'b1;
              ws_left       = ws_left - 1;
              ws_words      = ws_words + 1;
            end
          end
        end else begin
          sq_word_load  = 1'b1;
          sq_word       = tb_byte();
          sq_word_first = (ws_words == 0) || !ws_load_next;
          ws_left       = ws_left - 1;
          ws_words      = ws_words + 1;
        end
      end else if (ws_idle > 0 && !md_run) ws_idle = ws_idle - 1;
    end
    ws_load_next = md_take;
  end

  initial begin
    tb_finished  = 1'b0;
    tb_cycle     = 0;
    tb_step      = 0;
    tb_cov_stop  = 0;
    tb_cov_b2b   = 0;
    ws_idle      = 0;
    ws_words     = 0;
    ws_takes     = 0;
    ws_load_next = 1'b0;
    for (int i = 0; i < 5; i++) tb_cov_p[i] = 0;
    rst_n         = 1'b0;
    sq_word_load  = 1'b0;
    sq_word       = 8'h00;
    sq_word_first = 1'b0;
    sq_period_m   = 16'd1;
    sq_line_code  = 3'd0;
    md_pm         = 1;
    md_half       = 1;
    md_shift      = 8'h00;
    md_word       = 8'h00;
    if (!$value$plusargs("test=%s", tb_test)) tb_test = "none";
    tb_seed = 42;
    if ($value$plusargs("seed=%d", tb_seed)) $display("INFO: seed %0d from +seed", tb_seed);
    tb_rng = tb_next(tb_seed ^ 32'h1234_5678);
    if (tb_test != "ff_serializer_cells") begin
      $display("ERROR: unknown test %s", tb_test);
      tb_fail("unknown_test");
    end
    ws_frames = 200;
    tb_next_frame();
    repeat (3) @(posedge clk);
    #3;
    rst_n = 1'b1;
    wait (ws_frames == 0 && !md_run && !md_full);
    repeat (4) @(posedge clk);
    #2;
    for (int i = 0; i < 5; i++) if (tb_cov_p[i] == 0) tb_fail("not_covered_period");
    if (tb_cov_stop == 0) tb_fail("not_covered_stop");
    if (tb_cov_b2b == 0) tb_fail("not_covered_back_to_back");
    $display("INFO: %0d words taken, %0d stops, %0d frames back to back", ws_takes, tb_cov_stop,
             tb_cov_b2b);
    if (!tb_finished) begin
      tb_finished = 1'b1;
      $display("RESULT: PASS %s", tb_test);
    end
    $finish;
  end

endmodule
