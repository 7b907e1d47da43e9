// pl_packet_parser.sv: rebuilds packets from a stream of line bytes, written from the payload
// specification's "Packet layout": every packet is NUM_CH + 8 bytes from its marker 0xE5;
// between packets a byte equal to the fill byte is fill, any other byte but the marker is junk.
// Keeps each whole packet's bytes in a ring for the scoreboard; a packet cut by reset is
// discarded and counted. Plain module: both simulators.
module pl_packet_parser #(
    parameter integer NUM_CH = 16
) ();
  localparam integer PKT_LEN = NUM_CH + 8;
  localparam integer HDR_LEN = 6;
  localparam [7:0] MARKER = 8'hE5;
  localparam integer RING = 64;

  integer pp_packets;  // whole packets parsed since time 0 (ring write pointer)
  integer pp_bytes;  // bytes taken
  integer pp_fill_bytes;  // fill bytes between packets
  integer pp_junk;  // bytes between packets that are neither fill nor a marker
  integer pp_cut;  // packets cut by a reset before their last byte
  integer pp_pos;  // bytes of the packet being built, 0 between packets
  reg [7:0] pp_fill;
  reg pp_fill_allowed;  // fill may stand between packets (it never does in the data slots)
  reg [7:0] pp_cur[0:PKT_LEN-1];
  reg [7:0] pp_raw[0:RING-1][0:PKT_LEN-1];
  integer pp_last_edge[0:RING-1];  // edge given with the packet's last byte
  integer pp_first_edge[0:RING-1];  // and with its marker
  integer pp_cur_first;

  initial begin
    pp_packets      = 0;
    pp_bytes        = 0;
    pp_fill_bytes   = 0;
    pp_junk         = 0;
    pp_cut          = 0;
    pp_pos          = 0;
    pp_cur_first    = 0;
    pp_fill         = 8'h00;
    pp_fill_allowed = 1'b0;
  end

  task automatic pp_set_fill(input [7:0] fill, input reg allowed);
    pp_fill         = fill;
    pp_fill_allowed = allowed;
  endtask

  // The line was cut (reset): a packet half received is lost.
  task automatic pp_restart();
    if (pp_pos != 0) pp_cut = pp_cut + 1;
    pp_pos = 0;
  endtask

  task automatic pp_byte(input [7:0] value, input integer edge_now);
    integer slot;
    integer pos;
    pp_bytes = pp_bytes + 1;
    if (pp_pos == 0) begin
      if (value == MARKER) begin
        pp_cur_first = edge_now;
        pp_cur[0]    = value;
        pp_pos       = 1;
      end else if (pp_fill_allowed && value == pp_fill) begin
        pp_fill_bytes = pp_fill_bytes + 1;
      end else begin
        pp_junk = pp_junk + 1;
        $display("ERROR: pl_packet_parser: edge %0d: byte %02h between packets", edge_now, value);
      end
    end else begin
      pp_cur[pp_pos] = value;
      pp_pos         = pp_pos + 1;
      if (pp_pos == PKT_LEN) begin
        slot = pp_packets % RING;
        for (pos = 0; pos < PKT_LEN; pos = pos + 1) pp_raw[slot][pos] = pp_cur[pos];
        pp_last_edge[slot]  = edge_now;
        pp_first_edge[slot] = pp_cur_first;
        pp_packets          = pp_packets + 1;
        pp_pos              = 0;
      end
    end
  endtask

  function [7:0] pp_header(input integer packet, input integer pos);
    pp_header = pp_raw[packet%RING][pos];
  endfunction

  function [7:0] pp_code(input integer packet, input integer ch);
    pp_code = pp_raw[packet%RING][HDR_LEN+ch];
  endfunction

  function [7:0] pp_trailer(input integer packet, input integer pos);
    pp_trailer = pp_raw[packet%RING][HDR_LEN+NUM_CH+pos];
  endfunction

endmodule
