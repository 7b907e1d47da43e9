// bs_timing_tests.svh: tests of tb_pcm_bit_sync, included in its module body: the half-bit flip
// next to each cell event (bs_flip_edges), restarts that change the rate next to a wrap
// (bs_rate_restart).

  task automatic run_bs_flip_edges();
    tb_fail("not_written");
  endtask

  task automatic run_bs_rate_restart();
    tb_fail("not_written");
  endtask
