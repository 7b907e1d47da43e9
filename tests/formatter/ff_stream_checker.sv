// ff_stream_checker.sv: bound checker of the fast_frame_formatter input stream, written from the
// specification. Source-side faults (valid withdrawn or data changed before the handshake) are
// reported with $warning and counted, never assumed away. Verilator builds only.
module ff_stream_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic       in_ready,
    input logic [7:0] in_data,
    input logic       sr_run,
    input logic       sq_pend_q,
    input logic [1:0] sq_kind_q
);
  `include "ff_defs.vh"

  // Low at the first edge only: declared with a value, so that flops which the reset has not
  // reached yet (random initial state) are not checked there.
  logic sc_armed_q = 1'b0;
  logic sc_off;

  always @(posedge clk) sc_armed_q <= 1'b1;
  assign sc_off = !rst_n || !sc_armed_q;


  logic        sc_wait_q;
  logic [ 7:0] sc_data_q;
  logic [31:0] sc_unstable_cnt_q;
  // Declared with a value so that the first edge of a run that starts in reset is not checked
  // against flops the reset has not reached yet.
  logic        sc_rst_prev_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_wait_q         <= 1'b0;
      sc_data_q         <= 8'h00;
      sc_unstable_cnt_q <= 32'd0;
    end else begin
      if (sc_wait_q && (!in_valid || in_data != sc_data_q)) begin
        sc_unstable_cnt_q <= sc_unstable_cnt_q + 1'b1;
        if (sc_unstable_cnt_q < 4)
          $warning(
              "ff_stream_checker: in_valid or in_data changed before the handshake (reported)"
          );
      end
      sc_wait_q <= in_valid && !in_ready;
      sc_data_q <= in_data;
    end
  end

  always @(posedge clk) sc_rst_prev_q <= !rst_n;

  // One clock per data slot; data slots are a word time (16 clocks or more) apart.
  a_ready_one_clock :
  assert property (@(posedge clk) disable iff (sc_off) in_ready |=> !in_ready)
  else $error("ff_stream_checker: a_ready_one_clock: in_ready high two clocks in a row");

  // The slot decided at the edge that raised in_ready, and loaded at the handshake edge, is data.
  a_ready_data_slot :
  assert property (@(posedge clk) disable iff (sc_off) in_ready |-> sq_pend_q &&
      sq_kind_q == FF_KIND_DATA)
  else $error("ff_stream_checker: a_ready_data_slot: in_ready without a pending data slot");

  // A data slot is sampled at a cell start inside a frame: never while the line is idle.
  a_ready_running :
  assert property (@(posedge clk) disable iff (sc_off) in_ready |-> sr_run)
  else $error("ff_stream_checker: a_ready_running: in_ready while the line is idle");

  a_ready_reset :
  assert property (@(posedge clk) !rst_n && sc_rst_prev_q |-> !in_ready)
  else $error("ff_stream_checker: a_ready_reset: in_ready high in reset");

  final begin
    if (sc_unstable_cnt_q != 0)
      $display("ff_stream_checker: %0d unstable offers reported", sc_unstable_cnt_q);
  end

endmodule
