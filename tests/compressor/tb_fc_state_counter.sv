// tb_fc_state_counter.sv: unit test of fc_state_counter, test counter_sequences.
// Expected states are typed from the specification ("State sequences", "The state counter")
// and from the Data compression notes ("Codes for state machine", 1-based rows: row n is
// MSL n-1). Inputs change on the falling edge, outputs are checked one step later.
module tb_fc_state_counter;
  `include "fc_defs.vh"

  localparam integer CLK_HALF = 5;
  localparam integer WATCHDOG_CYCLES = 20000;
  localparam integer MAX_SEQ = 14;
  localparam integer MAX_ERRORS_SHOWN = 20;
  // Reset falls this long after a falling edge, away from both clock edges.
  localparam integer RESET_OFFSET = 2;

  logic                  clk;
  logic                  rst_n;
  logic                  en_cnt_load;
  logic [ FC_MODE_W-1:0] en_cnt_mode;
  logic                  en_cnt_step;
  logic [FC_STATE_W-1:0] sc_state;
  logic                  sc_terminal;
  logic                  sc_last_step;

  fc_state_counter u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .en_cnt_load (en_cnt_load),
      .en_cnt_mode (en_cnt_mode),
      .en_cnt_step (en_cnt_step),
      .sc_state    (sc_state),
      .sc_terminal (sc_terminal),
      .sc_last_step(sc_last_step)
  );

  // Specification tables: the state at each step from the preset, per mode (index = mode code).
  logic  [FC_STATE_W-1:0] spec_seq    [0:2] [0:MAX_SEQ-1];
  int                     spec_len    [0:2];
  int                     spec_top_msl[0:2];
  // States the counter showed, per mode, for the notes' coverage check.
  logic                   seen_state  [0:2] [       0:31];

  // The TB's view of where the counter is: the mode latched at the last load and the step index.
  logic  [ FC_MODE_W-1:0] exp_mode;
  int                     exp_index;

  string                  test_name;
  int                     seed;
  int                     errors;
  int                     checks;
  int                     cycle_count;

  always #CLK_HALF clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL %s watchdog", test_name);
      $fatal(1);
    end
  end

  function automatic string mode_name(input logic [FC_MODE_W-1:0] mode);
    case (mode)
      FC_MODE_14TO8: return "14to8";
      FC_MODE_16TO8: return "16to8";
      FC_MODE_12TO8: return "12to8";
      default:       return "rsvd";
    endcase
  endfunction

  task automatic report_error(input string message);
    errors = errors + 1;
    if (errors <= MAX_ERRORS_SHOWN) $display("ERROR: cycle %0d: %s", cycle_count, message);
  endtask

  // Unpack one typed sequence: states listed from step 0, left-aligned in a 70-bit vector.
  task automatic set_seq(input logic [FC_MODE_W-1:0] mode, input int length, input int top_msl,
                         input logic [MAX_SEQ*FC_STATE_W-1:0] states);
    spec_len[mode]     = length;
    spec_top_msl[mode] = top_msl;
    for (int i = 0; i < MAX_SEQ; i++) begin
      spec_seq[mode][i] = states[(MAX_SEQ-i)*FC_STATE_W-1-:FC_STATE_W];
    end
  endtask

  task automatic load_spec_tables;
    // verilog_format: off  // one row per mode, states in step order as the specification lists them
    //      mode           states  top MSL  step 0    1         2         3         4         5
    set_seq(FC_MODE_14TO8, 12,     13,     {5'b11110, 5'b10101, 5'b10100, 5'b10011, 5'b01101, 5'b01100,
                                            5'b01011, 5'b01010, 5'b00011, 5'b00010, 5'b00001, 5'b00000,
                                            5'b00000, 5'b00000});
    set_seq(FC_MODE_16TO8, 14,     15,     {5'b10111, 5'b10110, 5'b10101, 5'b10100, 5'b01111, 5'b01110,
                                            5'b01101, 5'b01100, 5'b01011, 5'b01010, 5'b00011, 5'b00010,
                                            5'b00001, 5'b00000});
    set_seq(FC_MODE_12TO8, 8,      14,     {5'b10111, 5'b10110, 5'b10101, 5'b10100, 5'b10011, 5'b10010,
                                            5'b10001, 5'b10000, 5'b00000, 5'b00000, 5'b00000, 5'b00000,
                                            5'b00000, 5'b00000});
    // verilog_format: on
  endtask

  // One row of the notes' table. Its code is the pair Q4 Q3, then the byte with the gaps as 0;
  // the pair gives the mantissa length (11 = 6 bits ... 00 = 3), so Q2 Q1 Q0 are the byte bits
  // just above the mantissa ("Byte assembly"). The state must be in the specification's sequence
  // at the step of MSL row-1, and the counter must have shown it in that mode.
  task automatic check_notes_row(input logic [FC_MODE_W-1:0] mode, input int row,
                                 input logic [1:0] pair, input logic [7:0] code_byte);
    logic [           7:0] characteristic;
    logic [FC_STATE_W-1:0] want;
    int                    mantissa_bits;
    int                    msl;
    int                    step;
    mantissa_bits  = 3 + int'(pair);
    characteristic = code_byte >> mantissa_bits;
    if (pair == 2'b11) want = {pair, characteristic[1:0], 1'b0};
    else want = {pair, characteristic[2:0]};
    msl  = row - 1;
    step = spec_top_msl[mode] - msl;
    if (step > spec_len[mode] - 1) step = spec_len[mode] - 1;
    checks = checks + 1;
    // Transcription check: mantissa (x) bits typed as 0, and the gaps above Q2 are 0.
    if ((code_byte & ((8'd1 << mantissa_bits) - 8'd1)) != 8'd0 || characteristic[7:3] != 5'd0)
      report_error($sformatf(
                   "notes %s row %0d: typed code %b %08b is not a state code",
                   mode_name(
                       mode
                   ),
                   row,
                   pair,
                   code_byte
                   ));
    if (spec_seq[mode][step] !== want)
      report_error($sformatf(
                   "notes %s row %0d (MSL %0d): code state %05b, specification step %0d is %05b",
                   mode_name(
                       mode
                   ),
                   row,
                   msl,
                   want,
                   step,
                   spec_seq[mode][step]
                   ));
    if (!seen_state[mode][want])
      report_error($sformatf(
                   "notes %s row %0d: state %05b never reached", mode_name(mode), row, want));
  endtask

  task automatic check_notes_table;
    // verilog_format: off  // transcription of "Codes for state machine"; x and gaps read as 0
    //              mode           row  pair   byte           notes code
    check_notes_row(FC_MODE_14TO8, 14,  2'b11, 8'b1100_0000); // 1111xxxxxx
    check_notes_row(FC_MODE_14TO8, 13,  2'b10, 8'b1010_0000); // 10101xxxxx
    check_notes_row(FC_MODE_14TO8, 12,  2'b10, 8'b1000_0000); // 10100xxxxx
    check_notes_row(FC_MODE_14TO8, 11,  2'b10, 8'b0110_0000); // 10011xxxxx
    check_notes_row(FC_MODE_14TO8, 10,  2'b01, 8'b0101_0000); // 01 101xxxx
    check_notes_row(FC_MODE_14TO8, 9,   2'b01, 8'b0100_0000); // 01 100xxxx
    check_notes_row(FC_MODE_14TO8, 8,   2'b01, 8'b0011_0000); // 01 011xxxx
    check_notes_row(FC_MODE_14TO8, 7,   2'b01, 8'b0010_0000); // 01 010xxxx
    check_notes_row(FC_MODE_14TO8, 6,   2'b00, 8'b0001_1000); // 00 011xxx
    check_notes_row(FC_MODE_14TO8, 5,   2'b00, 8'b0001_0000); // 00 010xxx
    check_notes_row(FC_MODE_14TO8, 4,   2'b00, 8'b0000_1000); // 00 001xxx
    check_notes_row(FC_MODE_14TO8, 3,   2'b00, 8'b0000_0000); // 00 000xxx
    check_notes_row(FC_MODE_14TO8, 2,   2'b00, 8'b0000_0000); // 00 000xxx
    check_notes_row(FC_MODE_14TO8, 1,   2'b00, 8'b0000_0000); // 00 000xxx
    check_notes_row(FC_MODE_16TO8, 16,  2'b10, 8'b1110_0000); // 10111xxxxx
    check_notes_row(FC_MODE_16TO8, 15,  2'b10, 8'b1100_0000); // 10110xxxxx
    check_notes_row(FC_MODE_16TO8, 14,  2'b10, 8'b1010_0000); // 10101xxxxx
    check_notes_row(FC_MODE_16TO8, 13,  2'b10, 8'b1000_0000); // 10100xxxxx
    check_notes_row(FC_MODE_16TO8, 12,  2'b01, 8'b0111_0000); // 01 111xxxx
    check_notes_row(FC_MODE_16TO8, 11,  2'b01, 8'b0110_0000); // 01 110xxxx
    // 16 Bit rows 10 to 1: "all same from here down" as the 14 Bit column.
    check_notes_row(FC_MODE_16TO8, 10,  2'b01, 8'b0101_0000); // 01 101xxxx
    check_notes_row(FC_MODE_16TO8, 9,   2'b01, 8'b0100_0000); // 01 100xxxx
    check_notes_row(FC_MODE_16TO8, 8,   2'b01, 8'b0011_0000); // 01 011xxxx
    check_notes_row(FC_MODE_16TO8, 7,   2'b01, 8'b0010_0000); // 01 010xxxx
    check_notes_row(FC_MODE_16TO8, 6,   2'b00, 8'b0001_1000); // 00 011xxx
    check_notes_row(FC_MODE_16TO8, 5,   2'b00, 8'b0001_0000); // 00 010xxx
    check_notes_row(FC_MODE_16TO8, 4,   2'b00, 8'b0000_1000); // 00 001xxx
    check_notes_row(FC_MODE_16TO8, 3,   2'b00, 8'b0000_0000); // 00 000xxx
    check_notes_row(FC_MODE_16TO8, 2,   2'b00, 8'b0000_0000); // 00 000xxx
    check_notes_row(FC_MODE_16TO8, 1,   2'b00, 8'b0000_0000); // 00 000xxx
    // verilog_format: on
  endtask

  // Outputs against the TB's position in the specification's sequence. sc_last_step is checked
  // every cycle: the specification defines it from the state alone (not terminal, and the next
  // state is), whatever en_cnt_step and en_cnt_load do.
  task automatic check_outputs;
    logic [FC_STATE_W-1:0] want_state;
    logic                  want_terminal;
    logic                  want_last;
    want_state    = spec_seq[exp_mode][exp_index];
    want_terminal = (exp_index == spec_len[exp_mode] - 1);
    want_last     = (exp_index == spec_len[exp_mode] - 2);
    checks        = checks + 1;
    if (sc_state !== want_state)
      report_error($sformatf(
                   "mode %s step %0d: sc_state %05b, expected %05b",
                   mode_name(
                       exp_mode
                   ),
                   exp_index,
                   sc_state,
                   want_state
                   ));
    else seen_state[exp_mode][sc_state] = 1'b1;
    if (sc_terminal !== want_terminal)
      report_error($sformatf(
                   "mode %s step %0d: sc_terminal %b, expected %b",
                   mode_name(
                       exp_mode
                   ),
                   exp_index,
                   sc_terminal,
                   want_terminal
                   ));
    if (sc_last_step !== want_last)
      report_error($sformatf(
                   "mode %s step %0d: sc_last_step %b, expected %b",
                   mode_name(
                       exp_mode
                   ),
                   exp_index,
                   sc_last_step,
                   want_last
                   ));
  endtask

  // One clock: drive at the falling edge, check the present state, then pass the rising edge.
  // The mode input carries a random value whenever it is not loaded: the counter latches it.
  task automatic cycle(input logic load, input logic [FC_MODE_W-1:0] mode, input logic step);
    en_cnt_load = load;
    en_cnt_mode = load ? mode : FC_MODE_W'($urandom);
    en_cnt_step = step;
    #1;
    check_outputs();
    @(negedge clk);
    if (load) begin
      exp_mode  = mode;
      exp_index = 0;
    end else if (step && exp_index < spec_len[exp_mode] - 1) begin
      exp_index = exp_index + 1;
    end
  endtask

  // Load, then step to the terminal state with random idle clocks, then step on in the terminal.
  task automatic run_sequence(input logic [FC_MODE_W-1:0] mode, input logic step_with_load);
    cycle(1'b1, mode, step_with_load);
    while (exp_index < spec_len[mode] - 1) begin
      if ($urandom_range(3, 0) == 0) cycle(1'b0, mode, 1'b0);
      cycle(1'b0, mode, 1'b1);
    end
    for (int i = 0; i < 4; i++) cycle(1'b0, mode, 1'b1);
    cycle(1'b0, mode, 1'b0);
  endtask

  // Reset asserted between edges: the counter must show 00000 with mode 14->8 at once.
  task automatic async_reset;
    #(RESET_OFFSET);
    rst_n = 1'b0;
    #1;
    exp_mode  = FC_MODE_14TO8;
    exp_index = spec_len[FC_MODE_14TO8] - 1;
    checks    = checks + 1;
    if (sc_state !== 5'b00000 || sc_terminal !== 1'b1)
      report_error($sformatf(
                   "asynchronous reset: sc_state %05b sc_terminal %b, expected 00000 and 1",
                   sc_state,
                   sc_terminal
                   ));
    @(negedge clk);
    en_cnt_load = 1'b0;
    en_cnt_step = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_counter_sequences;
    logic [FC_MODE_W-1:0] order[0:5];
    order = '{
        FC_MODE_14TO8,
        FC_MODE_16TO8,
        FC_MODE_12TO8,
        FC_MODE_16TO8,
        FC_MODE_14TO8,
        FC_MODE_12TO8
    };
    // Out of reset: state 00000 with mode 14->8, which is that mode's terminal state.
    exp_mode = FC_MODE_14TO8;
    exp_index = spec_len[FC_MODE_14TO8] - 1;
    for (int i = 0; i < 3; i++) cycle(1'b0, FC_MODE_14TO8, 1'b1);
    // Each mode from its preset, with load alone and with load and step together.
    for (int i = 0; i < 6; i++) run_sequence(order[i], i >= 3);
    // Load beats step and a reload restarts: every mode pair, reloaded at every step.
    for (int from_mode = 0; from_mode < 3; from_mode++) begin
      for (int to_mode = 0; to_mode < 3; to_mode++) begin
        for (int at_step = 0; at_step < spec_len[from_mode]; at_step++) begin
          cycle(1'b1, FC_MODE_W'(from_mode), 1'b0);
          for (int i = 0; i < at_step; i++) cycle(1'b0, FC_MODE_W'(from_mode), 1'b1);
          run_sequence(FC_MODE_W'(to_mode), 1'b1);
        end
      end
    end
    // Asynchronous reset in mid-sequence, then a normal load.
    for (int mode = 0; mode < 3; mode++) begin
      cycle(1'b1, FC_MODE_W'(mode), 1'b0);
      for (int i = 0; i < 3; i++) cycle(1'b0, FC_MODE_W'(mode), 1'b1);
      async_reset();
      for (int i = 0; i < 2; i++) cycle(1'b0, FC_MODE_W'(mode), 1'b1);
      run_sequence(FC_MODE_W'(mode), 1'b0);
    end
    check_notes_table();
    // Every state of every mode's sequence was shown by the counter.
    for (int mode = 0; mode < 3; mode++) begin
      for (int i = 0; i < spec_len[mode]; i++) begin
        checks = checks + 1;
        if (!seen_state[mode][spec_seq[mode][i]])
          report_error(
              $sformatf(
              "mode %s: state %05b never shown", mode_name(FC_MODE_W'(mode)), spec_seq[mode][i]));
      end
    end
  endtask

  initial begin
    clk         = 1'b0;
    rst_n       = 1'b0;
    en_cnt_load = 1'b0;
    en_cnt_mode = FC_MODE_14TO8;
    en_cnt_step = 1'b0;
    errors      = 0;
    checks      = 0;
    cycle_count = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "counter_sequences";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO: test %s seed %0d", test_name, seed);
    void'($urandom(seed));
    load_spec_tables();
    for (int mode = 0; mode < 3; mode++) begin
      for (int i = 0; i < 32; i++) seen_state[mode][i] = 1'b0;
    end
    if (test_name != "counter_sequences") begin
      $display("RESULT: FAIL %s unknown test", test_name);
      $fatal(1);
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_counter_sequences();
    $display("INFO: %0d checks, %0d errors, %0d cycles", checks, errors, cycle_count);
    if (errors == 0) begin
      $display("RESULT: PASS %s", test_name);
      $finish;
    end else begin
      $display("RESULT: FAIL %s %0d mismatches", test_name, errors);
      $fatal(1);
    end
  end

endmodule
