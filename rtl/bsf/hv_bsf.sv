module hv_bsf
  import hv_pkg::*;
  import hv_bsf_pkg::*;
#(
    parameter int unsigned BUF_BEATS = 64,
    parameter int unsigned BURST_BEATS = 4,
    parameter int unsigned LOOKBACK_BYTES = 2
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     cmd_pic_start,
    input  pic_cfg_t cmd_pic_cfg,
    input  logic     cmd_eng_clear,
    output logic     bsf_cmd_idle,

    input  logic                           vld_bsf_start_valid,
    output logic                           bsf_vld_start_ready,
    input  bsf_start_t                     vld_bsf_start,
    output bsf_win_t                       bsf_vld_win,
    input  logic        [WIN_OFFSET_W-1:0] vld_bsf_offset,
    input  logic                           vld_bsf_search_valid,
    input  bsf_search_t                    vld_bsf_search,
    output logic                           bsf_vld_found_valid,
    output bsf_found_t                     bsf_vld_found,

    output logic       bsf_mif_rd_req_valid,
    input  logic       mif_bsf_rd_req_ready,
    output mem_req_t   bsf_mif_rd_req,
    input  logic       mif_bsf_rd_rsp_valid,
    input  mem_rdata_t mif_bsf_rd_rsp
);

  localparam int unsigned BEAT_ADDR_W = ADDR_W - 4;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned LEFT_W = COUNT_W + 2;

  // start decode, the start flushes at once and launches two cycles later
  // so that the address arithmetic never follows an input port
  logic start_take;
  logic start_held;
  bsf_start_t start;
  logic launch;
  logic flush;
  logic launch_empty;
  logic [BEAT_ADDR_W-1:0] first_beat;
  logic [ADDR_W-1:0] last_byte;
  logic [ADDR_W-1:0] span_bytes;
  logic signed [LEFT_W-1:0] raw_bits;
  logic signed [LEFT_W-1:0] slice_bits;

  assign bsf_vld_start_ready = 1'b1;
  assign start_take = vld_bsf_start_valid && !cmd_eng_clear;
  assign flush = start_take || cmd_pic_start || launch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_held <= 1'b0;
      launch <= 1'b0;
    end else begin
      start_held <= start_take;
      launch <= start_held && !start_take && !cmd_pic_start && !cmd_eng_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      start <= vld_bsf_start;
    end
  end

  always_ff @(posedge clk) begin
    if (start_held) begin
      launch_empty <= (start.end_addr <= start.addr);
      first_beat <= (start.addr >= ADDR_W'(LOOKBACK_BYTES))
          ? BEAT_ADDR_W'((start.addr - ADDR_W'(LOOKBACK_BYTES)) >> 4) : '0;
      last_byte <= start.end_addr - 1'b1;
      span_bytes <= start.end_addr - start.addr;
    end
  end

  // raw bit count before emulation prevention, saturated far beyond any slice
  always_comb begin
    if (launch_empty) begin
      raw_bits   = '0;
      slice_bits = '0;
    end else if (span_bytes[ADDR_W-1:COUNT_W-4] != '0) begin
      raw_bits   = LEFT_W'({1'b0, {(COUNT_W - 1) {1'b1}}});
      slice_bits = LEFT_W'({1'b0, {(COUNT_W - 1) {1'b1}}});
    end else begin
      raw_bits   = LEFT_W'({span_bytes[COUNT_W-5:0], 3'b000}) - LEFT_W'(start.bit_offset);
      slice_bits = LEFT_W'({span_bytes[COUNT_W-5:0], 3'b000});
    end
  end

  // fetch and prefetch buffer
  logic beat_valid;
  logic beat_ready;
  logic [DATA_W-1:0] beat_data;
  logic fetch_idle;

  hv_bsf_fetch #(
      .BUF_BEATS  (BUF_BEATS),
      .BURST_BEATS(BURST_BEATS)
  ) u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (cmd_eng_clear),
      .flush               (flush),
      .launch              (launch),
      .launch_empty        (launch_empty),
      .launch_first_beat   (first_beat),
      .launch_last_beat    (last_byte[ADDR_W-1:4]),
      .bsf_mif_rd_req_valid(bsf_mif_rd_req_valid),
      .mif_bsf_rd_req_ready(mif_bsf_rd_req_ready),
      .bsf_mif_rd_req      (bsf_mif_rd_req),
      .mif_bsf_rd_rsp_valid(mif_bsf_rd_rsp_valid),
      .mif_bsf_rd_rsp      (mif_bsf_rd_rsp),
      .beat_valid          (beat_valid),
      .beat_ready          (beat_ready),
      .beat_data           (beat_data),
      .fetch_idle          (fetch_idle)
  );

  // byte removal
  logic word_valid;
  logic word_ready;
  logic [31:0] word_bytes;
  logic [2:0] word_count;
  logic [3:0] word_after_drop;
  logic word_pad;
  logic end_known;
  logic [COUNT_W-1:0] end_dropped_bits;
  logic end_has_stop;
  logic [COUNT_W-1:0] end_tail_bits;

  hv_bsf_unstuff u_unstuff (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush || cmd_eng_clear),
      .launch             (launch),
      .launch_mode        (start.mode),
      .launch_empty       (launch_empty),
      .launch_first_beat  (first_beat),
      .launch_start_beat  (start.addr[ADDR_W-1:4]),
      .launch_start_offset(start.addr[3:0]),
      .launch_last_beat   (last_byte[ADDR_W-1:4]),
      .launch_last_offset (last_byte[3:0]),
      .beat_valid         (beat_valid),
      .beat_ready         (beat_ready),
      .beat_data          (beat_data),
      .out_valid          (word_valid),
      .out_ready          (word_ready),
      .out_bytes          (word_bytes),
      .out_count          (word_count),
      .out_after_drop     (word_after_drop),
      .out_pad            (word_pad),
      .end_known          (end_known),
      .end_dropped_bits   (end_dropped_bits),
      .end_has_stop       (end_has_stop),
      .end_tail_bits      (end_tail_bits)
  );

  // marker search and replay
  logic win_flush;
  logic win_launch;
  logic [2:0] win_launch_bit_offset;
  logic signed [LEFT_W-1:0] win_launch_raw_bits;
  logic win_word_valid;
  logic win_word_ready;
  logic [31:0] win_word_bytes;
  logic [2:0] win_word_count;
  logic [3:0] win_word_open;
  logic win_word_pad;
  logic win_dropped;
  logic marker_seen;
  logic signed [LEFT_W-1:0] marker_left;
  logic launch_jpeg;

  assign launch_jpeg = (start.mode == BSF_MODE_JPEG);

  hv_bsf_scan u_scan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush || cmd_eng_clear),
      .launch               (launch),
      .launch_bit_offset    (start.bit_offset),
      .launch_raw_bits      (raw_bits),
      .launch_slice_bits    (slice_bits),
      .word_valid           (word_valid),
      .word_ready           (word_ready),
      .word_bytes           (word_bytes),
      .word_count           (word_count),
      .word_after_drop      (word_after_drop),
      .word_pad             (word_pad),
      .win_flush            (win_flush),
      .win_launch           (win_launch),
      .win_launch_bit_offset(win_launch_bit_offset),
      .win_launch_raw_bits  (win_launch_raw_bits),
      .win_word_valid       (win_word_valid),
      .win_word_ready       (win_word_ready),
      .win_word_bytes       (win_word_bytes),
      .win_word_count       (win_word_count),
      .win_word_open        (win_word_open),
      .win_word_pad         (win_word_pad),
      .drop                 (win_dropped),
      .offset               (vld_bsf_offset),
      .marker_seen          (marker_seen),
      .marker_left          (marker_left),
      .search_valid         (vld_bsf_search_valid),
      .search               (vld_bsf_search),
      .found_valid          (bsf_vld_found_valid),
      .found                (bsf_vld_found)
  );

  // word window, the consumer keeps its own bit offset into it
  hv_bsf_window u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush || cmd_eng_clear || win_flush),
      .launch           (win_launch),
      .launch_jpeg      (launch_jpeg),
      .launch_bit_offset(win_launch_bit_offset),
      .launch_raw_bits  (win_launch_raw_bits),
      .word_valid       (win_word_valid),
      .word_ready       (win_word_ready),
      .word_bytes       (win_word_bytes),
      .word_count       (win_word_count),
      .word_open        (win_word_open),
      .word_pad         (win_word_pad),
      .end_known        (end_known),
      .end_dropped_bits (end_dropped_bits),
      .end_has_stop     (end_has_stop),
      .end_tail_bits    (end_tail_bits),
      .drop             (vld_bsf_offset[WIN_OFFSET_W-1]),
      .dropped          (win_dropped),
      .win              (bsf_vld_win),
      .marker_seen      (marker_seen),
      .marker_left      (marker_left)
  );

  assign bsf_cmd_idle = fetch_idle;

  // the picture configuration is not needed for slice data fetch
  /* verilator lint_off UNUSEDSIGNAL */
  pic_cfg_t unused_cfg;
  assign unused_cfg = cmd_pic_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
