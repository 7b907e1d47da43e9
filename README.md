# word-pack: FAST compressor

A bit-true rebuild, in Verilog-2005, of the 1993 FAST particle-count data compressor. A job
names a run of 16-bit count words in an accumulation memory; the block reads each word over
a request/grant read port, reduces it to one 8-bit quasi-log code with a single serial
engine (a shift register steered by a 5-bit cyclic state counter) and writes the code byte
over a request/grant write port. Three modes, chosen per job and held for the job: 14->8,
16->8 and 12->8 (BBF). The bytes follow *FAST Compression Maps* (D. W. Curtis, 7 April 1993);
where the maps leave a gap, the specification settles it (`doc/compressor.rst`, section
"Settled gaps").

## Ports in brief

Parameter `ADDR_W` (default 10). One clock `clk` (50 MHz), active-low reset `rst_n`
(asynchronous assert, synchronized release). Every output comes from a flop.

| group | ports | role |
| --- | --- | --- |
| job | `job_valid`, `job_ready`, `job_mode`, `job_src_addr`, `job_dst_addr`, `job_count` | descriptor handshake: mode, first word, first byte, word count |
| done | `done_valid`, `done_illegal`, `done_error`, `busy` | one done pulse per accepted job, in order, with its status |
| read | `rd_req`, `rd_addr`, `rd_gnt`, `rd_data`, `rd_valid` | count words from the accumulation memory, one read outstanding |
| write | `wr_req`, `wr_addr`, `wr_data`, `wr_illegal`, `wr_last`, `wr_gnt` | code bytes to the sink |

The full port table, timing diagrams, job model, reset behaviour and the test plan are in
the specification, `doc/compressor.rst`.

## Build and test

Run from the repository root; everything is built under `build/` (logs in `build/logs/`).
Each block registers its file list, testbenches and tests in `tests/<block>/tests.mk` (the
format is described at the top of `tests/compressor/tests.mk`); `common` and `system` register
tests only. Each target runs every registered block that has the files for it and names the
blocks it does not run, with the reason; `BLOCK=<name>` runs one block, and an unknown name fails.

    make -k -j$(nproc) --output-sync=target VL_JOBS=2 ci    # what CI runs (.ci/run)
    make lint elab test    # also each of coverage, formal, mutants, perf; BLOCK=<name> for one
    make pnr               # release flow only, not per landing; needs FLOW_HOME, PDK_ROOT
    make clean

- `make ci`: `lint`, `elab`, `formal`, `mutants`, `coverage` and every test run, as jobs of one
  make side by side; the `test` summary waits for all of them (GNU make 4.4's `.WAIT`), so its
  closing line is the last line. With `-k`, a failure anywhere still lets every run finish and
  fails the exit status. No run is made twice: `coverage` and `mutants` read the results of
  the test runs.
- `make lint`: for each block with a top module, Verilator `--lint-only -Wall` on its file list
  (`FLIST_<block>`, compressor: `rtl/compressor/compressor.f`) with the waivers of
  `rtl/lint_waivers.vlt` (each with its reason), and slang with `-Wextra -Werror`; both on each
  localparam include file alone too (compressor: `fc_defs.vh`); then Verible's format check
  (`.verible-format`) on every `.v`, `.vh`, `.sv` and `.svh` file under `rtl/`, `tests/` and
  `formal/` (with `BLOCK`, under that block's folders). A missing tool fails the target.
- `make test`: builds each testbench in Verilator (with `--assert`, the bound checkers, the
  block's cover points and line and branch coverage) and in Icarus (the bound checkers, cover
  points and bind files are compiled in Verilator builds only), plus a Verilator build from
  random initial state (`--x-initial unique --x-assign unique`, run with
  `+verilator+rand+reset+2`) and the Verilator builds with parameter overrides that a block
  names (compressor: `narrow`, `ADDR_W` = 4). A run is `<sim>/<test>`: `icarus/`,
  `verilator/`, `verilator-xinit/` or `verilator-<variant>/`. Every run uses its test's fixed
  default seed under a 600 s time limit. A run passes only if it exits 0, prints
  `RESULT: PASS <test>` and prints no failure or error line; a build error, a crash, a
  time-out or a missing result line is a failure. Before the closing line it prints the
  `CLOCKS` and `PERF` figures of each block's figure runs (compressor: the Verilator runs of
  `engine_exhaustive` and `top_perf`). The last line is `N passed, N failed`, over every run
  of the selected blocks; the target fails if any run outside `KNOWN_FAIL` (the Makefile's one
  list of `sim:test` pairs) fails. `make test SEED=<n>` passes `+seed=<n>` to every run;
  `XSEED=<n>` sets the Verilator seed of the random-initial-state runs.
- `make perf`: runs each block's figure runs and prints their `CLOCKS` and `PERF` lines.
- `make elab`: for each block with a top module, Yosys reads the file list with `read_slang`,
  flattens the top and fails on any latch, combinational loop, undriven or multiply driven
  net, or register initial value; it prints the cell count after `opt`.
- `make formal`: every `formal/<block>/*.sby`, one job each; each harness has a prove task
  (abc pdr, unbounded) and a cover task that shows its properties are not vacuous. An
  undecided or timed-out task fails the target. The same properties run as concurrent SVA in
  the bound checkers.
- `make mutants`: each block's table of deliberate one-line RTL faults (compressor: the 30 of
  `tests/mutants/mutants.tsv`, lines drawn once with `shuf`, the command in the table's header),
  one job each: applied to a copy of `rtl/` under `build/mutants/<block>/` and run against the
  test the table names; a fault proved equivalent names its `eqy` configuration instead. The
  named tests' results on the unchanged RTL are this build's own Icarus runs of them (those of
  `make test`), and each must pass. Fails on any survivor that is not proved or waived, or a
  table that is not 30 faults, half in control logic, with at most two waived.
- `make coverage`: per block, over the coverage data that the block's `verilator/` and
  `verilator-xinit/` runs wrote (the runs of `make test`; variant runs are not counted), then
  `tests/coverage_report.sh` with the block's file list and cover-point file: line and branch
  coverage of its RTL must each reach 90%, and every cover point (compressor:
  `tests/compressor/fc_cover.sv`, one per cover point of the specification's test plan) must
  be hit. Exclusions would go in `rtl/coverage_waivers.vlt`, each with its reason; there are
  none.
- `make pnr` (release, not per landing): for each block with `flow/<block>/config.mk`
  (compressor: IHP SG13G2 at 50 MHz), empties `build/pnr/<block>`, runs the OpenROAD flow
  (`$FLOW_HOME`), then the shared sign-off check `flow/signoff.tcl` (fails on negative setup
  or hold slack at the slow or fast corner, an unrouted net, a router DRC violation, an
  unconstrained endpoint, or a missing or unparsed report), then the block's gate-level tests,
  and prints the figures. `NUM_CORES` defaults to 4.
- `make gls`: the synthesized netlist (`1_2_yosys.v`, or `GLS_NETLIST=<file>` with
  `BLOCK=<name>`) in Icarus with the kit's cell models, zero delay, flops from X; compressor:
  `top_corners`, `top_jobs`, `top_reset` and `gls_reset`.

| block | simulator | testbench | tests |
| --- | --- | --- | --- |
| compressor | Verilator, Icarus | `tb_fc_state_counter` | `counter_sequences` |
| compressor | Verilator, Icarus | `tb_fc_engine` | `engine_exhaustive`, `engine_backpressure`, `engine_reset` |
| compressor | Verilator, Icarus | `tb_fc_fetch` | `fetch_cycles` |
| compressor | Verilator, Icarus | `tb_fc_store` | `store_cycles` |
| compressor | Verilator, Icarus | `tb_gls_reset` | `gls_reset` |
| compressor | Verilator, Icarus | `tb_fast_compressor` | `top_exhaustive`, `top_corners`, `top_jobs`, `top_random`, `top_reset`, `top_perf` |
| compressor | Verilator, random initial state | `tb_fast_compressor` | `top_xinit` |
| compressor | Verilator, `ADDR_W` = 4 | `tb_fast_compressor` | `top_jobs`, `top_random`, `top_reset` |
<!-- Each companion block adds its rows here, and its own section (ports in brief, tests,
     figures) after this one. -->

A test is chosen with `+test=<name>` and its seed with `+seed=<n>`; it ends with one line
`RESULT: PASS <test>` or `RESULT: FAIL <test> <reason>`. What each test does is in its block's
specification, section "Test plan".

## Layout

    rtl/common/            wp_reset_sync.v, the reset synchronizer wrapper
    rtl/compressor/        the block's units, fc_defs.vh (shared constants), compressor.f
    rtl/lint_waivers.vlt   Verilator lint waivers, each with its reason
    rtl/coverage_waivers.vlt  coverage exclusions, each with its reason (none)
    tests/compressor/      testbenches, reference model package, memory and sink models,
                           bound checkers, cover points and their bind files
    tests/compressor/tests.mk  the compressor's files and tests for the Makefile (and the format)
    tests/mutants/         the mutant table, its runner and two eqy configurations
    tests/run_test.sh      runs one simulation under a time limit and records its verdict
    tests/coverage_report.sh  merges coverage data and checks it
    formal/compressor/     SymbiYosys harnesses and their .sby files
    flow/compressor/       OpenROAD flow settings and timing constraints
    flow/signoff.tcl       the sign-off check of make pnr, for every block
    doc/compressor.rst     the specification
    Makefile, .ci/run      build targets; CI entry point

## Status

What has run, and where the figures come from:

- All seven units are in RTL and wired at the top level; `make lint` and `make elab` are clean.
- `make test`: 30 runs (13 tests in Icarus, the same 13 in Verilator with the bound
  checkers, `top_xinit` from random initial state, three top-level tests with
  `ADDR_W` = 4), all passing. Every 16-bit word of every
  mode is checked against the table model, through the engine alone (`engine_exhaustive`)
  and through the top level (`top_exhaustive`).
- Clocks per word (`make perf`, `engine_exhaustive`): worst case 12 (14->8), 14 (16->8),
  8 (12->8), as the specification's "Clocks per word" table. Per job (`make perf`,
  `top_perf`, grant every cycle, data one cycle after grant, words of zero): first byte
  posted at clock 17 / 19 / 13 and a 64-word job done at 774 / 902 / 518 clocks, against the
  requirement of 20 per word. A one-word 16->8 job is done at clock 20, on the limit.
- `make pnr` on this RTL (IHP SG13G2, 20 ns clock, 6 ns input and output delays): 886
  synthesized cells, 19,296 um2 placed; worst setup slack +11.847 ns (slow) and
  +12.987 ns (fast), worst hold slack +0.300 ns (slow) and +0.127 ns (fast); 0 of 1,151
  signal nets unrouted, 0 router DRC violations; `make gls` on the synthesized netlist:
  `top_corners`, `top_jobs`, `top_reset` and `gls_reset` pass. `make pnr` is not part of CI.
- `make coverage`: 40/40 lines and 52/52 branches of `rtl/` (Verilator 5.052's line and
  branch points; continuous assignments without `?:` have none), all 65 cover points hit.
- `make formal`: seven harnesses, every property proved unbounded (abc pdr), every cover
  task reached.
- `make mutants`: 30 faults, 28 killed by their tests, 2 proved equivalent by `eqy`, none
  waived.

## Known issues

Runs listed here as `sim:test` are also in the Makefile's `KNOWN_FAIL`: they still run and
are reported, and the closing line counts them, but they do not fail `make test`. No run
is listed there now.

- `make pnr`'s sign-off check finds nets with no wire, not opens inside a wire; no LVS and
  no KLayout DRC deck run in it. One SPEF extraction serves both corners. The gate-level
  tests are zero-delay, so they test no timing.
- Hold slack at the fast corner is +0.127 ns (between the reset synchronizer's flops), the
  thinnest margin of the layout; the flow sets no extra hold margin.
- The flow's final report flags a clock-buffer fanout of 16 against a limit of 8
  (`clkbuf_0_clk`); timing is met, the flag is not among the sign-off criteria, and the
  sign-off check does not read it (the fanout count crashes this OpenROAD build).
- The checkers' no-X properties cannot fire: Verilator is two-state, and Icarus builds
  leave the checkers out. X after reset is caught only by the testbenches' value checks in
  the Icarus runs, which start from X.
- The port checker's "one done per accepted job" is a safety check (no extra and no missing
  done once `busy` is low); a hang with `busy` high is left to each test's cycle watchdog.
  The checkers also skip about one clock after each reset, so that a reset pulse shorter
  than a clock is not mistaken for a held request being dropped.
- `top_xinit` runs on one Verilator seed of random initial state.
- The read port relies on the memory being reset with the block: an answer to a read
  granted before a reset that comes after the next read is granted is taken as that read's
  data. The memory model is reset with the block, so no test exercises a memory that is not.
- A memory that answers in the grant cycle itself hangs the block (the answer is ignored as
  stray, as the port table says); the port checker reports it only as a stray `rd_valid`.
- `fc_store`'s same-edge refill (a new byte taken in the cycle its predecessor is granted)
  is checked only by the unit test `store_cycles`: at the top level, with one read
  outstanding, bytes never arrive back to back.
- `make test` runs `ADDR_W` = 10 and, for three top-level tests, 4; the formal harnesses
  use 3 (top) and 4 (units).
  The formal harnesses model the asynchronous reset as synchronous (Yosys `async2sync`).
- Line and branch coverage count no points on continuous assignments, so the counter's
  toggle enables and job control's descriptor check are measured only by the cover points.
  The 12->8 rule that ends a word in an off-sequence state (Q4 = 0) is reachable only by an
  upset; `make formal` proves it, no simulation reaches it.
- Two mutants are equivalent at the top level: `fc_fetch`'s `fe_arrive` term when clearing
  its outstanding flag, and `fc_store`'s gating of `st_done_illegal` by `st_done` (job
  control gates it again). `make mutants` kills only in Icarus, so it does not exercise the
  bound checkers.
- `tb_fc_engine` and `tb_fc_state_counter` seed `$urandom`, so a seed gives different
  stimulus in Icarus and in Verilator; the other testbenches use their own generator and
  give the same stimulus in both.
- A stream of words that stop at once (MSL 13 in 14->8) costs about 3 clocks per word,
  set by the one outstanding read; this is worked out from the design, not measured.

## Tools

| tool | version | used by |
| --- | --- | --- |
| Verilator | 5.052 | `lint`, `test`, `perf` |
| Icarus Verilog | 13.0 | `test` |
| slang | 11.0.0 | `lint` |
| Yosys (with `read_slang`) | 0.69 | `elab` |
| Verible (`verible-verilog-format`) | build of 2026-06-09 | `lint` |
| GNU make, g++, coreutils `timeout` | make 4.4.1 (`ci` needs 4.4 or later), g++ 12.4 | all targets |
| OpenROAD flow scripts, IHP SG13G2 kit | as installed in `$FLOW_HOME`, `$PDK_ROOT` | `pnr` |

The EDA tools are expected on `PATH` at these versions; `.ci/run` checks for each and
installs only make, g++ and coreutils from the distribution when they are missing.
