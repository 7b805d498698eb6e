module hv_cmd_ref
  import hv_pkg::*;
  import hv_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // table to load, one at a time
    input  logic              slice_ref_start_valid,
    input  logic [ADDR_W-1:0] slice_ref_start_addr,
    input  logic [SLOT_W-1:0] slice_ref_start_slot,
    input  logic              slice_ref_start_weights,
    input  logic              slice_ref_clear,
    output logic              ref_slice_busy,
    output logic              ref_slice_done_valid,
    output logic              ref_slice_done_error,

    // bursts through the request engine of hv_cmd_fetch
    output logic                                 ref_fetch_want,
    output logic [                   ADDR_W-1:0] ref_fetch_addr,
    output logic [$clog2(MAX_BURST_BEATS+1)-1:0] ref_fetch_beats,
    input  logic                                 fetch_ref_issue_valid,
    input  logic [$clog2(MAX_BURST_BEATS+1)-1:0] fetch_ref_issue_beats,
    input  logic                                 fetch_ref_beat_valid,
    input  logic [                   DATA_W-1:0] fetch_ref_beat_data,
    input  logic                                 fetch_ref_beat_error,

    // table words to the parse stage and hv_mvp
    output logic        cmd_ref_wr_valid,
    output ref_tbl_wr_t cmd_ref_wr
);

  localparam int unsigned REQ_BEATS_W = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned BEAT_W = $clog2(REF_BEATS + 1);
  localparam int unsigned WORD_W = $clog2(REF_WORDS + 1);
  localparam int unsigned BUF_PTR_W = $clog2(REF_BUF_BEATS);
  localparam int unsigned BUF_CNT_W = $clog2(REF_BUF_BEATS + 1);
  localparam int unsigned PAGE_BEATS_W = 9;

  logic active_q;
  logic [SLOT_W-1:0] slot_q;
  logic error_q;

  // request side
  logic [ADDR_W-1:0] addr_q;
  logic [BEAT_W-1:0] req_rem_q;
  logic tail_pending_q;
  logic skip_weights_q;
  logic [BUF_CNT_W-1:0] credit_q;
  logic [PAGE_BEATS_W-1:0] page_left;
  logic [REQ_BEATS_W-1:0] want_beats;

  // buffer
  logic [BUF_PTR_W-1:0] wr_ptr_q;
  logic [BUF_PTR_W-1:0] rd_ptr_q;
  logic [BUF_CNT_W-1:0] stored_q;
  logic buf_rd_en;
  logic [DATA_W-1:0] buf_rd_data;

  // word output
  logic rd_pending_q;
  logic beat_valid_q;
  logic [DATA_W-1:0] beat_q;
  logic [1:0] word_sel_q;
  logic [WORD_W-1:0] word_q;
  logic last_word;

  // burst size
  always_comb begin
    page_left  = PAGE_BEATS_W'(256) - PAGE_BEATS_W'(addr_q[11:4]);
    want_beats = REQ_BEATS_W'(MAX_BURST_BEATS);
    if (BEAT_W'(want_beats) > req_rem_q) want_beats = REQ_BEATS_W'(req_rem_q);
    if (PAGE_BEATS_W'(want_beats) > page_left) want_beats = REQ_BEATS_W'(page_left);
  end

  assign ref_fetch_want = active_q && (req_rem_q != '0) &&
      (credit_q >= BUF_CNT_W'(want_beats)) && !slice_ref_clear;
  assign ref_fetch_addr = addr_q;
  assign ref_fetch_beats = want_beats;

  assign buf_rd_en = active_q && (stored_q != '0) && !rd_pending_q &&
      (!beat_valid_q || word_sel_q == 2'd2);
  assign last_word = beat_valid_q && (word_q == WORD_W'(REF_WORDS - 1));

  assign ref_slice_busy = active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      slot_q <= '0;
      error_q <= 1'b0;
      addr_q <= '0;
      req_rem_q <= '0;
      tail_pending_q <= 1'b0;
      skip_weights_q <= 1'b0;
      credit_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      rd_pending_q <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_q <= '0;
      word_sel_q <= '0;
      word_q <= '0;
      ref_slice_done_valid <= 1'b0;
      ref_slice_done_error <= 1'b0;
    end else begin
      ref_slice_done_valid <= 1'b0;
      if (slice_ref_clear) begin
        active_q <= 1'b0;
        rd_pending_q <= 1'b0;
        beat_valid_q <= 1'b0;
      end else if (slice_ref_start_valid && !active_q) begin
        active_q <= 1'b1;
        slot_q <= slice_ref_start_slot;
        error_q <= 1'b0;
        addr_q <= slice_ref_start_addr;
        req_rem_q <= slice_ref_start_weights ? BEAT_W'(REF_BEATS) : BEAT_W'(REF_LIST_BEATS);
        tail_pending_q <= !slice_ref_start_weights;
        skip_weights_q <= !slice_ref_start_weights;
        credit_q <= BUF_CNT_W'(REF_BUF_BEATS);
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        stored_q <= '0;
        rd_pending_q <= 1'b0;
        beat_valid_q <= 1'b0;
        word_sel_q <= '0;
        word_q <= '0;
      end else if (active_q) begin
        // requests and buffer room
        // the weights are left out when the slice does not use them, so the lists are followed
        // by the denominators and the co-located map
        if (fetch_ref_issue_valid && tail_pending_q &&
            req_rem_q == BEAT_W'(fetch_ref_issue_beats)) begin
          addr_q <= addr_q + ADDR_W'({fetch_ref_issue_beats, 4'h0}) +
              ADDR_W'(REF_WEIGHT_BEATS * BEAT_BYTES);
          req_rem_q <= BEAT_W'(REF_TAIL_BEATS);
          tail_pending_q <= 1'b0;
        end else if (fetch_ref_issue_valid) begin
          addr_q <= addr_q + ADDR_W'({fetch_ref_issue_beats, 4'h0});
          req_rem_q <= req_rem_q - BEAT_W'(fetch_ref_issue_beats);
        end
        credit_q <= credit_q - (fetch_ref_issue_valid ? BUF_CNT_W'(fetch_ref_issue_beats) : '0) +
            BUF_CNT_W'(buf_rd_en);

        // returned beats
        if (fetch_ref_beat_valid) begin
          wr_ptr_q <= wr_ptr_q + 1'b1;
          error_q  <= error_q || fetch_ref_beat_error;
        end
        stored_q <= stored_q + BUF_CNT_W'(fetch_ref_beat_valid) - BUF_CNT_W'(buf_rd_en);
        if (buf_rd_en) rd_ptr_q <= rd_ptr_q + 1'b1;
        rd_pending_q <= buf_rd_en;

        // one word a cycle
        if (rd_pending_q) begin
          beat_valid_q <= 1'b1;
          beat_q <= buf_rd_data;
          word_sel_q <= '0;
        end else if (beat_valid_q && word_sel_q == 2'd3) begin
          beat_valid_q <= 1'b0;
        end else if (beat_valid_q) begin
          word_sel_q <= word_sel_q + 1'b1;
        end
        if (beat_valid_q) begin
          word_q <= (skip_weights_q && word_q == WORD_W'(4 * REF_LIST_BEATS - 1)) ?
              WORD_W'(4 * (REF_LIST_BEATS + REF_WEIGHT_BEATS)) : word_q + 1'b1;
        end

        if (last_word) begin
          active_q <= 1'b0;
          ref_slice_done_valid <= 1'b1;
          ref_slice_done_error <= error_q;
        end
      end
    end
  end

  hv_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(REF_BUF_BEATS)
  ) u_buf (
      .clk(clk),
      .wr_en(active_q && fetch_ref_beat_valid),
      .wr_addr(wr_ptr_q),
      .wr_data(fetch_ref_beat_data),
      .rd_en(buf_rd_en),
      .rd_addr(rd_ptr_q),
      .rd_data(buf_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ref_wr_valid <= 1'b0;
      cmd_ref_wr <= '0;
    end else begin
      cmd_ref_wr_valid <= beat_valid_q && !slice_ref_clear;
      if (beat_valid_q) begin
        cmd_ref_wr <= '{slot: slot_q, addr: word_q[8:0], data: beat_q[32*word_sel_q+:32]};
      end
    end
  end

endmodule
