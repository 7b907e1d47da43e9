// wp_unit_tb.svh: harness shared by the unit testbenches of the shared wrappers, included in each
// module body after its signals (it drives clk): clock, cycle watchdog, xorshift32 stimulus
// generator, checks and error report, cover check, plusargs and the RESULT line.

localparam integer CLK_HALF = 10;
localparam integer CLK_PERIOD = 2 * CLK_HALF;
localparam integer MAX_ERRORS_SHOWN = 20;

string        test_name;
int           seed;
int           errors;
int           checks;
int           edge_index;
int           watchdog_limit;

// Stimulus: xorshift32 state, and the chance in 1000 that a handshake stretch is a long one.
logic  [31:0] rng_state;
int           long_permille;

// The first rising edge comes at CLK_HALF, then one every CLK_PERIOD.
always #CLK_HALF clk = ~clk;

// Cycle watchdog: the test ends with a failure if it runs past its clock budget.
int watchdog_cycles;
initial watchdog_cycles = 0;
always @(posedge clk) begin
  watchdog_cycles <= watchdog_cycles + 1;
  if (watchdog_cycles > watchdog_limit) begin
    $display("RESULT: FAIL %s watchdog at clock %0d", test_name, watchdog_cycles);
    $fatal(1);
  end
end

function automatic logic [31:0] rand32;
  rng_state = rng_state ^ (rng_state << 13);
  rng_state = rng_state ^ (rng_state >> 17);
  rng_state = rng_state ^ (rng_state << 5);
  return rng_state;
endfunction

// Uniform in 0 .. limit-1 (limit well below 2^16, so the modulo bias is negligible).
function automatic int rand_below(input int limit);
  logic [31:0] value;
  value = rand32();
  return int'(value % limit);
endfunction

// Restarts the generator from the test's seed and a round number: one round per sub-seed.
task automatic reseed(input logic [31:0] seed_mix, input int round);
  rng_state = 32'(seed) ^ seed_mix ^ (32'(round) * 32'h9E37_79B9);
  if (rng_state == 32'd0) rng_state = 32'd1;
endtask

task automatic report_error(input string message);
  errors = errors + 1;
  if (errors <= MAX_ERRORS_SHOWN) $display("ERROR: edge %0d: %s", edge_index, message);
endtask

task automatic expect_bit(input string name, input logic got, input logic expected);
  checks = checks + 1;
  if (got !== expected) report_error($sformatf("%s: expected %b, got %b", name, expected, got));
endtask

task automatic expect_bus(input string name, input logic [31:0] got, input logic [31:0] expected);
  checks = checks + 1;
  if (got !== expected) report_error($sformatf("%s: expected %0h, got %0h", name, expected, got));
endtask

task automatic next_stretch(inout int left, inout logic level, input int high_percent);
  if (left == 0) begin
    level = (rand_below(100) < high_percent);
    if (rand_below(1000) < long_permille) left = 20 + rand_below(281);
    else left = 1 + rand_below(4);
  end
  left = left - 1;
endtask

task automatic check_cover(input string name, input int count);
  checks = checks + 1;
  $display("COVER %s %0d", name, count);
  if (count == 0) report_error($sformatf("cover point %s never hit", name));
endtask

// Test name and seed from +test= and +seed=, or the testbench's defaults. Each testbench mixes
// the seed with its own constant; xorshift32 must not start from zero.
task automatic start_test(input string default_test, input int default_seed,
                          input logic [31:0] seed_mix);
  if (!$value$plusargs("test=%s", test_name)) test_name = default_test;
  if (!$value$plusargs("seed=%d", seed)) seed = default_seed;
  $display("INFO: test %s seed %0d", test_name, seed);
  reseed(seed_mix, 0);
endtask

task automatic fail_unknown_test;
  $display("RESULT: FAIL %s unknown test", test_name);
  $fatal(1);
endtask

// Closing lines: the tally, then PASS only if no check failed.
task automatic finish_test;
  $display("INFO: %0d checks, %0d errors, %0d edges", checks, errors, edge_index);
  if (errors == 0) begin
    $display("RESULT: PASS %s", test_name);
    $finish;
  end else begin
    $display("RESULT: FAIL %s %0d mismatches", test_name, errors);
    $fatal(1);
  end
endtask
