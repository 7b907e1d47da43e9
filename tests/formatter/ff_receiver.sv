// ff_receiver.sv: receiver model of the fast_frame_formatter line, written from the specification.
// Predicts each frame from the configuration seen at its commit edge and the input seen at each
// sampling edge; decodes line_out in the frame's line code (RNRZ-L with its own derandomizer of
// 1 + x^14 + x^15) and checks words, cell timing, the strobes, in_ready and the status outputs
// at every clock. Plain module: both simulators.
module ff_receiver (
    input wire        clk,
    input wire        rst_n,
    input wire        in_valid,
    input wire        in_ready,
    input wire [ 7:0] in_data,
    input wire        cfg_enable,
    input wire [31:0] cfg_sync_pattern,
    input wire [ 2:0] cfg_sync_len,
    input wire [10:0] cfg_frame_len,
    input wire [ 8:0] cfg_subframe_len,
    input wire        cfg_sync_complement,
    input wire [ 7:0] cfg_fill,
    input wire [ 2:0] cfg_line_code,
    input wire [15:0] cfg_bit_period,
    input wire        line_out,
    input wire        bit_clk,
    input wire        bit_strobe,
    input wire        frame_start,
    input wire [ 7:0] frame_id,
    input wire        frame_clamped,
    input wire [ 9:0] fill_count,
    input wire [15:0] frames_sent
);
  localparam integer CODE_NRZL = 0;
  localparam integer CODE_NRZM = 1;
  localparam integer CODE_NRZS = 2;
  localparam integer CODE_BIPHL = 3;
  localparam integer CODE_BIPHM = 4;
  localparam integer CODE_BIPHS = 5;
  localparam integer CODE_RNRZL = 6;
  localparam integer CODE_RESERVED = 7;
  localparam integer CODES = 7;
  // Derandomizer start state: every stage 1.
  localparam [14:0] DZ_START = 15'h7fff;
  localparam integer MAX_WORDS = 1024;
  // Errors printed in full; the rest are only counted.
  localparam integer PRINT_LIMIT = 8;

  // ---------------------------------------------------------------- results, read by the tests
  integer rx_errors;
  integer rx_edge;  // rising edges seen; the column before edge k is processed at edge k
  integer rx_frames;  // frames received whole and checked
  integer rx_commits;
  integer rx_data_taken;  // bytes taken at a sampling edge
  integer rx_data_sent;  // data bytes checked on the line
  integer rx_data_lost;  // bytes taken and then cut by a reset
  integer rx_fill_slots;
  integer rx_cells;
  integer rx_resets;
  integer rx_frames_code[0:CODES-1];
  // Frames received per line code at P = 2, 3, 4, 65,536 (index 0 to 3) and odd P (index 4).
  integer rx_frames_cp[0:5*CODES-1];
  integer rx_code7_frames;  // frames committed with line code 7 (reserved, sent as NRZ-L)
  integer rx_rnrz_restarts;  // RNRZ-L frames sent from idle: the derandomizer restarted
  integer rx_rnrz_continued;  // RNRZ-L frames that followed a frame without idle
  integer rx_rnrz_resumed;  // RNRZ-L frames after a frame of another code, no idle between
  integer rx_sync_len_seen[0:4];
  integer rx_complemented;
  integer rx_min_frames[0:4];  // frames of length S + 2, per S
  integer rx_max_frames;  // frames of 1,024 words
  integer rx_all_fill;
  integer rx_all_data;
  integer rx_mixed;
  integer rx_code_changes;  // back-to-back frames with a line code change
  integer rx_clamped;
  integer rx_idle_commits;  // frames committed from an idle line
  integer rx_enable_stops;  // commit edges with enable low
  integer rx_id_wraps;
  integer rx_sub1_frames;
  integer rx_sub256_wraps;  // ID 255 followed by ID 0
  integer rx_sent_saturated;
  integer rx_reset_in_slot[0:3];  // reset while the line carries sync, ID, data; idle
  integer rx_last_idle_gap;  // clocks of idle before the last frame that followed idle
  integer rx_min_idle_gap;
  // Next back-to-back commit edge of the frame on the line, -1 when none is due.
  integer rx_commit_due;
  // Frame last committed: its settings, as the test may want to know them.
  integer rx_last_p;
  integer rx_last_code;
  integer rx_last_len;

  // ---------------------------------------------------------------- frame descriptors
  // cu_: frame on the line (or its cells to come), nx_: frame committed and not yet started.
  reg cu_on;
  integer cu_start;
  integer cu_end;
  integer cu_p;
  integer cu_h;
  integer cu_code;
  integer cu_s;
  integer cu_l;
  integer cu_id;
  reg [7:0] cu_fill;
  reg [31:0] cu_sync;  // the S sync bytes, right-aligned, complemented already when due
  reg cu_clamped;
  integer cu_fill_slots;
  integer cu_data_slots;
  reg cu_committed;  // the next frame's commit edge has passed
  reg [7:0] cu_word[0:MAX_WORDS-1];
  reg cu_word_set[0:MAX_WORDS-1];
  reg cu_word_data[0:MAX_WORDS-1];
  reg [7:0] cu_rx_word;
  integer cu_words_seen;
  integer cu_phase;
  integer cu_cell;
  reg cu_level;
  // Level of the second half-cell: the cell's level, or its mid-cell transition's result.
  reg cu_second;
  // The derandomizer: the last 15 randomized bits of RNRZ-L cells, stage 1 in bit 0.
  reg [14:0] rx_dz_state;
  reg rx_rnrz_seen;  // an RNRZ-L cell since the derandomizer's restart

  reg nx_on;
  integer nx_start;
  integer nx_p;
  integer nx_code;
  integer nx_s;
  integer nx_l;
  integer nx_sub;
  integer nx_id;
  reg [7:0] nx_fill;
  reg [31:0] nx_sync;
  reg nx_clamped;
  reg nx_after_idle;
  reg nx_comp;
  integer cu_sub;
  reg cu_after_idle;

  // ---------------------------------------------------------------- line and status expectations
  integer rx_idle_from;  // edge from which an idle line may commit
  integer rx_rel;  // edges with rst_n high since the last reset
  reg rx_prev_line;
  reg [7:0] ex_frame_id;
  reg ex_clamped;
  integer ex_fill_count;
  integer ex_frames_sent;
  integer rx_rst_count;
  integer rx_changes;
  integer rx_skip;
  integer rx_skip_base;
  integer rx_rst_seen;
  integer rx_last_end;  // edge where the last frame ended into idle, -1 if none

  // Scratch.
  integer col;
  integer rel;
  integer phase;
  integer slot;
  integer bit_index;
  reg level;
  reg bit_value;
  reg exp_ready;
  reg exp_line;
  reg [7:0] exp_word;
  integer sync_len;
  integer frame_len;
  integer sub_len;
  integer period;
  reg clamped;
  integer code;
  integer index;

  task automatic rx_error(input string what);
    rx_errors = rx_errors + 1;
    if (rx_errors <= PRINT_LIMIT) $display("ERROR: ff_receiver: edge %0d: %s", rx_edge, what);
  endtask

  initial begin
    rx_errors         = 0;
    rx_edge           = 0;
    rx_frames         = 0;
    rx_commits        = 0;
    rx_data_taken     = 0;
    rx_data_sent      = 0;
    rx_data_lost      = 0;
    rx_fill_slots     = 0;
    rx_cells          = 0;
    rx_resets         = 0;
    rx_complemented   = 0;
    rx_max_frames     = 0;
    rx_all_fill       = 0;
    rx_all_data       = 0;
    rx_mixed          = 0;
    rx_code_changes   = 0;
    rx_clamped        = 0;
    rx_idle_commits   = 0;
    rx_enable_stops   = 0;
    rx_id_wraps       = 0;
    rx_sub1_frames    = 0;
    rx_sub256_wraps   = 0;
    rx_sent_saturated = 0;
    rx_code7_frames   = 0;
    rx_rnrz_restarts  = 0;
    rx_rnrz_continued = 0;
    rx_rnrz_resumed   = 0;
    rx_last_idle_gap  = -1;
    rx_min_idle_gap   = 1 << 30;
    rx_commit_due     = -1;
    rx_last_p         = 0;
    rx_last_code      = 0;
    rx_last_len       = 0;
    for (index = 0; index < 4; index = index + 1) rx_reset_in_slot[index] = 0;
    for (index = 0; index < CODES; index = index + 1) rx_frames_code[index] = 0;
    for (index = 0; index < 5 * CODES; index = index + 1) rx_frames_cp[index] = 0;
    for (index = 0; index < 5; index = index + 1) begin
      rx_sync_len_seen[index] = 0;
      rx_min_frames[index]    = 0;
    end
    rx_rst_count = 0;
    rx_rst_seen  = 0;
    rx_changes   = 0;
    rx_skip_base = 0;
    rx_clear();
  end

  // Back to the reset state of the block: idle line, status 0, nothing committed.
  task automatic rx_clear();
    cu_on          = 1'b0;
    nx_on          = 1'b0;
    cu_committed   = 1'b0;
    rx_idle_from   = 0;
    rx_rel         = 0;
    rx_prev_line   = 1'b0;
    ex_frame_id    = 8'h00;
    ex_clamped     = 1'b0;
    ex_fill_count  = 0;
    ex_frames_sent = 0;
    rx_commit_due  = -1;
    rx_last_end    = -1;
    rx_skip        = 0;
    rx_dz_state    = DZ_START;
    rx_rnrz_seen   = 1'b0;
  endtask

  always @(negedge rst_n) rx_rst_count = rx_rst_count + 1;

  // Every change of an output, counted after the edge that made it.
  always @(line_out or bit_clk or bit_strobe or frame_start or in_ready or frame_id or
           frame_clamped or fill_count or frames_sent)
    rx_changes = rx_changes + 1;

  // After the clock col, at phase of its cell: the clocks that follow up to the next one where
  // an output may change (bit clock rise at H, cell end, the next in_ready or commit edge) are
  // skipped, each output having been seen at its expected value in clock col.
  task automatic rx_plan_skip(input integer phase_now);
    integer last;
    rx_skip = 0;
    if (phase_now >= 1 && phase_now <= cu_h - 2) last = cu_h - 1;
    else if (phase_now >= cu_h && phase_now <= cu_p - 3) last = cu_p - 2;
    else last = phase_now;
    if (last > phase_now) begin
      rx_skip = last - phase_now;
      if (rx_commit_due >= 0 && rx_commit_due - 1 > col && rx_commit_due - 1 <= col + rx_skip)
        rx_skip = rx_commit_due - 2 - col;
      rx_skip_base = rx_changes;
    end
  endtask

  // The settings of a frame committed at this edge, clamped as the specification's table says.
  task automatic rx_commit(input integer start, input reg after_idle);
    clamped   = 1'b0;
    sync_len  = {29'd0, cfg_sync_len};
    frame_len = {21'd0, cfg_frame_len};
    sub_len   = {23'd0, cfg_subframe_len};
    period    = (cfg_bit_period == 16'd0) ? 65536 : {16'd0, cfg_bit_period};
    if (sync_len < 2) begin
      sync_len = 2;
      clamped  = 1'b1;
    end else if (sync_len > 4) begin
      sync_len = 4;
      clamped  = 1'b1;
    end
    if (frame_len < sync_len + 2) begin
      frame_len = sync_len + 2;
      clamped   = 1'b1;
    end else if (frame_len > 1024) begin
      frame_len = 1024;
      clamped   = 1'b1;
    end
    if (sub_len < 1) begin
      sub_len = 1;
      clamped = 1'b1;
    end else if (sub_len > 256) begin
      sub_len = 256;
      clamped = 1'b1;
    end
    code = {29'd0, cfg_line_code};
    if (code == CODE_RESERVED) begin
      code            = CODE_NRZL;
      clamped         = 1'b1;
      rx_code7_frames = rx_code7_frames + 1;
    end
    if (period == 1) begin
      period  = 2;
      clamped = 1'b1;
    end else if ((code == CODE_BIPHL || code == CODE_BIPHM || code == CODE_BIPHS) &&
                 period % 2 == 1) begin
      period  = period + 1;
      clamped = 1'b1;
    end
    nx_on         = 1'b1;
    nx_start      = start;
    nx_p          = period;
    nx_code       = code;
    nx_s          = sync_len;
    nx_l          = frame_len;
    nx_sub        = sub_len;
    nx_fill       = cfg_fill;
    nx_clamped    = clamped;
    nx_after_idle = after_idle;
    if (after_idle) nx_id = 0;
    else if (cu_id + 1 >= sub_len) nx_id = 0;
    else nx_id = cu_id + 1;
    nx_sync = cfg_sync_pattern & ((sync_len == 4) ? 32'hffff_ffff :
                                  (sync_len == 3) ? 32'h00ff_ffff : 32'h0000_ffff);
    nx_comp = cfg_sync_complement && nx_id == 0;
    if (nx_comp)
      nx_sync = nx_sync ^ ((sync_len == 4) ? 32'hffff_ffff :
                           (sync_len == 3) ? 32'h00ff_ffff : 32'h0000_ffff);
    rx_commits   = rx_commits + 1;
    rx_last_p    = period;
    rx_last_code = code;
    rx_last_len  = frame_len;
  endtask

  function [7:0] rx_expected_word(input integer slot_index);
    if (slot_index < cu_s) rx_expected_word = cu_sync[8*(cu_s-slot_index)-1-:8];
    else if (slot_index == cu_s) rx_expected_word = cu_id[7:0];
    else rx_expected_word = cu_word[slot_index];
  endfunction

  // A frame whose last cell ended at this edge: counted, and its status expected from here on.
  task automatic rx_finish();
    if (cu_words_seen != cu_l)
      rx_error($sformatf("frame ended after %0d words of %0d", cu_words_seen, cu_l));
    rx_frames = rx_frames + 1;
    if (ex_frames_sent < 65535) ex_frames_sent = ex_frames_sent + 1;
    else rx_sent_saturated = rx_sent_saturated + 1;
    ex_fill_count           = cu_fill_slots;
    rx_frames_code[cu_code] = rx_frames_code[cu_code] + 1;
    if (cu_p == 2) rx_frames_cp[5*cu_code] = rx_frames_cp[5*cu_code] + 1;
    if (cu_p == 3) rx_frames_cp[5*cu_code+1] = rx_frames_cp[5*cu_code+1] + 1;
    if (cu_p == 4) rx_frames_cp[5*cu_code+2] = rx_frames_cp[5*cu_code+2] + 1;
    if (cu_p == 65536) rx_frames_cp[5*cu_code+3] = rx_frames_cp[5*cu_code+3] + 1;
    if (cu_p % 2 == 1) rx_frames_cp[5*cu_code+4] = rx_frames_cp[5*cu_code+4] + 1;
    rx_sync_len_seen[cu_s] = rx_sync_len_seen[cu_s] + 1;
    if (cu_l == cu_s + 2) rx_min_frames[cu_s] = rx_min_frames[cu_s] + 1;
    if (cu_l == 1024) rx_max_frames = rx_max_frames + 1;
    if (cu_fill_slots == cu_l - cu_s - 1) rx_all_fill = rx_all_fill + 1;
    else if (cu_fill_slots == 0) rx_all_data = rx_all_data + 1;
    else rx_mixed = rx_mixed + 1;
    if (cu_clamped) rx_clamped = rx_clamped + 1;
    if (cu_sub == 1) rx_sub1_frames = rx_sub1_frames + 1;
    cu_on = 1'b0;
  endtask

  // A bit of the frame on the line, decoded in its cell (at the start, or at mid-cell in
  // Bi-phase-M and -S): into the word, and the word checked at its last bit.
  task automatic rx_take_bit(input reg bit_in);
    cu_rx_word[bit_index] = bit_in;
    if (bit_index == 0) begin
      exp_word = rx_expected_word(slot);
      if (slot > cu_s && !cu_word_set[slot])
        rx_error($sformatf("data slot %0d was never sampled", slot));
      else if (cu_rx_word != exp_word)
        rx_error(
            $sformatf(
            "slot %0d of frame ID %0d: word %02h, expected %02h", slot, cu_id, cu_rx_word, exp_word
            ));
      if (slot > cu_s && cu_word_data[slot]) rx_data_sent = rx_data_sent + 1;
      cu_words_seen = cu_words_seen + 1;
    end
  endtask

  always @(posedge clk) begin
    rx_edge = rx_edge + 1;
    col     = rx_edge - 1;
    if (rx_skip > 0 && rst_n && rx_rst_count == rx_rst_seen) begin
      // A clock of a run inside a cell where no output may change: checked at the run's end by
      // the count of output changes, so that the long periods stay cheap.
      rx_skip      = rx_skip - 1;
      rx_rel       = rx_rel + 1;
      rx_prev_line = line_out;
      cu_phase     = cu_phase + 1;
      if (rx_skip == 0 && rx_changes != rx_skip_base)
        rx_error($sformatf(
                 "an output changed inside a cell, before clock %0d of %0d", cu_phase, cu_p));
    end else if (cu_on && col > cu_start && cu_phase != 0 && cu_phase != cu_h &&
                 cu_phase != cu_p - 1 &&
        col + 1 != rx_commit_due && rst_n && rx_rst_count == rx_rst_seen &&
        {line_out, bit_clk, bit_strobe, frame_start, in_ready, frame_id, frame_clamped,
         fill_count, frames_sent} === {((cu_phase >= cu_h) ? cu_second : cu_level),
                                       cu_phase >= cu_h, 3'b000,
                                       ex_frame_id, ex_clamped, ex_fill_count[9:0],
                                       ex_frames_sent[15:0]}) begin
      // A clock inside a cell with no edge due and every output as expected: the long
      // periods stay cheap. Anything else takes the full path below.
      rx_rel       = rx_rel + 1;
      rx_prev_line = line_out;
      rx_plan_skip(cu_phase);
      cu_phase = cu_phase + 1;
    end else if (!rst_n || rx_rst_count != rx_rst_seen) begin
      // In reset (or after a pulse shorter than a clock): the line idles at once and every
      // output is 0; a frame in progress is cut and its taken bytes are lost.
      if (rx_rst_count != rx_rst_seen || rx_rel > 0) begin
        rx_resets = rx_resets + 1;
        if (!cu_on) rx_reset_in_slot[3] = rx_reset_in_slot[3] + 1;
        else begin
          slot = (col - cu_start) / (8 * cu_p);
          if (col < cu_start) rx_reset_in_slot[0] = rx_reset_in_slot[0] + 1;
          else if (slot < cu_s) rx_reset_in_slot[0] = rx_reset_in_slot[0] + 1;
          else if (slot == cu_s) rx_reset_in_slot[1] = rx_reset_in_slot[1] + 1;
          else rx_reset_in_slot[2] = rx_reset_in_slot[2] + 1;
        end
        rx_data_lost = rx_data_taken - rx_data_sent;
      end
      rx_rst_seen = rx_rst_count;
      if (rx_edge > 2 && {line_out, bit_clk, bit_strobe, frame_start, in_ready, frame_id,
                          frame_clamped, fill_count, frames_sent} !== 40'd0)
        rx_error("an output is not 0 in reset");
      rx_clear();
      rx_rel = rst_n ? 1 : 0;
    end else begin
      rx_rel = rx_rel + 1;
      // Edge col starts a column: the frame on the line may end and the next one begin.
      if (cu_on && col == cu_end) begin
        rx_finish();
        if (!(nx_on && nx_start == col)) begin
          rx_idle_from = col;
          rx_last_end  = col;
        end
      end
      if (nx_on && nx_start == col) begin
        if (nx_after_idle) begin
          if (rx_last_end >= 0) begin
            rx_last_idle_gap = col - rx_last_end;
            if (rx_last_idle_gap < rx_min_idle_gap) rx_min_idle_gap = rx_last_idle_gap;
          end
          // The randomizer is held at its start state while the line is idle.
          rx_dz_state  = DZ_START;
          rx_rnrz_seen = 1'b0;
          if (nx_code == CODE_RNRZL) rx_rnrz_restarts = rx_rnrz_restarts + 1;
        end else begin
          if (nx_code == CODE_RNRZL && cu_code == CODE_RNRZL)
            rx_rnrz_continued = rx_rnrz_continued + 1;
          if (nx_code == CODE_RNRZL && cu_code != CODE_RNRZL && rx_rnrz_seen)
            rx_rnrz_resumed = rx_rnrz_resumed + 1;
          if (nx_code != cu_code) rx_code_changes = rx_code_changes + 1;
          if (nx_id == 0 && cu_id != 0) rx_id_wraps = rx_id_wraps + 1;
          if (nx_id == 0 && cu_id == 255) rx_sub256_wraps = rx_sub256_wraps + 1;
        end
        cu_on         = 1'b1;
        cu_start      = nx_start;
        cu_p          = nx_p;
        cu_h          = nx_p / 2;
        cu_code       = nx_code;
        cu_s          = nx_s;
        cu_l          = nx_l;
        cu_sub        = nx_sub;
        cu_id         = nx_id;
        cu_fill       = nx_fill;
        cu_sync       = nx_sync;
        cu_clamped    = nx_clamped;
        cu_after_idle = nx_after_idle;
        cu_end        = nx_start + 8 * nx_p * nx_l;
        cu_fill_slots = 0;
        cu_data_slots = 0;
        cu_words_seen = 0;
        cu_phase      = 0;
        cu_cell       = 0;
        cu_committed  = 1'b0;
        rx_commit_due = cu_start + 8 * cu_p * (cu_l - 1) - 1;
        for (index = 0; index < cu_l; index = index + 1) cu_word_set[index] = 1'b0;
        ex_frame_id = nx_id[7:0];
        ex_clamped  = nx_clamped;
        if (nx_comp) rx_complemented = rx_complemented + 1;
        nx_on = 1'b0;
      end

      // The column's line, bit clock and strobes.
      exp_ready = 1'b0;
      if (cu_on && col >= cu_start) begin
        // Phase and cell counted from the frame's first cell, not from the design's strobe.
        rel       = col - cu_start;
        phase     = cu_phase;
        slot      = cu_cell / 8;
        bit_index = 7 - cu_cell % 8;
        if (bit_strobe !== (phase == 0))
          rx_error($sformatf("bit_strobe %b in clock %0d of a cell of %0d", bit_strobe, phase, cu_p
                   ));
        if (bit_clk !== (phase >= cu_h))
          rx_error($sformatf("bit_clk %b in clock %0d of a cell of %0d", bit_clk, phase, cu_p));
        if (frame_start !== (rel == 0))
          rx_error($sformatf("frame_start %b in clock %0d of the frame", frame_start, rel));
        if (phase == 0) begin
          level = line_out;
          if ($isunknown(level)) rx_error("line_out unknown");
          case (cu_code)
            CODE_NRZM: bit_value = level ^ rx_prev_line;
            CODE_NRZS: bit_value = ~(level ^ rx_prev_line);
            CODE_RNRZL: begin
              // y XOR stages 14 and 15 of the received randomized bits gives the bit back.
              bit_value    = level ^ rx_dz_state[13] ^ rx_dz_state[14];
              rx_dz_state  = {rx_dz_state[13:0], level};
              rx_rnrz_seen = 1'b1;
            end
            default:   bit_value = level;
          endcase
          // Bi-phase-M and -S: a transition at the start of every cell; the bit at mid-cell.
          if ((cu_code == CODE_BIPHM || cu_code == CODE_BIPHS) && level === rx_prev_line)
            rx_error($sformatf("no transition at the start of a cell, code %0d", cu_code));
          cu_level  = level;
          cu_second = (cu_code == CODE_BIPHL) ? ~level : level;
          rx_cells  = rx_cells + 1;
          if (cu_code != CODE_BIPHM && cu_code != CODE_BIPHS) rx_take_bit(bit_value);
        end else if (phase == cu_h && (cu_code == CODE_BIPHM || cu_code == CODE_BIPHS)) begin
          // A mid-cell transition is a 1 in Bi-phase-M and a 0 in Bi-phase-S.
          if ($isunknown(line_out)) rx_error("line_out unknown");
          cu_second = line_out;
          bit_value = (cu_code == CODE_BIPHM) ? (line_out != cu_level) : (line_out == cu_level);
          rx_take_bit(bit_value);
        end else begin
          exp_line = (phase >= cu_h) ? cu_second : cu_level;
          if (line_out !== exp_line)
            rx_error($sformatf(
                     "line_out %b in clock %0d of a cell of %0d, code %0d",
                     line_out,
                     phase,
                     cu_p,
                     cu_code
                     ));
        end
        // in_ready is high in the clock before the first cell of slots S to L - 2 starts.
        if (phase == cu_p - 1 && bit_index == 0) begin
          slot = slot + 1;
          if (slot >= cu_s && slot <= cu_l - 2) exp_ready = 1'b1;
        end
        if (phase == cu_p - 1) begin
          cu_phase = 0;
          cu_cell  = cu_cell + 1;
        end else begin
          rx_plan_skip(phase);
          cu_phase = cu_phase + 1;
        end
      end else begin
        if ({line_out, bit_clk, bit_strobe, frame_start} !== 4'b0000)
          rx_error($sformatf(
                   "idle line: line_out %b bit_clk %b bit_strobe %b frame_start %b",
                   line_out,
                   bit_clk,
                   bit_strobe,
                   frame_start
                   ));
      end
      rx_prev_line = line_out;

      if (in_ready !== exp_ready)
        rx_error($sformatf("in_ready %b, expected %b", in_ready, exp_ready));
      if (frame_id !== ex_frame_id || frame_clamped !== ex_clamped)
        rx_error($sformatf(
                 "frame_id %0d frame_clamped %b, expected %0d %b",
                 frame_id,
                 frame_clamped,
                 ex_frame_id,
                 ex_clamped
                 ));
      if (fill_count !== ex_fill_count[9:0] || frames_sent !== ex_frames_sent[15:0])
        rx_error($sformatf(
                 "fill_count %0d frames_sent %0d, expected %0d %0d",
                 fill_count,
                 frames_sent,
                 ex_fill_count,
                 ex_frames_sent
                 ));

      // Sampling edge col + 1 of data slot (slot + 1): the byte offered there, or fill.
      if (exp_ready) begin
        if (in_valid === 1'b1) begin
          cu_word[slot+1]      = in_data;
          cu_data_slots        = cu_data_slots + 1;
          rx_data_taken        = rx_data_taken + 1;
          cu_word_data[slot+1] = 1'b1;
        end else begin
          cu_word_data[slot+1] = 1'b0;
          cu_word[slot+1]      = cu_fill;
          cu_fill_slots        = cu_fill_slots + 1;
          rx_fill_slots        = rx_fill_slots + 1;
        end
        cu_word_set[slot+1] = 1'b1;
      end

      // Commit at edge col + 1: back to back at the due edge, or from idle on any edge.
      if (!nx_on) begin
        if (cu_on && !cu_committed && col + 1 == rx_commit_due) begin
          cu_committed  = 1'b1;
          rx_commit_due = -1;
          if (cfg_enable === 1'b1) rx_commit(cu_end, 1'b0);
          else rx_enable_stops = rx_enable_stops + 1;
        end else if ((!cu_on || col + 1 == cu_end) && rx_rel >= 3 && col + 1 >= rx_idle_from &&
                     cfg_enable === 1'b1) begin
          rx_commit(col + 4, 1'b1);
          rx_idle_commits = rx_idle_commits + 1;
        end
      end
    end
  end

endmodule
