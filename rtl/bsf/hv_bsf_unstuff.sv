module hv_bsf_unstuff
  import hv_pkg::*;
#(
    localparam int unsigned BEAT_ADDR_W = ADDR_W - 4,
    localparam int unsigned LANES = 4,
    localparam int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic launch,
    input bsf_mode_e launch_mode,
    input logic launch_empty,
    input logic [BEAT_ADDR_W-1:0] launch_first_beat,
    input logic [BEAT_ADDR_W-1:0] launch_start_beat,
    input logic [3:0] launch_start_offset,
    input logic [BEAT_ADDR_W-1:0] launch_last_beat,
    input logic [3:0] launch_last_offset,

    input  logic              beat_valid,
    output logic              beat_ready,
    input  logic [DATA_W-1:0] beat_data,

    output logic               out_valid,
    input  logic               out_ready,
    output logic [8*LANES-1:0] out_bytes,
    output logic [        2:0] out_count,
    output logic [  LANES-1:0] out_after_drop,
    output logic               out_pad,
    output logic               end_known,
    output logic [COUNT_W-1:0] end_dropped_bits,
    output logic               end_has_stop,
    output logic [COUNT_W-1:0] end_tail_bits
);

  localparam int unsigned GROUPS = BEAT_BYTES / LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_RUN,
    PHASE_DONE
  } phase_e;

  phase_e phase;
  bsf_mode_e mode;
  logic [BEAT_ADDR_W-1:0] start_beat;
  logic [3:0] start_offset;
  logic [BEAT_ADDR_W-1:0] last_beat;
  logic [3:0] last_offset;

  // current beat
  logic beat_held;
  logic [DATA_W-1:0] beat_bytes;
  logic [BEAT_ADDR_W-1:0] beat_addr;  // address of the next beat to load
  logic [GROUP_W-1:0] group;
  logic beat_before_start;
  logic beat_is_start;
  logic beat_is_last;

  // raw history of the two bytes before the group
  logic prev_zero_1;
  logic prev_zero_2;
  logic prev_ff_1;
  logic prev_drop_1;

  // counters of the emitted stream
  logic [COUNT_W-1:0] rbsp_bytes;
  logic [COUNT_W-1:0] dropped_bytes;
  logic nz_seen;
  logic [COUNT_W-1:0] nz_index;
  logic [2:0] nz_low_bit;

  // byte classification
  logic [LANES-1:0][7:0] lane_byte;
  logic [LANES-1:0] lane_zero;
  logic [LANES-1:0] lane_ff;
  logic [LANES-1:0] lane_pre;
  logic [LANES-1:0] lane_post;
  logic [LANES-1:0] lane_drop;
  logic [LANES-1:0] lane_keep;
  logic [LANES-1:0] lane_after_drop;
  logic [3:0] lane_offset[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic zero_1;
      logic zero_2;
      logic ff_1;
      lane_byte[lane] = beat_bytes[8*(LANES*group+lane)+:8];
      lane_zero[lane] = (lane_byte[lane] == 8'h00);
      lane_ff[lane] = (lane_byte[lane] == 8'hff);
      lane_offset[lane] = 4'({group, 2'(lane)});
      zero_1 = (lane >= 1) ? lane_zero[(lane+LANES-1)%LANES] : prev_zero_1;
      zero_2 = (lane >= 2) ? lane_zero[(lane+LANES-2)%LANES]
             : (lane == 1) ? prev_zero_1 : prev_zero_2;
      ff_1 = (lane >= 1) ? lane_ff[(lane+LANES-1)%LANES] : prev_ff_1;
      lane_pre[lane] = beat_before_start || (beat_is_start && (lane_offset[lane] < start_offset));
      lane_post[lane] = beat_is_last && (lane_offset[lane] > last_offset);
      unique case (mode)
        BSF_MODE_H264: lane_drop[lane] = (lane_byte[lane] == 8'h03) && zero_1 && zero_2;
        BSF_MODE_JPEG: lane_drop[lane] = lane_zero[lane] && ff_1;
        default: lane_drop[lane] = 1'b0;
      endcase
      lane_keep[lane] = !lane_pre[lane] && !lane_post[lane] && !lane_drop[lane];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_after_drop[lane] = (lane >= 1) ? lane_drop[(lane+LANES-1)%LANES] : prev_drop_1;
    end
  end

  // compaction, kept bytes packed MSB first and zero behind
  logic [8*LANES-1:0] packed_bytes;
  logic [2:0] packed_count;
  logic [LANES-1:0] packed_after_drop;
  logic [LANES-1:0] dropped_in_group;
  logic group_has_nz;
  logic [2:0] group_nz_rank;
  logic [2:0] group_nz_low_bit;

  always_comb begin
    packed_bytes = '0;
    packed_after_drop = '0;
    packed_count = '0;
    group_has_nz = 1'b0;
    group_nz_rank = '0;
    group_nz_low_bit = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_keep[lane]) begin
        if (!lane_zero[lane]) begin
          group_has_nz  = 1'b1;
          group_nz_rank = packed_count;
          for (int b = 7; b >= 0; b--) begin
            if (lane_byte[lane][b]) begin
              group_nz_low_bit = 3'(b);
            end
          end
        end
        packed_bytes[8*(LANES-1-32'(packed_count))+:8] = lane_byte[lane];
        packed_after_drop[LANES-1-32'(packed_count)] = lane_after_drop[lane];
        packed_count = packed_count + 1'b1;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      dropped_in_group[lane] = !lane_pre[lane] && !lane_post[lane] && lane_drop[lane];
    end
  end

  logic [2:0] dropped_count;
  always_comb begin
    dropped_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      dropped_count = dropped_count + 3'(dropped_in_group[lane]);
    end
  end

  // group step
  logic out_free;
  logic step;
  logic group_last;
  logic beat_last_group;

  assign out_free = !out_valid || out_ready;
  assign step = (phase == PHASE_RUN) && beat_held && out_free && !flush;
  assign group_last = beat_is_last && (group == last_offset[3:2]);
  assign beat_last_group = (group == GROUP_W'(GROUPS - 1)) || group_last;
  assign beat_ready = (phase == PHASE_RUN) && !flush && (!beat_held || (step && beat_last_group && !group_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
      beat_held <= 1'b0;
      group <= '0;
      beat_addr <= '0;
      prev_zero_1 <= 1'b0;
      prev_zero_2 <= 1'b0;
      prev_ff_1 <= 1'b0;
      prev_drop_1 <= 1'b0;
    end else if (launch) begin
      phase <= launch_empty ? PHASE_DONE : PHASE_RUN;
      beat_held <= 1'b0;
      group <= '0;
      beat_addr <= launch_first_beat;
      prev_zero_1 <= 1'b0;
      prev_zero_2 <= 1'b0;
      prev_ff_1 <= 1'b0;
      prev_drop_1 <= 1'b0;
    end else if (flush) begin
      phase <= PHASE_IDLE;
      beat_held <= 1'b0;
    end else begin
      if (beat_valid && beat_ready) begin
        beat_held <= 1'b1;
        group <= '0;
        beat_addr <= beat_addr + 1'b1;
      end else if (step) begin
        group <= group + 1'b1;
        if (beat_last_group) begin
          beat_held <= 1'b0;
        end
      end
      if (step) begin
        prev_zero_1 <= lane_zero[LANES-1];
        prev_zero_2 <= lane_zero[LANES-2];
        prev_ff_1   <= lane_ff[LANES-1];
        prev_drop_1 <= lane_drop[LANES-1];
        if (group_last) begin
          phase <= PHASE_DONE;
        end
      end
    end
  end

  // beat position flags, taken with the beat
  always_ff @(posedge clk) begin
    if (beat_valid && beat_ready) begin
      beat_bytes <= beat_data;
      beat_before_start <= (beat_addr < start_beat);
      beat_is_start <= (beat_addr == start_beat);
      beat_is_last <= (beat_addr == last_beat);
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      mode <= launch_mode;
      start_beat <= launch_start_beat;
      start_offset <= launch_start_offset;
      last_beat <= launch_last_beat;
      last_offset <= launch_last_offset;
    end
  end

  // output word, zero padding once the end is passed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (launch || flush) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= step || (phase == PHASE_DONE);
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      out_pad <= (phase == PHASE_DONE);
      if (phase == PHASE_DONE) begin
        out_bytes <= '0;
        out_count <= 3'(LANES);
        out_after_drop <= '0;
      end else begin
        out_bytes <= packed_bytes;
        out_count <= packed_count;
        out_after_drop <= packed_after_drop;
      end
    end
  end

  // end of the stream, stop bit and removed bytes, known with the last word
  logic [COUNT_W-1:0] rbsp_bytes_next;
  logic [COUNT_W-1:0] dropped_bytes_next;
  logic nz_seen_next;
  logic [COUNT_W-1:0] nz_index_next;
  logic [2:0] nz_low_bit_next;

  assign rbsp_bytes_next = rbsp_bytes + COUNT_W'(packed_count);
  assign dropped_bytes_next = dropped_bytes + COUNT_W'(dropped_count);
  assign nz_seen_next = nz_seen || group_has_nz;
  assign nz_index_next = group_has_nz ? rbsp_bytes + COUNT_W'(group_nz_rank) : nz_index;
  assign nz_low_bit_next = group_has_nz ? group_nz_low_bit : nz_low_bit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbsp_bytes <= '0;
      dropped_bytes <= '0;
      nz_seen <= 1'b0;
      nz_index <= '0;
      nz_low_bit <= '0;
      end_known <= 1'b0;
    end else if (launch || flush) begin
      rbsp_bytes <= '0;
      dropped_bytes <= '0;
      nz_seen <= 1'b0;
      end_known <= launch && launch_empty;
    end else if (step) begin
      rbsp_bytes <= rbsp_bytes_next;
      dropped_bytes <= dropped_bytes_next;
      nz_seen <= nz_seen_next;
      nz_index <= nz_index_next;
      nz_low_bit <= nz_low_bit_next;
      if (group_last) begin
        end_known <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      end_dropped_bits <= '0;
      end_has_stop <= 1'b0;
      end_tail_bits <= '0;
    end else if (step && group_last) begin
      end_dropped_bits <= COUNT_W'({dropped_bytes_next, 3'b000});
      end_has_stop <= nz_seen_next;
      end_tail_bits <= COUNT_W'({rbsp_bytes_next - nz_index_next - 1'b1, 3'b000})
          + COUNT_W'(nz_low_bit_next) + 1'b1;
    end
  end

endmodule
