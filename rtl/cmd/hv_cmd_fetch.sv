module hv_cmd_fetch
  import hv_pkg::*;
  import hv_cmd_pkg::*;
#(
    parameter bit MPEG2_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // stream to prefetch
    input  logic                  sched_fetch_pick_valid,
    output logic                  fetch_sched_pick_ready,
    input  logic [  STREAM_W-1:0] sched_fetch_pick_stream,
    input  logic [RING_IDX_W-1:0] sched_fetch_pick_entry,
    output logic                  fetch_sched_pf_valid,
    output logic [  STREAM_W-1:0] fetch_sched_pf_stream,

    input stream_sw_t [NUM_STREAMS-1:0] regs_stream_sw,
    input logic       [NUM_STREAMS-1:0] ctx_closing,

    // engine reset
    input logic pic_fetch_hold,
    input logic pic_fetch_discard,

    // prefetched picture
    output logic      fetch_pic_next_valid,
    output next_pic_t fetch_pic_next,
    input  logic      pic_fetch_next_take,
    input  logic      pic_fetch_next_drop,

    // table buffer, data one cycle after the read
    input  logic                 pic_fetch_tbl_busy,
    input  logic                 pic_fetch_tbl_rd_en,
    input  logic [TBL_PTR_W-1:0] pic_fetch_tbl_rd_beat,
    output logic [   DATA_W-1:0] fetch_pic_tbl_rd_data,

    // slice entries of the picture in flight
    output logic         fetch_pic_slice_valid,
    output slice_entry_t fetch_pic_slice,
    input  logic         pic_fetch_slice_pop,
    input  logic         pic_fetch_cur_flush,

    // reference tables of the picture in flight
    input  logic                                 ref_fetch_want,
    input  logic [                   ADDR_W-1:0] ref_fetch_addr,
    input  logic [$clog2(MAX_BURST_BEATS+1)-1:0] ref_fetch_beats,
    output logic                                 fetch_ref_issue_valid,
    output logic [$clog2(MAX_BURST_BEATS+1)-1:0] fetch_ref_issue_beats,
    output logic                                 fetch_ref_beat_valid,
    output logic [                   DATA_W-1:0] fetch_ref_beat_data,
    output logic                                 fetch_ref_beat_error,

    // memory read client
    output logic       cmd_mif_rd_req_valid,
    input  logic       mif_cmd_rd_req_ready,
    output mem_req_t   cmd_mif_rd_req,
    input  logic       mif_cmd_rd_rsp_valid,
    input  mem_rdata_t mif_cmd_rd_rsp
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned TAG_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = 3;
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_ENTRIES + 1);
  localparam int unsigned BEAT_CNT_W = $clog2(MAX_BURST_BEATS);
  localparam int unsigned REQ_BEATS_W = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned PAGE_BEATS_W = 9;

  typedef enum logic [2:0] {
    PF_IDLE,
    PF_SETUP,
    PF_DESC,
    PF_CHECK,
    PF_DATA,
    PF_READY
  } pf_state_e;

  // prefetch control
  pf_state_e pf_state;
  logic cur_bank;
  logic pf_bank;
  logic [STREAM_W-1:0] pf_stream_q;
  logic [RING_IDX_W-1:0] pf_entry_q;
  stream_sw_t pf_sw_q;
  next_pic_t next_q;
  logic pf_discard;
  logic [BANK_COUNT_W-1:0] first_entries_q;
  logic desc_req_pending;
  logic [ADDR_W-1:0] desc_addr_q;

  // descriptor capture and validation
  logic [DESC_KEEP_WORDS-1:0][31:0] desc_words_q;
  logic desc_err_q;
  logic desc_last_q;
  logic desc_done;
  next_pic_t desc_pic;

  // scaling table, the mpeg-2 matrices, or the quantisation table followed by the huffman tables
  logic [ADDR_W-1:0] tbl_addr_q;
  logic [TBL_PTR_W-1:0] tbl_rem_q;
  logic [TBL_PTR_W-1:0] tbl_wr_beat_q;
  logic [TBL_PTR_W-1:0] tbl_last_beat_q;
  logic tbl_err_q;
  logic tbl_expect_q;
  logic huff_pend_q;
  logic [ADDR_W-1:0] huff_addr_q;
  logic tbl_jpeg;
  logic tbl_mpeg2;

  // slice banks
  logic [NUM_BANKS-1:0][ADDR_W-1:0] list_addr_q;
  logic [NUM_BANKS-1:0][SLICE_BEATS_W-1:0] list_rem_q;
  logic [NUM_BANKS-1:0][REQ_BEATS_W-1:0] pend_beats_q;
  logic [NUM_BANKS-1:0] half_valid_q;
  slice_half_t [NUM_BANKS-1:0] half_q;
  logic [NUM_BANKS-1:0] bank_err_q;
  logic [NUM_BANKS-1:0] drop_q;
  logic [NUM_BANKS-1:0][OUT_CNT_W-1:0] out_cnt_q;
  logic [NUM_BANKS-1:0] bank_flush;
  logic [NUM_BANKS-1:0] fifo_push;
  logic [NUM_BANKS-1:0] fifo_pop;
  // credits keep the slice fifos from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_BANKS-1:0] fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_BANKS-1:0] fifo_out_valid;
  slice_entry_t fifo_in;
  slice_entry_t [NUM_BANKS-1:0] fifo_out;
  logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] fifo_count;
  logic [NUM_BANKS-1:0][REQ_BEATS_W-1:0] credit;

  // request engine
  logic req_valid_q;
  mem_req_t req_q;
  req_tag_t req_tag_q;
  logic upd_valid_q;
  req_tag_t upd_tag_q;
  logic [REQ_BEATS_W-1:0] upd_beats_q;
  logic cand_valid;
  req_tag_t cand_tag;
  logic [ADDR_W-1:0] cand_addr;
  logic [REQ_BEATS_W-1:0] cand_beats;
  logic [NUM_BANKS-1:0] slice_want;
  logic [NUM_BANKS-1:0][REQ_BEATS_W-1:0] slice_beats;
  logic [REQ_BEATS_W-1:0] tbl_beats;

  // response routing
  // the outstanding limit keeps the tag fifo from filling, so its ready and count go unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic tag_in_ready;
  logic [$clog2(TAG_DEPTH+1)-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tag_out_valid;
  req_tag_t tag_out;
  logic [BEAT_CNT_W-1:0] rsp_beat_q;
  logic rsp_keep;
  logic rsp_last;

  function automatic logic [PAGE_BEATS_W-1:0] page_beats(input logic [7:0] line);
    return PAGE_BEATS_W'(256) - PAGE_BEATS_W'(line);
  endfunction

  function automatic logic [REQ_BEATS_W-1:0] min_beats(input logic [PAGE_BEATS_W-1:0] a,
                                                       input logic [SLICE_BEATS_W-1:0] b);
    logic [SLICE_BEATS_W-1:0] m;
    m = (SLICE_BEATS_W'(a) < b) ? SLICE_BEATS_W'(a) : b;
    if (m > SLICE_BEATS_W'(MAX_BURST_BEATS)) m = SLICE_BEATS_W'(MAX_BURST_BEATS);
    return REQ_BEATS_W'(m);
  endfunction

  assign pf_bank = !cur_bank;

  // prefetch sequencing
  assign fetch_sched_pick_ready = (pf_state == PF_IDLE) && !drop_q[pf_bank] && !pic_fetch_hold;
  assign fetch_sched_pf_valid = (pf_state != PF_IDLE);
  assign fetch_sched_pf_stream = pf_stream_q;
  assign fetch_pic_next_valid = (pf_state == PF_READY);
  assign fetch_pic_next = next_q;

  assign pf_discard = (pf_state != PF_IDLE) && !pic_fetch_next_take &&
      (ctx_closing[pf_stream_q] || pic_fetch_discard);

  always_comb begin
    bank_flush = '0;
    if (pf_discard || pic_fetch_next_drop) bank_flush[pf_bank] = 1'b1;
    if (pic_fetch_cur_flush) bank_flush[cur_bank] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_state <= PF_IDLE;
      cur_bank <= 1'b0;
      pf_stream_q <= '0;
      pf_entry_q <= '0;
      pf_sw_q <= '0;
      next_q <= '0;
      first_entries_q <= '0;
      desc_req_pending <= 1'b0;
      desc_addr_q <= '0;
    end else begin
      if (pf_discard || pic_fetch_next_drop) begin
        pf_state <= PF_IDLE;
        desc_req_pending <= 1'b0;
      end else if (pic_fetch_next_take) begin
        pf_state <= PF_IDLE;
        cur_bank <= pf_bank;
      end else begin
        unique case (pf_state)
          PF_IDLE: begin
            if (sched_fetch_pick_valid && fetch_sched_pick_ready) begin
              pf_stream_q <= sched_fetch_pick_stream;
              pf_entry_q <= sched_fetch_pick_entry;
              pf_state <= PF_SETUP;
            end
          end
          PF_SETUP: begin
            pf_sw_q <= regs_stream_sw[pf_stream_q];
            desc_addr_q <= {regs_stream_sw[pf_stream_q].ring_base + RING_BASE_W'(pf_entry_q), 8'h0};
            desc_req_pending <= 1'b1;
            pf_state <= PF_DESC;
          end
          PF_DESC: begin
            if (desc_last_q) pf_state <= PF_CHECK;
          end
          PF_CHECK: begin
            if (desc_done) begin
              next_q <= desc_pic;
              first_entries_q <= (desc_pic.slice_count > SLICE_NUM_W'(BANK_ENTRIES)) ?
                  BANK_COUNT_W'(BANK_ENTRIES) : BANK_COUNT_W'(desc_pic.slice_count);
              pf_state <= (desc_pic.status == STATUS_OK) ? PF_DATA : PF_READY;
            end
          end
          PF_DATA: begin
            if (tbl_rem_q == '0 && !tbl_expect_q && fifo_count[pf_bank] == first_entries_q) begin
              if (tbl_err_q || bank_err_q[pf_bank]) next_q.status <= STATUS_AXI_ERROR;
              pf_state <= PF_READY;
            end
          end
          PF_READY: ;
          default:  pf_state <= PF_IDLE;
        endcase
        if (desc_req_pending && cand_valid && cand_tag.kind == REQ_DESC) begin
          desc_req_pending <= 1'b0;
        end
      end
    end
  end

  hv_cmd_desc #(
      .MPEG2_EN(MPEG2_EN)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_desc_start(pf_state == PF_DESC && desc_last_q),
      .fetch_desc_words(desc_words_q),
      .fetch_desc_axi_error(desc_err_q),
      .fetch_desc_stream_sw(pf_sw_q),
      .fetch_desc_stream(pf_stream_q),
      .fetch_desc_entry(pf_entry_q),
      .desc_fetch_done(desc_done),
      .desc_fetch_pic(desc_pic)
  );

  // request candidates, the picture in flight first
  // the table buffer is single, so the next table is requested only after the start has read it
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      credit[b] = REQ_BEATS_W'(BANK_BEATS) - REQ_BEATS_W'({fifo_count[b], 1'b0}) - pend_beats_q[b];
      slice_want[b] = (list_rem_q[b] != '0) && (credit[b] != '0) && !drop_q[b] && !bank_flush[b];
      slice_beats[b] = min_beats(page_beats(list_addr_q[b][11:4]), list_rem_q[b]);
      if (slice_beats[b] > credit[b]) slice_beats[b] = credit[b];
    end
    tbl_beats  = min_beats(page_beats(tbl_addr_q[11:4]), SLICE_BEATS_W'(tbl_rem_q));

    cand_valid = 1'b0;
    cand_tag   = '{kind: REQ_SLICE, bank: cur_bank};
    cand_addr  = list_addr_q[cur_bank];
    cand_beats = slice_beats[cur_bank];
    if (slice_want[cur_bank]) begin
      cand_valid = 1'b1;
    end else if (ref_fetch_want && !drop_q[cur_bank] && !bank_flush[cur_bank]) begin
      cand_valid = 1'b1;
      cand_tag   = '{kind: REQ_REF, bank: cur_bank};
      cand_addr  = ref_fetch_addr;
      cand_beats = ref_fetch_beats;
    end else if (desc_req_pending && !bank_flush[pf_bank]) begin
      cand_valid = 1'b1;
      cand_tag   = '{kind: REQ_DESC, bank: pf_bank};
      cand_addr  = desc_addr_q;
      cand_beats = REQ_BEATS_W'(DESC_BEATS);
    end else if (tbl_rem_q != '0 && !bank_flush[pf_bank] && !pic_fetch_tbl_busy) begin
      cand_valid = 1'b1;
      cand_tag   = '{kind: REQ_TABLE, bank: pf_bank};
      cand_addr  = tbl_addr_q;
      cand_beats = tbl_beats;
    end else if (slice_want[pf_bank]) begin
      cand_valid = 1'b1;
      cand_tag   = '{kind: REQ_SLICE, bank: pf_bank};
      cand_addr  = list_addr_q[pf_bank];
      cand_beats = slice_beats[pf_bank];
    end
    if (req_valid_q || upd_valid_q || pic_fetch_hold ||
        (out_cnt_q[0] + out_cnt_q[1] >= OUT_CNT_W'(TAG_DEPTH))) begin
      cand_valid = 1'b0;
    end
  end

  // request register, source state follows one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      req_tag_q <= '{kind: REQ_DESC, bank: 1'b0};
      upd_valid_q <= 1'b0;
      upd_tag_q <= '{kind: REQ_DESC, bank: 1'b0};
      upd_beats_q <= '0;
    end else begin
      upd_valid_q <= cand_valid;
      if (cand_valid) begin
        req_valid_q <= 1'b1;
        req_q <= '{addr: cand_addr, len: LEN_W'(cand_beats - 1'b1)};
        req_tag_q <= cand_tag;
        upd_tag_q <= cand_tag;
        upd_beats_q <= cand_beats;
      end else if (req_valid_q && mif_cmd_rd_req_ready) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign cmd_mif_rd_req_valid = req_valid_q;
  assign cmd_mif_rd_req = req_q;

  // tags of requests in flight, responses return in order
  hv_fifo #(
      .WIDTH($bits(req_tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(req_valid_q && mif_cmd_rd_req_ready),
      .in_ready(tag_in_ready),
      .in_data(req_tag_q),
      .out_valid(tag_out_valid),
      .out_ready(mif_cmd_rd_rsp_valid && mif_cmd_rd_rsp.last),
      .out_data(tag_out),
      .count(tag_count)
  );

  assign rsp_keep = mif_cmd_rd_rsp_valid && tag_out_valid && !drop_q[tag_out.bank] &&
      !bank_flush[tag_out.bank];
  assign rsp_last = mif_cmd_rd_rsp_valid && mif_cmd_rd_rsp.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_beat_q <= '0;
    end else if (mif_cmd_rd_rsp_valid) begin
      rsp_beat_q <= rsp_last ? '0 : rsp_beat_q + 1'b1;
    end
  end

  // reference table bursts and beats
  assign fetch_ref_issue_valid = upd_valid_q && upd_tag_q.kind == REQ_REF;
  assign fetch_ref_issue_beats = upd_beats_q;
  assign fetch_ref_beat_valid  = rsp_keep && tag_out.kind == REQ_REF;
  assign fetch_ref_beat_data   = mif_cmd_rd_rsp.data;
  assign fetch_ref_beat_error  = mif_cmd_rd_rsp.error;

  // descriptor beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_words_q <= '0;
      desc_err_q   <= 1'b0;
      desc_last_q  <= 1'b0;
    end else begin
      desc_last_q <= rsp_keep && tag_out.kind == REQ_DESC && mif_cmd_rd_rsp.last &&
          pf_state == PF_DESC;
      if (pf_state == PF_SETUP) begin
        desc_err_q <= 1'b0;
      end else if (rsp_keep && tag_out.kind == REQ_DESC) begin
        desc_err_q <= desc_err_q || mif_cmd_rd_rsp.error;
        for (int i = 0; i < DESC_KEEP_BEATS; i++) begin
          if (rsp_beat_q == BEAT_CNT_W'(i)) begin
            desc_words_q[4*i+:4] <= mif_cmd_rd_rsp.data;
          end
        end
      end
    end
  end

  // table sources and beats
  assign tbl_jpeg = desc_pic.standard == STD_JPEG;
  assign tbl_mpeg2 = desc_pic.standard == STD_MPEG2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_addr_q <= '0;
      tbl_rem_q <= '0;
      tbl_wr_beat_q <= '0;
      tbl_last_beat_q <= '0;
      tbl_err_q <= 1'b0;
      tbl_expect_q <= 1'b0;
      huff_pend_q <= 1'b0;
      huff_addr_q <= '0;
    end else begin
      if (bank_flush[pf_bank]) begin
        tbl_rem_q <= '0;
        tbl_expect_q <= 1'b0;
        huff_pend_q <= 1'b0;
      end else if (pf_state == PF_CHECK && desc_done && desc_pic.status == STATUS_OK) begin
        tbl_wr_beat_q <= '0;
        tbl_err_q <= 1'b0;
        huff_addr_q <= {desc_pic.huff[ADDR_W-1:4], 4'h0};
        huff_pend_q <= tbl_jpeg;
        if (tbl_jpeg) begin
          tbl_addr_q <= {desc_pic.quant[ADDR_W-1:4], 4'h0};
          tbl_rem_q <= TBL_PTR_W'(QUANT_BEATS);
          tbl_last_beat_q <= TBL_PTR_W'(TBL_BUF_BEATS - 1);
          tbl_expect_q <= 1'b1;
        end else if (tbl_mpeg2) begin
          tbl_addr_q <= {desc_pic.quant[ADDR_W-1:4], 4'h0};
          tbl_rem_q <= TBL_PTR_W'(M2_QUANT_BEATS);
          tbl_last_beat_q <= TBL_PTR_W'(M2_QUANT_BEATS - 1);
          tbl_expect_q <= 1'b1;
        end else begin
          tbl_addr_q <= {desc_pic.scaling[ADDR_W-1:4], 4'h0};
          tbl_rem_q <= (desc_pic.scaling != '0) ? TBL_PTR_W'(TBL_BEATS) : '0;
          tbl_last_beat_q <= TBL_PTR_W'(TBL_BEATS - 1);
          tbl_expect_q <= desc_pic.scaling != '0;
        end
      end else begin
        // the huffman tables follow the last burst of the quantisation table
        if (upd_valid_q && upd_tag_q.kind == REQ_TABLE) begin
          if (huff_pend_q && tbl_rem_q == TBL_PTR_W'(upd_beats_q)) begin
            tbl_addr_q  <= huff_addr_q;
            tbl_rem_q   <= TBL_PTR_W'(HUFF_BEATS);
            huff_pend_q <= 1'b0;
          end else begin
            tbl_addr_q <= tbl_addr_q + ADDR_W'({upd_beats_q, 4'h0});
            tbl_rem_q  <= tbl_rem_q - TBL_PTR_W'(upd_beats_q);
          end
        end
        if (rsp_keep && tag_out.kind == REQ_TABLE) begin
          tbl_wr_beat_q <= tbl_wr_beat_q + 1'b1;
          tbl_err_q <= tbl_err_q || mif_cmd_rd_rsp.error;
          if (tbl_wr_beat_q == tbl_last_beat_q) tbl_expect_q <= 1'b0;
        end
      end
    end
  end

  hv_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(TBL_BUF_BEATS)
  ) u_tbl_ram (
      .clk(clk),
      .wr_en(rsp_keep && tag_out.kind == REQ_TABLE),
      .wr_addr($clog2(TBL_BUF_BEATS)'(tbl_wr_beat_q)),
      .wr_data(mif_cmd_rd_rsp.data),
      .rd_en(pic_fetch_tbl_rd_en),
      .rd_addr($clog2(TBL_BUF_BEATS)'(pic_fetch_tbl_rd_beat)),
      .rd_data(fetch_pic_tbl_rd_data)
  );

  // slice entry assembly
  always_comb begin
    fifo_in = '{
        data_addr: half_q[tag_out.bank].data_addr,
        data_bit: half_q[tag_out.bank].data_bit,
        end_addr: half_q[tag_out.bank].end_addr,
        first_mb: mif_cmd_rd_rsp.data[MB_ADDR_W-1:0],
        slice_word: mif_cmd_rd_rsp.data[62:32],
        ref_table: {mif_cmd_rd_rsp.data[103:96], mif_cmd_rd_rsp.data[95:64]},
        axi_error: half_q[tag_out.bank].axi_error || mif_cmd_rd_rsp.error
    };
    for (int b = 0; b < NUM_BANKS; b++) begin
      fifo_push[b] = rsp_keep && tag_out.kind == REQ_SLICE && tag_out.bank == 1'(b) &&
          half_valid_q[b];
    end
    fifo_pop = '0;
    fifo_pop[cur_bank] = pic_fetch_slice_pop;
  end

  // per-bank slice state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_addr_q <= '0;
      list_rem_q <= '0;
      pend_beats_q <= '0;
      half_valid_q <= '0;
      half_q <= '0;
      bank_err_q <= '0;
      drop_q <= '0;
      out_cnt_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        // requests outstanding per bank, counted from the request register
        out_cnt_q[b] <= out_cnt_q[b] + OUT_CNT_W'(cand_valid && cand_tag.bank == 1'(b)) -
            OUT_CNT_W'(rsp_last && tag_out_valid && tag_out.bank == 1'(b));

        if (bank_flush[b]) begin
          list_rem_q[b] <= '0;
          pend_beats_q[b] <= '0;
          half_valid_q[b] <= 1'b0;
          bank_err_q[b] <= 1'b0;
          drop_q[b] <= (out_cnt_q[b] != '0);
        end else begin
          if (drop_q[b] && out_cnt_q[b] == '0) drop_q[b] <= 1'b0;

          if (1'(b) == pf_bank && pf_state == PF_CHECK && desc_done &&
              desc_pic.status == STATUS_OK) begin
            list_addr_q[b] <= {desc_pic.slice_list[ADDR_W-1:4], 4'h0};
            list_rem_q[b]  <= {desc_pic.slice_count, 1'b0};
            bank_err_q[b]  <= 1'b0;
          end else if (upd_valid_q && upd_tag_q.kind == REQ_SLICE && upd_tag_q.bank == 1'(b)) begin
            list_addr_q[b] <= list_addr_q[b] + ADDR_W'({upd_beats_q, 4'h0});
            list_rem_q[b]  <= list_rem_q[b] - SLICE_BEATS_W'(upd_beats_q);
          end

          pend_beats_q[b] <= pend_beats_q[b] +
              ((upd_valid_q && upd_tag_q.kind == REQ_SLICE && upd_tag_q.bank == 1'(b)) ?
               upd_beats_q : '0) - (fifo_push[b] ? REQ_BEATS_W'(2) : '0);

          if (rsp_keep && tag_out.kind == REQ_SLICE && tag_out.bank == 1'(b)) begin
            half_valid_q[b] <= !half_valid_q[b];
            if (!half_valid_q[b]) begin
              half_q[b] <= '{
                  data_addr: {mif_cmd_rd_rsp.data[39:32], mif_cmd_rd_rsp.data[31:0]},
                  data_bit: mif_cmd_rd_rsp.data[42:40],
                  end_addr: {mif_cmd_rd_rsp.data[103:96], mif_cmd_rd_rsp.data[95:64]},
                  axi_error: mif_cmd_rd_rsp.error
              };
            end
          end

          if (fifo_push[b] && 1'(b) == pf_bank && fifo_in.axi_error) bank_err_q[b] <= 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    hv_fifo #(
        .WIDTH($bits(slice_entry_t)),
        .DEPTH(BANK_ENTRIES)
    ) u_slice_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .clear(bank_flush[b]),
        .in_valid(fifo_push[b]),
        .in_ready(fifo_in_ready[b]),
        .in_data(fifo_in),
        .out_valid(fifo_out_valid[b]),
        .out_ready(fifo_pop[b]),
        .out_data(fifo_out[b]),
        .count(fifo_count[b])
    );
  end

  assign fetch_pic_slice_valid = fifo_out_valid[cur_bank];
  assign fetch_pic_slice = fifo_out[cur_bank];

endmodule
