module hv_bsf_scan
  import hv_pkg::*;
  import hv_bsf_pkg::*;
#(
    localparam int unsigned LANES = 4,
    localparam int unsigned WORD_W = 8 * LANES,
    localparam int unsigned HIST_BYTES = 32,
    localparam int unsigned REPLAY_W = 6,
    localparam int unsigned POS_W = 32,
    localparam int unsigned BIT_POS_W = POS_W + 3,
    localparam int unsigned CTX_BYTES = 8,
    localparam int unsigned CTX_W = 8 * CTX_BYTES,
    localparam int unsigned LEFT_W = 34
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic launch,
    input logic [2:0] launch_bit_offset,
    input logic signed [LEFT_W-1:0] launch_raw_bits,
    input logic signed [LEFT_W-1:0] launch_slice_bits,

    input  logic              word_valid,
    output logic              word_ready,
    input  logic [WORD_W-1:0] word_bytes,
    input  logic [       2:0] word_count,
    input  logic [ LANES-1:0] word_after_drop,
    input  logic              word_pad,

    output logic                     win_flush,
    output logic                     win_launch,
    output logic        [       2:0] win_launch_bit_offset,
    output logic signed [LEFT_W-1:0] win_launch_raw_bits,
    output logic                     win_word_valid,
    input  logic                     win_word_ready,
    output logic        [WORD_W-1:0] win_word_bytes,
    output logic        [       2:0] win_word_count,
    output logic        [ LANES-1:0] win_word_open,
    output logic                     win_word_pad,

    input logic                           drop,
    input logic        [WIN_OFFSET_W-1:0] offset,
    input logic                           marker_seen,
    input logic signed [      LEFT_W-1:0] marker_left,

    input  logic        search_valid,
    input  bsf_search_t search,
    output logic        found_valid,
    output bsf_found_t  found
);

  typedef enum logic [1:0] {
    MODE_PASS,
    MODE_SEEK,
    MODE_STOP
  } mode_e;

  mode_e mode;
  logic  cancel;

  assign cancel = launch || flush;

  // stream positions in bytes from the start address
  logic [POS_W-1:0] live_pos;
  logic [BIT_POS_W-1:0] base_bits;
  logic [BIT_POS_W-1:0] head_bits;
  logic signed [LEFT_W-1:0] slice_bits;

  // bytes already taken from hv_bsf_unstuff, newest in entry 0
  logic [HIST_BYTES-1:0][7:0] hist_bytes;
  logic [HIST_BYTES-1:0] hist_drop;
  logic [REPLAY_W-1:0] replay;

  // source register, fed from the history first and then from hv_bsf_unstuff
  logic src_valid;
  logic [WORD_W-1:0] src_bytes;
  logic [2:0] src_count;
  logic [LANES-1:0] src_drop;
  logic src_pad;

  logic src_take;
  logic src_load;
  logic from_history;
  logic take_live;
  logic [WORD_W-1:0] replay_bytes;
  logic [LANES-1:0] replay_drop;
  logic [2:0] replay_count;

  assign src_take = (mode == MODE_PASS) ? win_word_valid && win_word_ready : (mode == MODE_SEEK);
  assign src_load = (mode != MODE_STOP) && !search_valid && (!src_valid || src_take);
  assign from_history = (replay != '0);
  assign take_live = src_load && !from_history && word_valid;
  assign word_ready = src_load && !from_history;

  always_comb begin
    replay_bytes = '0;
    replay_drop  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (REPLAY_W'(lane) < replay) begin
        replay_bytes[WORD_W-8-8*lane+:8] = hist_bytes[32'(replay)-1-lane];
        replay_drop[LANES-1-lane] = hist_drop[32'(replay)-1-lane];
      end
    end
    replay_count = (replay >= REPLAY_W'(LANES)) ? 3'(LANES) : 3'(replay);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_valid <= 1'b0;
    end else if (cancel || search_valid || (mode == MODE_STOP)) begin
      src_valid <= 1'b0;
    end else if (src_load) begin
      src_valid <= from_history || word_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (src_load) begin
      if (from_history) begin
        src_bytes <= replay_bytes;
        src_count <= replay_count;
        src_drop  <= replay_drop;
        src_pad   <= 1'b0;
      end else begin
        src_bytes <= word_bytes;
        src_count <= word_count;
        src_drop  <= word_after_drop;
        src_pad   <= word_pad;
      end
    end
  end

  // history shift
  logic hist_shift;

  assign hist_shift = take_live && !word_pad;

  always_ff @(posedge clk) begin
    if (hist_shift) begin
      for (int entry = 0; entry < HIST_BYTES; entry++) begin
        if (entry < 32'(word_count)) begin
          hist_bytes[entry] <= word_bytes[8*(LANES-32'(word_count)+entry)+:8];
          hist_drop[entry]  <= word_after_drop[LANES-32'(word_count)+entry];
        end else begin
          hist_bytes[entry] <= hist_bytes[entry-32'(word_count)];
          hist_drop[entry]  <= hist_drop[entry-32'(word_count)];
        end
      end
    end
  end

  // search start, the rewind goes back to the byte under the consumer's offset.
  // A search from beyond the window's first marker starts at that marker instead, so the
  // marker that a failing jpeg MCU has read into is not passed over.
  logic head_at_marker;

  assign head_at_marker = marker_seen && !search.keep && (marker_left < $signed(LEFT_W'(offset)));
  assign head_bits = head_at_marker ? base_bits + BIT_POS_W'(marker_left)
                                    : base_bits + BIT_POS_W'(offset);

  logic [REPLAY_W-1:0] head_back;
  logic head_past_end;

  assign head_back = live_pos[REPLAY_W-1:0] - head_bits[REPLAY_W+2:3];
  assign head_past_end = head_back[REPLAY_W-1];

  // result pipeline
  logic [2:0] stop_stage;
  logic [BIT_POS_W-1:0] resume_bits;
  logic [REPLAY_W-1:0] resume_replay;
  logic signed [LEFT_W-1:0] resume_raw_bits;
  logic seek_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode <= MODE_PASS;
      replay <= '0;
      live_pos <= '0;
      base_bits <= '0;
    end else if (cancel) begin
      mode <= MODE_PASS;
      replay <= '0;
      live_pos <= '0;
      base_bits <= '0;
    end else begin
      if (search_valid) begin
        mode   <= MODE_SEEK;
        replay <= head_past_end ? '0 : head_back;
      end else if (seek_stop) begin
        mode <= MODE_STOP;
      end else if (stop_stage[2]) begin
        mode   <= MODE_PASS;
        replay <= resume_replay;
      end else if (src_load && from_history) begin
        replay <= replay - REPLAY_W'(replay_count);
      end
      if (hist_shift) begin
        live_pos <= live_pos + POS_W'(word_count);
      end
      if (stop_stage[2]) begin
        base_bits <= {resume_bits[BIT_POS_W-1:3], 3'b000};
      end else if (drop) begin
        base_bits <= base_bits + BIT_POS_W'(32);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      slice_bits <= launch_slice_bits;
    end
  end

  // request fields
  bsf_find_e kind;
  logic keep;
  logic [4:0] zeros;
  logic [RESYNC_ZEROS_MAX-RESYNC_ZEROS_MIN-1:0] extra_zeros;

  always_ff @(posedge clk) begin
    if (search_valid) begin
      kind  <= search.kind;
      keep  <= search.keep;
      zeros <= search.zeros;
      for (int bit_index = 0; bit_index < RESYNC_ZEROS_MAX - RESYNC_ZEROS_MIN; bit_index++) begin
        extra_zeros[bit_index] <= (32'(search.zeros) > RESYNC_ZEROS_MIN + bit_index);
      end
    end
  end

  // context of the last eight bytes, newest in the low byte
  logic e1_valid;
  logic e1_pad;
  logic [2:0] e1_count;
  logic [POS_W-1:0] scan_end;
  logic [CTX_W-1:0] ctx_bytes;
  logic [CTX_W-1:0] ctx_bits;
  logic [CTX_BYTES-1:0] ctx_valid;
  logic [CTX_BYTES-1:0] ctx_drop;
  logic first_pending;
  logic [2:0] first_skip;

  logic seek_take;
  logic [2:0] new_count;
  logic [WORD_W-1:0] new_bits;
  logic [LANES-1:0] new_valid;

  assign seek_take = (mode == MODE_SEEK) && src_valid;
  assign new_count = src_pad ? 3'd0 : src_count;

  // bits before the search start read as ones, so no run of zeros begins there
  always_comb begin
    new_bits  = src_bytes;
    new_valid = '1;
    if (first_pending) begin
      new_bits[WORD_W-1-:8] = src_bytes[WORD_W-1-:8] | ~(8'hff >> first_skip);
      new_valid[LANES-1] = (first_skip == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
      first_pending <= 1'b0;
    end else if (cancel) begin
      e1_valid <= 1'b0;
      first_pending <= 1'b0;
    end else if (search_valid) begin
      e1_valid <= 1'b0;
      first_pending <= 1'b1;
    end else begin
      e1_valid <= seek_take;
      if (seek_take && (new_count != '0)) begin
        first_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (search_valid) begin
      scan_end   <= head_past_end ? live_pos : POS_W'(head_bits[BIT_POS_W-1:3]);
      first_skip <= head_past_end ? '0 : head_bits[2:0];
      ctx_bytes  <= '0;
      ctx_bits   <= '1;
      ctx_valid  <= '0;
      ctx_drop   <= '0;
    end else if (seek_take) begin
      e1_pad <= src_pad;
      e1_count <= new_count;
      scan_end <= scan_end + POS_W'(new_count);
      ctx_bytes <= CTX_W'({ctx_bytes, src_bytes} >> (8 * (LANES - 32'(new_count))));
      ctx_bits <= CTX_W'({ctx_bits, new_bits} >> (8 * (LANES - 32'(new_count))));
      ctx_valid <= CTX_BYTES'({ctx_valid, new_valid} >> (LANES - 32'(new_count)));
      ctx_drop <= CTX_BYTES'({ctx_drop, src_drop} >> (LANES - 32'(new_count)));
    end
  end

  // marker ends among the new bytes, slot 0 is the newest
  logic [ LANES-1:0] byte_hit;
  logic [WORD_W-1:0] bit_hit;

  always_comb begin
    for (int slot = 0; slot < LANES; slot++) begin
      logic start_code;
      logic [7:0] code;
      code = ctx_bytes[8*slot+:8];
      start_code = (ctx_bytes[8*(slot+1)+:24] == 24'h000001) && (&ctx_valid[slot+1+:3]);
      unique case (kind)
        BSF_FIND_START: byte_hit[slot] = start_code;
        BSF_FIND_SLICE: byte_hit[slot] = start_code && (code != 8'h00) && (code <= 8'haf);
        BSF_FIND_JPEG:
        byte_hit[slot] = (ctx_bytes[8*(slot+1)+:8] == 8'hff) && ctx_valid[slot+1]
            && (code != 8'h00) && (code != 8'hff) && !ctx_drop[slot];
        default: byte_hit[slot] = 1'b0;
      endcase
      byte_hit[slot] = byte_hit[slot] && (slot < 32'(e1_count));
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      bit_hit[bit_index] = (kind == BSF_FIND_RESYNC) && ctx_bits[bit_index]
          && (ctx_bits[bit_index+1+:RESYNC_ZEROS_MIN] == '0)
          && ((ctx_bits[bit_index+1+RESYNC_ZEROS_MIN+:RESYNC_ZEROS_MAX-RESYNC_ZEROS_MIN]
               & extra_zeros) == '0)
          && (bit_index < 8 * 32'(e1_count));
    end
  end

  // the oldest end wins
  logic [1:0] byte_slot;
  logic [4:0] bit_slot;
  logic [5:0] hit_back;
  logic [2:0] byte_back;
  logic hit;

  always_comb begin
    byte_slot = '0;
    for (int slot = 0; slot < LANES; slot++) begin
      if (byte_hit[slot]) begin
        byte_slot = 2'(slot);
      end
    end
    bit_slot = '0;
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      if (bit_hit[bit_index]) begin
        bit_slot = 5'(bit_index);
      end
    end
    hit = (byte_hit != '0) || (bit_hit != '0);
  end

  // resume point in bits back from the end of the word
  always_comb begin
    if (!keep) begin
      byte_back = 3'(byte_slot);
    end else if (kind == BSF_FIND_JPEG) begin
      byte_back = 3'(byte_slot) + 3'd2;
    end else begin
      byte_back = 3'(byte_slot) + 3'd4;
    end
    if (kind == BSF_FIND_RESYNC) begin
      hit_back = keep ? 6'(bit_slot) + 6'(zeros) + 6'd1 : 6'(bit_slot);
    end else begin
      hit_back = {byte_back, 3'b000};
    end
  end

  assign seek_stop = (mode == MODE_SEEK) && e1_valid && (hit || e1_pad);

  logic [5:0] stop_back;
  logic [POS_W-1:0] stop_end;

  always_ff @(posedge clk) begin
    if (seek_stop) begin
      found.found <= hit;
      found.code <= (kind == BSF_FIND_RESYNC || !hit) ? 8'h00 : ctx_bytes[8*byte_slot+:8];
      stop_back <= hit ? hit_back : '0;
      stop_end <= scan_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_stage  <= '0;
      found_valid <= 1'b0;
    end else if (cancel) begin
      stop_stage  <= '0;
      found_valid <= 1'b0;
    end else begin
      stop_stage  <= {stop_stage[1:0], seek_stop};
      found_valid <= stop_stage[2];
    end
  end

  always_ff @(posedge clk) begin
    if (stop_stage[0]) begin
      resume_bits <= {stop_end, 3'b000} - BIT_POS_W'(stop_back);
    end
    if (stop_stage[1]) begin
      resume_replay   <= live_pos[REPLAY_W-1:0] - resume_bits[REPLAY_W+2:3];
      resume_raw_bits <= slice_bits - LEFT_W'(resume_bits);
    end
  end

  // window restart at the resume point
  assign win_flush = search_valid;
  assign win_launch = launch || stop_stage[2];
  assign win_launch_bit_offset = launch ? launch_bit_offset : resume_bits[2:0];
  assign win_launch_raw_bits = launch ? launch_raw_bits : resume_raw_bits;

  assign win_word_valid = src_valid && (mode == MODE_PASS);
  assign win_word_bytes = src_bytes;
  assign win_word_count = src_count;
  assign win_word_pad = src_pad;

  // a byte follows its predecessor directly when no byte was removed between them
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      win_word_open[LANES-1-lane] = (lane < 32'(src_count)) && !src_drop[LANES-1-lane] && !src_pad;
    end
  end

endmodule
