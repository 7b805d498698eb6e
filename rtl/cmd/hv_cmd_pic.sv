module hv_cmd_pic
  import hv_pkg::*;
  import hv_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // prefetched picture
    input  logic      fetch_pic_next_valid,
    input  next_pic_t fetch_pic_next,
    output logic      pic_fetch_next_take,
    output logic      pic_fetch_next_drop,
    output logic      pic_fetch_hold,
    output logic      pic_fetch_discard,
    output logic      pic_fetch_cur_flush,

    // table buffer
    output logic                 pic_fetch_tbl_busy,
    output logic                 pic_fetch_tbl_rd_en,
    output logic [TBL_PTR_W-1:0] pic_fetch_tbl_rd_beat,
    input  logic [   DATA_W-1:0] fetch_pic_tbl_rd_data,

    // stream state
    input stream_sw_t [NUM_STREAMS-1:0]            regs_stream_sw,
    input logic       [NUM_STREAMS-1:0]            ctx_closing,
    input logic       [NUM_STREAMS-1:0][SEQ_W-1:0] ctx_seq,

    // dpb table
    output logic                   pic_regs_dpb_rd_valid,
    input  logic                   regs_pic_dpb_rd_ready,
    output logic [   STREAM_W-1:0] pic_regs_dpb_rd_stream,
    output logic [  DPB_IDX_W-1:0] pic_regs_dpb_rd_index,
    input  logic [RING_BASE_W-1:0] regs_pic_dpb_rd_data,

    // engine reset and status
    input  logic                regs_pic_eng_reset_valid,
    output logic                pic_eng_busy,
    output logic                pic_active_valid,
    output logic [STREAM_W-1:0] pic_active_stream,

    // completion
    output logic                     pic_ctx_cpl_valid,
    output logic      [STREAM_W-1:0] pic_ctx_cpl_stream,
    output cpl_info_t                pic_ctx_cpl_info,

    // slice issue
    output logic                   pic_slice_clear,
    output logic                   pic_slice_stage_en,
    output logic                   pic_slice_offer_en,
    output logic [     ADDR_W-1:0] pic_slice_bs_addr,
    output logic [     ADDR_W-1:0] pic_slice_bs_end,
    output logic [SLICE_NUM_W-1:0] pic_slice_last_num,
    input  logic                   slice_pic_axi_error,

    // pipeline
    output logic                 cmd_pic_start,
    output pic_cfg_t             cmd_pic_cfg,
    output fence_cfg_t           cmd_fence_cfg,
    output logic                 cmd_eng_clear,
    output logic                 cmd_mif_drain,
    output logic                 cmd_mcf_invalidate,
    output logic signed   [31:0] cmd_mvp_poc,
    output logic                 cmd_tbl_wr_valid,
    output tbl_wr_t              cmd_tbl_wr,
    input  logic                 dbf_cmd_pic_done,
    input  logic                 vld_cmd_result_valid,
    input  parse_result_t        vld_cmd_result,

    input logic bsf_cmd_idle,
    input logic vld_cmd_idle,
    input logic itq_cmd_idle,
    input logic ipred_cmd_idle,
    input logic dbf_cmd_idle,
    input logic nbr_cmd_idle,
    input logic mvp_cmd_idle,
    input logic mcf_cmd_idle,
    input logic interp_cmd_idle,
    input logic mif_cmd_idle,
    input logic mvp_cmd_error,

    // own read errors arrive with the response data instead
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NUM_RD_CLIENTS-1:0] mif_cmd_rd_error,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      mif_cmd_wr_error,
    input logic                      mif_cmd_fence_error
);

  localparam int unsigned TBL_CNT_W = $clog2(JPEG_TBL_WORDS + 2);
  localparam logic [31:0] FLAT_SCALING_WORD = 32'h1010_1010;
  localparam int unsigned STEP_W = 2;
  localparam logic [STEP_W-1:0] STEP_DONE = STEP_W'(2);
  localparam int unsigned DPB_CNT_W = DPB_IDX_W;
  localparam int unsigned MUL_W = 16 + PIX_DIM_W;
  localparam int unsigned DRAIN_WAIT = 2;

  typedef enum logic [2:0] {
    PIC_IDLE,
    PIC_START,
    PIC_RUN,
    ENG_DRAIN,
    ENG_CLEAR
  } pic_state_e;

  pic_state_e state;
  logic eng_busy_q;
  logic active_q;
  // the prefetch record also carries fields that only the fetch stage reads
  /* verilator lint_off UNUSEDSIGNAL */
  next_pic_t cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic commit;
  logic error_next;
  logic normal_done;
  logic abort_done;

  // start sequencing
  logic [STEP_W-1:0] step_q;
  logic [TBL_CNT_W-1:0] tbl_cnt_q;
  logic [TBL_PTR_W-1:0] tbl_beat_q;
  logic [TBL_CNT_W-1:0] tbl_word;
  logic [TBL_CNT_W-1:0] tbl_words;
  logic [TBL_CNT_W-1:0] tbl_cnt_done;
  logic cur_jpeg;
  logic cur_mpeg2;
  logic [DPB_CNT_W-1:0] dpb_rd_idx_q;
  logic dpb_cap_valid_q;
  logic [DPB_IDX_W-1:0] dpb_cap_idx_q;
  logic dpb_done;
  logic target_done_q;
  logic [ADDR_W-1:0] target_base_q;
  logic start_ready;

  // picture arithmetic
  logic [MB_ADDR_W-1:0] size_mbs_q;
  logic [DPB_BYTES_W-1:0] dpb_bytes_q;
  logic [ADDR_W-1:0] off_chroma_q;
  logic [ADDR_W-1:0] off_motion_q;
  logic [ADDR_W-1:0] off_scratch_q;
  logic [MUL_W-1:0] luma_bytes_q;
  logic [MUL_W-1:0] chroma_bytes_q;
  logic [PIX_DIM_W-1:0] chroma_rows_q;

  // results of the picture in flight
  logic done_seen_q;
  logic result_seen_q;
  // the record reports the descriptor's macroblock count
  /* verilator lint_off UNUSEDSIGNAL */
  parse_result_t result_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic axi_err_q;
  logic fence_err_q;
  logic vector_err_q;
  logic all_idle_q;
  logic [STEP_W-1:0] drain_cnt_q;
  status_e done_code;

  pic_cfg_t cfg_q;
  fence_cfg_t fence_q;

  // state decisions
  assign commit = (state == PIC_IDLE) && !eng_busy_q && fetch_pic_next_valid &&
      !ctx_closing[fetch_pic_next.stream] && fetch_pic_next.status == STATUS_OK;
  assign error_next = (state == PIC_IDLE) && !eng_busy_q && fetch_pic_next_valid &&
      !ctx_closing[fetch_pic_next.stream] && fetch_pic_next.status != STATUS_OK;
  assign normal_done = (state == PIC_RUN) && !eng_busy_q && done_seen_q && result_seen_q &&
      all_idle_q;
  assign abort_done = (state == ENG_CLEAR) && active_q;

  assign cur_jpeg = cur_q.standard == STD_JPEG;
  assign cur_mpeg2 = cur_q.standard == STD_MPEG2;
  assign tbl_words = cur_jpeg ? TBL_CNT_W'(JPEG_TBL_WORDS) :
      cur_mpeg2 ? TBL_CNT_W'(M2_QUANT_WORDS) : TBL_CNT_W'(TBL_WORDS);
  assign tbl_cnt_done = tbl_words + 1'b1;
  assign tbl_word = tbl_cnt_q - 1'b1;
  assign dpb_done = (dpb_rd_idx_q == DPB_CNT_W'(NUM_DPB)) && !dpb_cap_valid_q;
  assign start_ready = (tbl_cnt_q == tbl_cnt_done) && target_done_q && (step_q == STEP_DONE);

  always_comb begin
    done_code = STATUS_OK;
    if (axi_err_q || slice_pic_axi_error) begin
      done_code = STATUS_AXI_ERROR;
    end else if (fence_err_q) begin
      done_code = STATUS_FENCE_ERROR;
    end else if (result_q.parse_error || vector_err_q) begin
      done_code = STATUS_CONCEALED;
    end
  end

  // completion, in the cycle that releases the picture
  always_comb begin
    pic_ctx_cpl_valid  = error_next || normal_done || abort_done;
    pic_ctx_cpl_stream = error_next ? fetch_pic_next.stream : cur_q.stream;
    pic_ctx_cpl_info   = '{mbs: cur_q.pic_mbs, concealed: result_q.concealed, code: done_code};
    if (error_next) begin
      pic_ctx_cpl_info = '{mbs: '0, concealed: '0, code: fetch_pic_next.status};
    end else if (abort_done) begin
      pic_ctx_cpl_info = '{mbs: cur_q.pic_mbs, concealed: '0, code: STATUS_ABORTED};
    end
  end

  assign pic_fetch_next_take = commit;
  assign pic_fetch_next_drop = error_next;
  assign pic_fetch_hold = eng_busy_q;
  assign pic_fetch_tbl_busy = (state == PIC_START);
  assign pic_fetch_discard = (state == ENG_CLEAR);
  assign pic_fetch_cur_flush = normal_done || (state == ENG_CLEAR);
  assign pic_slice_clear = normal_done || (state == ENG_CLEAR);
  assign pic_slice_stage_en = (state == PIC_START && step_q == STEP_DONE) || state == PIC_RUN;
  assign pic_slice_offer_en = (state == PIC_RUN);

  assign pic_eng_busy = eng_busy_q;
  assign pic_active_valid = active_q;
  assign pic_active_stream = cur_q.stream;

  // picture state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PIC_IDLE;
      eng_busy_q <= 1'b0;
      active_q <= 1'b0;
      cur_q <= '0;
      drain_cnt_q <= '0;
      cmd_pic_start <= 1'b0;
      cmd_eng_clear <= 1'b0;
      cmd_mif_drain <= 1'b0;
      cmd_mcf_invalidate <= 1'b0;
    end else begin
      cmd_pic_start <= 1'b0;
      cmd_eng_clear <= 1'b0;
      cmd_mcf_invalidate <= commit;
      if (regs_pic_eng_reset_valid) eng_busy_q <= 1'b1;

      unique case (state)
        PIC_IDLE: begin
          if (eng_busy_q) begin
            state <= ENG_DRAIN;
            cmd_mif_drain <= 1'b1;
            drain_cnt_q <= '0;
          end else if (commit) begin
            state <= PIC_START;
            active_q <= 1'b1;
            cur_q <= fetch_pic_next;
          end
        end
        PIC_START: begin
          if (eng_busy_q) begin
            state <= ENG_DRAIN;
            cmd_mif_drain <= 1'b1;
            drain_cnt_q <= '0;
          end else if (start_ready) begin
            state <= PIC_RUN;
            cmd_pic_start <= 1'b1;
          end
        end
        PIC_RUN: begin
          if (eng_busy_q) begin
            state <= ENG_DRAIN;
            cmd_mif_drain <= 1'b1;
            drain_cnt_q <= '0;
          end else if (normal_done) begin
            state <= PIC_IDLE;
            active_q <= 1'b0;
          end
        end
        ENG_DRAIN: begin
          if (drain_cnt_q != STEP_W'(DRAIN_WAIT)) drain_cnt_q <= drain_cnt_q + 1'b1;
          if (drain_cnt_q == STEP_W'(DRAIN_WAIT) && mif_cmd_idle) begin
            state <= ENG_CLEAR;
            cmd_eng_clear <= 1'b1;
          end
        end
        ENG_CLEAR: begin
          state <= PIC_IDLE;
          active_q <= 1'b0;
          eng_busy_q <= 1'b0;
          cmd_mif_drain <= 1'b0;
        end
        default: state <= PIC_IDLE;
      endcase
    end
  end

  // results gathered while the picture is in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q <= 1'b0;
      result_seen_q <= 1'b0;
      result_q <= '0;
      axi_err_q <= 1'b0;
      fence_err_q <= 1'b0;
      vector_err_q <= 1'b0;
      all_idle_q <= 1'b0;
    end else begin
      all_idle_q <= bsf_cmd_idle && vld_cmd_idle && itq_cmd_idle && ipred_cmd_idle &&
          dbf_cmd_idle && nbr_cmd_idle && mvp_cmd_idle && mcf_cmd_idle && interp_cmd_idle &&
          mif_cmd_idle;
      if (commit) begin
        done_seen_q <= 1'b0;
        result_seen_q <= 1'b0;
        result_q <= '0;
        axi_err_q <= 1'b0;
        fence_err_q <= 1'b0;
        vector_err_q <= 1'b0;
      end else if (active_q) begin
        if (dbf_cmd_pic_done) done_seen_q <= 1'b1;
        if (vld_cmd_result_valid) begin
          result_seen_q <= 1'b1;
          result_q <= vld_cmd_result;
        end
        // own reads only serve descriptors, tables and slice entries
        if ((|mif_cmd_rd_error[NUM_RD_CLIENTS-1:1]) || mif_cmd_wr_error) axi_err_q <= 1'b1;
        if (mif_cmd_fence_error) fence_err_q <= 1'b1;
        if (mvp_cmd_error) vector_err_q <= 1'b1;
      end
    end
  end

  // picture arithmetic, two stages after commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
      size_mbs_q <= '0;
      dpb_bytes_q <= '0;
      off_chroma_q <= '0;
      off_motion_q <= '0;
      off_scratch_q <= '0;
      luma_bytes_q <= '0;
      chroma_bytes_q <= '0;
      chroma_rows_q <= '0;
      pic_slice_bs_addr <= '0;
      pic_slice_bs_end <= '0;
      pic_slice_last_num <= '0;
    end else begin
      if (commit) begin
        step_q <= '0;
        size_mbs_q <= regs_stream_sw[fetch_pic_next.stream].size_mbs;
        dpb_bytes_q <= regs_stream_sw[fetch_pic_next.stream].dpb_bytes;
        pic_slice_bs_addr <= fetch_pic_next.bs_addr;
        // rows of an odd crop height round up, so the fence covers a monochrome picture's last row
        chroma_rows_q <= (fetch_pic_next.crop_height + 1'b1) >> 1;
        if (fetch_pic_next.standard == STD_JPEG) begin
          unique case (fetch_pic_next.chroma)
            CHROMA_MONO: chroma_rows_q <= '0;
            CHROMA_420:  chroma_rows_q <= (fetch_pic_next.crop_height + 1'b1) >> 1;
            default:     chroma_rows_q <= fetch_pic_next.crop_height;
          endcase
        end
        pic_slice_last_num <= fetch_pic_next.slice_count - 1'b1;
      end else if (state == PIC_START && step_q != STEP_DONE) begin
        step_q <= step_q + 1'b1;
        if (step_q == '0) begin
          off_chroma_q <= ADDR_W'(size_mbs_q) * ADDR_W'(DPB_LUMA_MB_BYTES);
          off_motion_q <= ADDR_W'(size_mbs_q) * ADDR_W'(DPB_LUMA_MB_BYTES + DPB_CHROMA_MB_BYTES);
          off_scratch_q <= ADDR_W'(size_mbs_q) * ADDR_W'(DPB_MB_BYTES);
          luma_bytes_q <= cur_q.out_pitch * cur_q.crop_height;
          chroma_bytes_q <= cur_q.out_pitch * chroma_rows_q;
          pic_slice_bs_end <= cur_q.bs_addr + ADDR_W'(cur_q.bs_len);
        end
      end
    end
  end

  // dpb table reads, apb has priority on the port
  assign pic_regs_dpb_rd_valid  = (state == PIC_START) && (dpb_rd_idx_q != DPB_CNT_W'(NUM_DPB));
  assign pic_regs_dpb_rd_stream = cur_q.stream;
  assign pic_regs_dpb_rd_index  = dpb_rd_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dpb_rd_idx_q <= '0;
      dpb_cap_valid_q <= 1'b0;
      dpb_cap_idx_q <= '0;
      target_base_q <= '0;
      target_done_q <= 1'b0;
    end else begin
      dpb_cap_valid_q <= pic_regs_dpb_rd_valid && regs_pic_dpb_rd_ready;
      if (commit) begin
        dpb_rd_idx_q  <= '0;
        target_done_q <= 1'b0;
      end else begin
        if (pic_regs_dpb_rd_valid && regs_pic_dpb_rd_ready) begin
          dpb_cap_idx_q <= dpb_rd_idx_q;
          dpb_rd_idx_q  <= dpb_rd_idx_q + 1'b1;
        end
        if (dpb_cap_valid_q && dpb_cap_idx_q == cur_q.target_dpb) begin
          target_base_q <= {regs_pic_dpb_rd_data, 8'h0};
        end
        if (state == PIC_START && dpb_done && step_q == STEP_DONE) target_done_q <= 1'b1;
      end
    end
  end

  // configuration held for the picture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q   <= '0;
      fence_q <= '0;
    end else begin
      if (commit) begin
        cfg_q <= '{
            stream: fetch_pic_next.stream,
            seq: ctx_seq[fetch_pic_next.stream],
            standard: fetch_pic_next.standard,
            structure: fetch_pic_next.structure,
            chroma: fetch_pic_next.chroma,
            interlaced: fetch_pic_next.interlaced,
            is_reference: fetch_pic_next.is_reference,
            cabac: fetch_pic_next.cabac,
            transform_8x8_mode: fetch_pic_next.transform_8x8_mode,
            constrained_intra_pred: fetch_pic_next.constrained_intra_pred,
            weighted_pred: fetch_pic_next.weighted_pred,
            weighted_bipred_idc: fetch_pic_next.weighted_bipred_idc,
            direct_8x8_inference: fetch_pic_next.direct_8x8_inference,
            cb_qp_offset: fetch_pic_next.cb_qp_offset,
            cr_qp_offset: fetch_pic_next.cr_qp_offset,
            width_mbs: fetch_pic_next.width_mbs,
            height_mbs: fetch_pic_next.height_mbs,
            pic_mbs: fetch_pic_next.pic_mbs,
            target_dpb: fetch_pic_next.target_dpb,
            target: '0,
            conceal_ref_valid: fetch_pic_next.conceal_ref_valid,
            conceal_ref_dpb: fetch_pic_next.conceal_ref_dpb,
            col_valid: fetch_pic_next.col_valid,
            col_dpb: fetch_pic_next.col_dpb,
            col_bottom: fetch_pic_next.col_bottom,
            field_poc_delta: fetch_pic_next.field_poc_delta,
            out_fmt: fetch_pic_next.out_fmt,
            out_luma: fetch_pic_next.out_luma,
            out_chroma: fetch_pic_next.out_chroma,
            out_pitch: fetch_pic_next.out_pitch,
            crop_x: fetch_pic_next.crop_x,
            crop_y: fetch_pic_next.crop_y,
            crop_width: fetch_pic_next.crop_width,
            crop_height: fetch_pic_next.crop_height,
            jpeg: fetch_pic_next.jpeg,
            mpeg2: fetch_pic_next.mpeg2
        };
        fence_q.out_valid <= fetch_pic_next.out_fmt == OUT_NV12;
        // jpeg pictures write their output buffer only
        for (int i = 0; i < NUM_DPB; i++) begin
          fence_q.dpb_valid[i] <= (N_DPB_W'(i) < fetch_pic_next.n_dpb) &&
              (fetch_pic_next.standard != STD_JPEG);
        end
      end
      if (state == PIC_START && step_q == STEP_W'(1)) begin
        fence_q.dpb_size <= ADDR_W'(dpb_bytes_q);
        fence_q.out_luma_base <= cur_q.out_luma;
        fence_q.out_luma_end <= cur_q.out_luma + ADDR_W'(luma_bytes_q);
        fence_q.out_chroma_base <= cur_q.out_chroma;
        fence_q.out_chroma_end <= cur_q.out_chroma + ADDR_W'(chroma_bytes_q);
      end
      if (dpb_cap_valid_q) begin
        fence_q.dpb_base[dpb_cap_idx_q] <= fence_q.dpb_valid[dpb_cap_idx_q] ?
            {regs_pic_dpb_rd_data, 8'h0} : '0;
      end
      if (state == PIC_START && dpb_done && step_q == STEP_DONE && !target_done_q && !cur_jpeg) begin
        cfg_q.target <= '{
            luma: target_base_q,
            chroma: target_base_q + off_chroma_q,
            motion: target_base_q + off_motion_q,
            scratch: target_base_q + off_scratch_q
        };
      end
    end
  end

  assign cmd_pic_cfg = cfg_q;
  assign cmd_mvp_poc = cur_q.poc;
  assign cmd_fence_cfg = fence_q;

  // tables, one word a cycle after the first beat is read
  assign pic_fetch_tbl_rd_en = (state == PIC_START) &&
      ((tbl_cnt_q == '0) || (tbl_cnt_q < tbl_words && tbl_word[1:0] == 2'b11));
  assign pic_fetch_tbl_rd_beat = (tbl_cnt_q == '0) ? '0 : tbl_beat_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_cnt_q <= '0;
      tbl_beat_q <= '0;
      cmd_tbl_wr_valid <= 1'b0;
      cmd_tbl_wr <= '0;
    end else begin
      cmd_tbl_wr_valid <= 1'b0;
      if (commit) begin
        tbl_cnt_q  <= '0;
        tbl_beat_q <= '0;
      end else if (state == PIC_START && tbl_cnt_q != tbl_cnt_done) begin
        tbl_cnt_q <= tbl_cnt_q + 1'b1;
        if (pic_fetch_tbl_rd_en && tbl_cnt_q != '0) tbl_beat_q <= tbl_beat_q + 1'b1;
        if (tbl_cnt_q != '0) begin
          cmd_tbl_wr_valid <= 1'b1;
          cmd_tbl_wr.table_id <= TBL_SCALING;
          cmd_tbl_wr.addr <= 10'(tbl_word);
          cmd_tbl_wr.data <= fetch_pic_tbl_rd_data[32*tbl_word[1:0]+:32];
          if (cur_jpeg || cur_mpeg2) begin
            cmd_tbl_wr.table_id <= TBL_QUANT;
            if (tbl_word >= TBL_CNT_W'(QUANT_WORDS)) begin
              cmd_tbl_wr.table_id <= TBL_HUFF;
              cmd_tbl_wr.addr <= 10'(tbl_word - TBL_CNT_W'(QUANT_WORDS));
            end
          end else if (cur_q.scaling == '0) begin
            cmd_tbl_wr.data <= FLAT_SCALING_WORD;
          end
        end
      end
    end
  end

endmodule
