module hv_vld_mb
  import hv_pkg::*;
  import hv_vld_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     cmd_pic_start,
    input pic_cfg_t cmd_pic_cfg,
    input logic     cmd_eng_clear,

    input  logic       cmd_vld_slice_valid,
    output logic       vld_cmd_slice_ready,
    input  slice_cmd_t cmd_vld_slice,

    output logic                       vld_cmd_slot_free_valid,
    output logic          [SLOT_W-1:0] vld_cmd_slot_free,
    output logic                       vld_cmd_result_valid,
    output parse_result_t              vld_cmd_result,

    output logic             vld_bsf_start_valid,
    input  logic             bsf_vld_start_ready,
    output bsf_start_t       vld_bsf_start,
    input  logic             bsf_vld_view_valid,
    input  bsf_view_t        bsf_vld_view,
    output logic             vld_bsf_consume_valid,
    output logic       [5:0] vld_bsf_consume_bits,

    output logic        vld_nbr_syn_wr_valid,
    input  logic        nbr_vld_syn_wr_ready,
    output nbr_syn_t    vld_nbr_syn_wr,
    input  logic        nbr_vld_syn_up_valid,
    output logic        vld_nbr_syn_up_ready,
    input  nbr_syn_up_t nbr_vld_syn_up,

    output logic           job_valid,
    output res_job_t       job,
    output logic     [4:0] job_slot,
    input  logic           job_done,
    input  logic           res_error,
    input  logic           res_consume_valid,
    input  logic     [5:0] res_consume_bits,
    output logic           parse_abort,

    output logic                 ctx_mb_begin,
    output logic                 ctx_above_ok,
    output logic                 ctx_left_ok,
    output logic                 ctx_corner_ok,
    input  logic                 mode_bad,
    input  logic                 mb_left_avail,
    input  logic                 mb_above_avail,
    input  logic                 mb_corner_avail,
    output logic                 ctx_mode_write,
    output logic     [ 2:0]      ctx_mode_pair,
    output logic                 mode_8x8,
    output logic                 mode_flag_0,
    output logic     [ 2:0]      mode_rem_0,
    output logic                 mode_flag_1,
    output logic     [ 2:0]      mode_rem_1,
    output logic                 ctx_mb_finish,
    output mb_kind_e             ctx_mb_kind,
    input  logic     [15:0][3:0] cur_modes,
    input  logic     [15:0][4:0] cur_luma_tc,
    input  logic     [ 3:0][4:0] cur_cb_tc,
    input  logic     [ 3:0][4:0] cur_cr_tc,
    input  logic                 luma_dc_coded,
    input  logic     [ 1:0]      chroma_dc_coded,

    output logic                           pcm_valid,
    output logic [31:0]                    pcm_word,
    output logic [ 1:0]                    pcm_plane,
    output logic [ 5:0]                    pcm_index,
    output logic                           bank,
    output logic                           bank_clear,
    input  logic [ 1:0][NUM_COEF_BLKS-1:0] coef_sent,
    input  logic                           coef_idle,

    output logic             push_valid,
    input  logic             push_ready,
    output out_entry_t       push_entry,
    input  logic       [1:0] bank_release,
    input  logic             pic_done,
    input  logic             out_idle,

    output logic vld_cmd_idle
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_SLICE_WAIT,
    ST_SLICE_EVAL,
    ST_SWITCH,
    ST_CONCEAL,
    ST_SLICE_START,
    ST_MB_START,
    ST_MB_TYPE,
    ST_TRANSFORM,
    ST_PRED,
    ST_CHROMA,
    ST_CBP,
    ST_QP,
    ST_RESIDUAL,
    ST_PCM_ALIGN,
    ST_PCM,
    ST_MB_END,
    ST_PIC_END
  } state_e;

  typedef enum logic [1:0] {
    AFTER_SWITCH,
    AFTER_START,
    AFTER_END
  } after_e;

  localparam logic [3:0] MODE_DC = 4'd2;
  localparam int unsigned LIMIT_W = $clog2(PARSE_MB_CYCLE_LIMIT + 1);
  localparam logic [QP_W-1:0] QP_DEFAULT = QP_W'(26);

  // coded_block_pattern for intra macroblocks (ITU-T H.264, table 9-4)
  localparam logic [47:0][5:0] CBP_INTRA_420 = {
    6'd41,
    6'd38,
    6'd40,
    6'd36,
    6'd34,
    6'd33,
    6'd32,
    6'd25,
    6'd22,
    6'd9,
    6'd6,
    6'd24,
    6'd20,
    6'd18,
    6'd17,
    6'd8,
    6'd4,
    6'd2,
    6'd1,
    6'd44,
    6'd42,
    6'd37,
    6'd35,
    6'd28,
    6'd26,
    6'd21,
    6'd19,
    6'd12,
    6'd10,
    6'd5,
    6'd3,
    6'd16,
    6'd46,
    6'd45,
    6'd43,
    6'd39,
    6'd14,
    6'd13,
    6'd11,
    6'd7,
    6'd30,
    6'd29,
    6'd27,
    6'd23,
    6'd0,
    6'd15,
    6'd31,
    6'd47
  };
  localparam logic [15:0][3:0] CBP_INTRA_MONO = {
    4'd9,
    4'd6,
    4'd8,
    4'd4,
    4'd2,
    4'd1,
    4'd12,
    4'd10,
    4'd5,
    4'd3,
    4'd14,
    4'd13,
    4'd11,
    4'd7,
    4'd0,
    4'd15
  };

  state_e state;
  after_e after;
  bsf_view_t view;
  logic view_valid;
  logic mono;

  assign view = bsf_vld_view;
  assign view_valid = bsf_vld_view_valid;
  assign mono = (cmd_pic_cfg.chroma == CHROMA_MONO);

  // picture position
  logic [MB_ADDR_W-1:0] cur_mb;
  logic [MB_DIM_W-1:0] mb_x;
  logic [MB_DIM_W-1:0] mb_y;
  logic last_mb;
  logic pic_full;
  logic done_seen;
  logic [MB_ADDR_W-1:0] concealed;
  logic parse_error;

  assign last_mb  = (cur_mb == cmd_pic_cfg.pic_mbs - 1'b1);
  assign pic_full = (cur_mb >= cmd_pic_cfg.pic_mbs);

  // slice command and the slot records carry
  slice_cmd_t slice;
  logic have_slot;
  logic slot_used;
  logic [SLOT_W-1:0] rec_slot;
  logic [SLICE_NUM_W-1:0] rec_slice_num;
  logic [QP_W-1:0] rec_qp;
  deblock_ctrl_t rec_deblock;
  logic [MB_ADDR_W-1:0] slice_first_mb;
  logic [MB_ADDR_W-1:0] conceal_end;

  logic first_valid;
  logic slice_damaged;
  assign first_valid = (slice.cfg.first_mb >= cur_mb) && (slice.cfg.first_mb < cmd_pic_cfg.pic_mbs);
  assign slice_damaged = slice.cfg.entry_error || (slice.cfg.slice_type != SLICE_I) || !first_valid;

  // macroblock state
  mb_kind_e kind;
  logic transform_8x8;
  logic [1:0] i16_mode;
  logic [1:0] chroma_mode;
  logic [3:0] cbp_luma;
  logic [1:0] cbp_chroma;
  logic [QP_W-1:0] qp;
  logic [2:0] pred_count;
  logic [5:0] pcm_count;
  logic [NUM_COEF_BLKS-1:0] blocks_left;
  logic [1:0] bank_busy;
  logic [LIMIT_W-1:0] mb_cycles;
  logic push_done;
  logic wr_done;
  logic up_done;
  logic mb_error;

  // syntax elements at the head of the window
  logic [4:0] ue_code;
  logic ue_ok;
  assign ue_code = view.ue_value[4:0];
  assign ue_ok   = view.ue_valid && (view.ue_value[31:5] == '0);

  // I_16x16 types (ITU-T H.264, table 7-11)
  logic [4:0] i16_type;
  logic [2:0] i16_group;
  assign i16_type  = ue_code - 5'd1;
  assign i16_group = i16_type[4:2];

  // two prediction mode elements
  logic [5:0] mode_bits;
  assign mode_8x8 = transform_8x8;

  always_comb begin
    mode_flag_0 = view.window[63];
    mode_rem_0  = view.window[62:60];
    if (mode_flag_0) begin
      mode_flag_1 = view.window[62];
      mode_rem_1  = view.window[61:59];
    end else begin
      mode_flag_1 = view.window[59];
      mode_rem_1  = view.window[58:56];
    end
    mode_bits = (mode_flag_0 ? 6'd1 : 6'd4) + (mode_flag_1 ? 6'd1 : 6'd4);
  end

  // mb_qp_delta and the wrap of QPY (ITU-T H.264, 7.4.5)
  logic signed [7:0] qp_sum;
  logic [QP_W-1:0] qp_next;
  logic qp_delta_ok;
  assign qp_delta_ok = view.ue_valid && ($signed(
      view.se_value
  ) >= -32'sd26) && ($signed(
      view.se_value
  ) <= 32'sd25);
  assign qp_sum = $signed({2'b00, qp}) + $signed(view.se_value[7:0]);
  always_comb begin
    if (qp_sum < 0) begin
      qp_next = QP_W'(qp_sum + 8'sd52);
    end else if (qp_sum >= 8'sd52) begin
      qp_next = QP_W'(qp_sum - 8'sd52);
    end else begin
      qp_next = QP_W'(qp_sum);
    end
  end

  // residual blocks in syntax order, slot 0 luma DC, 1-16 luma, 17-18 chroma DC, 19-26 chroma AC
  logic [NUM_COEF_BLKS-1:0] blocks_coded;
  logic [NUM_COEF_BLKS-1:0] blocks_after;
  logic [4:0] first_slot;
  logic [4:0] next_slot;

  always_comb begin
    blocks_coded = '0;
    blocks_coded[0] = (kind == MB_I16X16);
    for (int quad = 0; quad < 4; quad++) begin
      blocks_coded[1+4*quad+:4] = {4{cbp_luma[quad]}};
    end
    if (!mono) begin
      blocks_coded[17+:2] = {2{cbp_chroma != 2'd0}};
      blocks_coded[19+:8] = {8{cbp_chroma == 2'd2}};
    end
    blocks_after = blocks_left & ~(NUM_COEF_BLKS'(1) << job_slot);
    first_slot = '0;
    next_slot = '0;
    for (int slot = NUM_COEF_BLKS - 1; slot >= 0; slot--) begin
      if (blocks_coded[slot]) first_slot = 5'(slot);
      if (blocks_after[slot]) next_slot = 5'(slot);
    end
  end

  always_comb begin
    job = '0;
    job.bank = bank;
    job.max_coeff = 5'd16;
    if (job_slot == 5'd0) begin
      job.blk  = BLK_IDX_W'(BLK_LUMA_DC);
      job.scan = SCAN_4X4;
    end else if (job_slot <= 5'd16) begin
      job.blk = job_slot - 1'b1;
      if (transform_8x8) begin
        job.scan = SCAN_8X8;
        job.blk  = {job_slot - 1'b1} & 5'b11100;
        job.sub  = 2'(job_slot - 1'b1);
      end else if (kind == MB_I16X16) begin
        job.scan = SCAN_4X4;
        job.max_coeff = 5'd15;
        job.start = 1'b1;
      end else begin
        job.scan = SCAN_4X4;
      end
    end else if (job_slot <= 5'd18) begin
      job.blk = job_slot;
      job.scan = SCAN_2X2;
      job.max_coeff = 5'd4;
    end else begin
      job.blk = job_slot;
      job.scan = SCAN_4X4;
      job.max_coeff = 5'd15;
      job.start = 1'b1;
    end
  end

  assign job_valid = (state == ST_RESIDUAL);

  // consumption by the header states
  logic parse_state;
  logic step;
  logic [5:0] header_bits;
  logic header_consume;

  assign parse_state = (state inside {ST_MB_TYPE, ST_TRANSFORM, ST_PRED, ST_CHROMA, ST_CBP, ST_QP,
                                      ST_RESIDUAL, ST_PCM_ALIGN, ST_PCM});
  assign step = view_valid && !view.overrun;

  always_comb begin
    header_consume = 1'b0;
    header_bits = '0;
    if (step) begin
      unique case (state)
        ST_MB_TYPE, ST_CHROMA, ST_CBP, ST_QP: begin
          header_consume = view.ue_valid;
          header_bits = view.ue_len;
        end
        ST_TRANSFORM: begin
          header_consume = 1'b1;
          header_bits = 6'd1;
        end
        ST_PRED: begin
          header_consume = 1'b1;
          header_bits = mode_bits;
        end
        ST_PCM_ALIGN: begin
          header_consume = (view.bit_pos != '0);
          header_bits = 6'd8 - {3'b000, view.bit_pos};
        end
        ST_PCM: begin
          header_consume = coef_idle;
          header_bits = 6'd32;
        end
        default: begin
        end
      endcase
    end
  end

  assign vld_bsf_consume_valid = (state == ST_RESIDUAL) ? res_consume_valid : header_consume;
  assign vld_bsf_consume_bits  = (state == ST_RESIDUAL) ? res_consume_bits : header_bits;

  // Intra16x16 and chroma modes need the upper, left or all neighbours (8.3.3, 8.3.4)
  function automatic logic planar_missing(input logic [1:0] mode, input logic [1:0] vertical,
                                          input logic [1:0] horizontal);
    if (mode == vertical) begin
      return !mb_above_avail;
    end else if (mode == horizontal) begin
      return !mb_left_avail;
    end else if (mode == 2'd3) begin
      return !(mb_above_avail && mb_left_avail && mb_corner_avail);
    end
    return 1'b0;
  endfunction

  // syntax errors of the current element
  logic syntax_error;

  always_comb begin
    syntax_error = 1'b0;
    if (view_valid && view.overrun && parse_state) begin
      syntax_error = 1'b1;
    end else if (step) begin
      unique case (state)
        ST_MB_TYPE: begin
          syntax_error = !ue_ok || (ue_code > 5'd25);
          if (ue_code != 5'd0 && ue_code != 5'd25) begin
            syntax_error = syntax_error || planar_missing(i16_type[1:0], 2'd0, 2'd1);
          end
        end
        ST_PRED: syntax_error = mode_bad;
        ST_CHROMA:
        syntax_error = !ue_ok || (ue_code > 5'd3) || planar_missing(ue_code[1:0], 2'd2, 2'd1);
        ST_CBP: syntax_error = !view.ue_valid || (view.ue_value > (mono ? 32'd15 : 32'd47));
        ST_QP: syntax_error = !qp_delta_ok;
        ST_PCM_ALIGN:
        syntax_error = ((view.window[63:56] >> view.bit_pos) != '0) && (view.bit_pos != '0);
        ST_RESIDUAL: syntax_error = res_error;
        default: syntax_error = 1'b0;
      endcase
    end
    if (parse_state && mb_cycles >= LIMIT_W'(PARSE_MB_CYCLE_LIMIT)) begin
      syntax_error = 1'b1;
    end
  end

  // records of the current macroblock
  logic concealing;
  assign concealing = (state == ST_CONCEAL);

  hv_vld_rec u_rec (
      .concealing     (concealing),
      .mb_x           (MB_X_W'(mb_x)),
      .mb_y           (MB_Y_W'(mb_y)),
      .rec_slot       (rec_slot),
      .rec_slice_num  (rec_slice_num),
      .rec_qp         (rec_qp),
      .rec_deblock    (rec_deblock),
      .slot_used      (slot_used),
      .last_mb        (last_mb),
      .kind           (kind),
      .transform_8x8  (transform_8x8),
      .i16_mode       (i16_mode),
      .chroma_mode    (chroma_mode),
      .cbp_luma       (cbp_luma),
      .cbp_chroma     (cbp_chroma),
      .qp             (qp),
      .cur_modes      (cur_modes),
      .cur_luma_tc    (cur_luma_tc),
      .cur_cb_tc      (cur_cb_tc),
      .cur_cr_tc      (cur_cr_tc),
      .luma_dc_coded  (luma_dc_coded),
      .chroma_dc_coded(chroma_dc_coded),
      .bank           (bank),
      .coef_sent      (coef_sent),
      .push_entry     (push_entry),
      .nbr_entry      (vld_nbr_syn_wr)
  );

  // handshakes of a finished macroblock, each taken once
  logic conceal_mb;
  logic finishing;
  logic finish_done;
  logic begin_decode;

  assign conceal_mb = concealing && !pic_full && (cur_mb < conceal_end);
  assign finishing = conceal_mb || (state == ST_MB_END && coef_idle && view_valid && !view.overrun);
  assign vld_nbr_syn_wr_valid = finishing && !wr_done;
  assign push_valid = finishing && !push_done;
  assign begin_decode = (state == ST_MB_START) && !bank_busy[bank];
  assign vld_nbr_syn_up_ready = begin_decode || (conceal_mb && !up_done);
  assign finish_done = finishing && (wr_done || nbr_vld_syn_wr_ready) && (push_done || push_ready)
      && (up_done || nbr_vld_syn_up_valid || !concealing);

  // above and left availability (ITU-T H.264, 6.4.9), a concealed neighbour is never available
  logic left_decoded;
  logic above_in_slice;
  assign above_in_slice = ({1'b0, cur_mb} >= {1'b0, slice_first_mb} + (MB_ADDR_W + 1)'(cmd_pic_cfg.width_mbs));
  assign ctx_above_ok = !concealing && nbr_vld_syn_up.above_avail
      && (nbr_vld_syn_up.above.kind != MB_CONCEAL) && above_in_slice;
  assign ctx_left_ok = !concealing && (mb_x != '0) && (cur_mb > slice_first_mb) && left_decoded;
  assign ctx_corner_ok = !concealing && (mb_x != '0)
      && ({1'b0, cur_mb} > {1'b0, slice_first_mb} + (MB_ADDR_W + 1)'(cmd_pic_cfg.width_mbs));
  assign ctx_mb_begin = (begin_decode && nbr_vld_syn_up_valid) || finish_done && concealing;
  assign ctx_mb_finish = finish_done;
  assign ctx_mb_kind = concealing ? MB_CONCEAL : kind;
  assign ctx_mode_write = (state == ST_PRED) && step;
  assign ctx_mode_pair = pred_count;

  // coefficient store
  logic [1:0] pcm_plane_q;
  assign bank_clear = begin_decode && nbr_vld_syn_up_valid;
  assign pcm_valid = (state == ST_PCM) && step && coef_idle;
  assign pcm_word = view.window[63:32];
  assign pcm_index = pcm_count;
  assign pcm_plane = pcm_plane_q;

  // errors discard the rest of the slice
  assign mb_error = syntax_error || (state == ST_MB_END && view_valid && view.overrun);
  assign parse_abort = mb_error;

  // bitstream start and commands
  assign vld_bsf_start_valid = (state == ST_SLICE_START);
  assign vld_bsf_start = '{
          mode: BSF_MODE_H264,
          addr: slice.cfg.data_addr,
          bit_offset: slice.cfg.data_bit,
          end_addr: slice.cfg.end_addr
      };
  assign vld_cmd_slice_ready = (state == ST_SLICE_WAIT);

  always_comb begin
    vld_cmd_slot_free_valid = 1'b0;
    vld_cmd_slot_free = slice.slot;
    if (state == ST_SLICE_EVAL && (pic_full || (have_slot && slice.cfg.entry_error) || (!first_valid
        && (have_slot || !(slice.cfg.entry_error || slice.cfg.last))))) begin
      vld_cmd_slot_free_valid = 1'b1;
    end
    if (state == ST_SWITCH && have_slot && !slot_used) begin
      vld_cmd_slot_free_valid = 1'b1;
      vld_cmd_slot_free = rec_slot;
    end
  end

  assign vld_cmd_result_valid = (state == ST_PIC_END) && done_seen;
  assign vld_cmd_result = '{
          mbs: cmd_pic_cfg.pic_mbs,
          concealed: concealed,
          parse_error: parse_error
      };
  assign vld_cmd_idle = (state == ST_IDLE) && out_idle;

  logic [5:0] cbp_code;
  assign cbp_code = mono ? {2'b00, CBP_INTRA_MONO[view.ue_value[3:0]]} : CBP_INTRA_420[view.ue_value[5:0]];

  // state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      after <= AFTER_END;
      slice <= '0;
      cur_mb <= '0;
      mb_x <= '0;
      mb_y <= '0;
      done_seen <= 1'b0;
      concealed <= '0;
      parse_error <= 1'b0;
      have_slot <= 1'b0;
      slot_used <= 1'b0;
      rec_slot <= '0;
      rec_slice_num <= '0;
      rec_qp <= QP_DEFAULT;
      rec_deblock <= '0;
      slice_first_mb <= '0;
      conceal_end <= '0;
      kind <= MB_I4X4;
      transform_8x8 <= 1'b0;
      i16_mode <= '0;
      chroma_mode <= '0;
      cbp_luma <= '0;
      cbp_chroma <= '0;
      qp <= QP_DEFAULT;
      pred_count <= '0;
      pcm_count <= '0;
      pcm_plane_q <= '0;
      blocks_left <= '0;
      job_slot <= '0;
      bank <= 1'b0;
      bank_busy <= '0;
      mb_cycles <= '0;
      push_done <= 1'b0;
      wr_done <= 1'b0;
      up_done <= 1'b0;
      left_decoded <= 1'b0;
    end else if (cmd_eng_clear) begin
      state <= ST_IDLE;
      bank <= 1'b0;
      bank_busy <= '0;
      push_done <= 1'b0;
      wr_done <= 1'b0;
      up_done <= 1'b0;
    end else if (cmd_pic_start) begin
      state <= ST_SLICE_WAIT;
      cur_mb <= '0;
      mb_x <= '0;
      mb_y <= '0;
      done_seen <= 1'b0;
      concealed <= '0;
      parse_error <= 1'b0;
      have_slot <= 1'b0;
      slot_used <= 1'b0;
      rec_qp <= QP_DEFAULT;
      rec_deblock <= '0;
      push_done <= 1'b0;
      wr_done <= 1'b0;
      up_done <= 1'b0;
      left_decoded <= 1'b0;
      bank_busy <= bank_busy & ~bank_release;
    end else begin
      // a bank is busy from the hand-over until the output stage has read it
      bank_busy <= bank_busy & ~bank_release;
      if (push_valid && push_ready && !concealing) begin
        bank_busy[bank] <= 1'b1;
      end
      if (pic_done) begin
        done_seen <= 1'b1;
      end
      if (parse_state && mb_cycles < LIMIT_W'(PARSE_MB_CYCLE_LIMIT)) begin
        mb_cycles <= mb_cycles + 1'b1;
      end

      // handshakes of a finished macroblock
      if (finishing) begin
        if (finish_done) begin
          push_done <= 1'b0;
          wr_done   <= 1'b0;
          up_done   <= 1'b0;
        end else begin
          push_done <= push_done || push_ready;
          wr_done   <= wr_done || nbr_vld_syn_wr_ready;
          up_done   <= up_done || (concealing && nbr_vld_syn_up_valid);
        end
      end
      if (finish_done) begin
        slot_used <= 1'b1;
        cur_mb <= cur_mb + 1'b1;
        if (mb_x == cmd_pic_cfg.width_mbs - 1'b1) begin
          mb_x <= '0;
          mb_y <= mb_y + 1'b1;
        end else begin
          mb_x <= mb_x + 1'b1;
        end
        left_decoded <= !concealing;
        if (concealing) begin
          concealed   <= concealed + 1'b1;
          parse_error <= 1'b1;
        end else begin
          bank <= !bank;
        end
      end

      // the upper record of the failing macroblock is already taken
      if (mb_error) begin
        up_done <= 1'b1;
        parse_error <= 1'b1;
        if (slice.cfg.last) begin
          conceal_end <= cmd_pic_cfg.pic_mbs;
          after <= AFTER_END;
          state <= ST_CONCEAL;
        end else begin
          state <= ST_SLICE_WAIT;
        end
      end else begin
        unique case (state)
          ST_SLICE_WAIT: begin
            if (cmd_vld_slice_valid) begin
              slice <= cmd_vld_slice;
              state <= ST_SLICE_EVAL;
            end
          end
          ST_SLICE_EVAL: begin
            if (pic_full) begin
              parse_error <= 1'b1;
              state <= slice.cfg.last ? ST_PIC_END : ST_SLICE_WAIT;
            end else if (!have_slot && (first_valid || slice.cfg.entry_error || slice.cfg.last)) begin
              state <= ST_SWITCH;
            end else if ((have_slot && slice.cfg.entry_error) || !first_valid) begin
              parse_error <= 1'b1;
              if (slice.cfg.last) begin
                conceal_end <= cmd_pic_cfg.pic_mbs;
                after <= AFTER_END;
                state <= ST_CONCEAL;
              end else begin
                state <= ST_SLICE_WAIT;
              end
            end else begin
              conceal_end <= slice.cfg.first_mb;
              after <= AFTER_SWITCH;
              state <= ST_CONCEAL;
            end
          end
          ST_SWITCH: begin
            have_slot <= 1'b1;
            slot_used <= 1'b0;
            rec_slot <= slice.slot;
            rec_slice_num <= slice.cfg.slice_num;
            slice_first_mb <= slice.cfg.first_mb;
            if (!slice.cfg.entry_error) begin
              rec_qp <= slice.cfg.slice_qp;
              rec_deblock <= '{
                  deblock_idc: slice.cfg.deblock_idc,
                  alpha_offset_div2: slice.cfg.alpha_offset_div2,
                  beta_offset_div2: slice.cfg.beta_offset_div2
              };
            end
            qp <= slice.cfg.slice_qp;
            if (slice_damaged) begin
              parse_error <= 1'b1;
              if (slice.cfg.last) begin
                conceal_end <= cmd_pic_cfg.pic_mbs;
                after <= AFTER_END;
                state <= ST_CONCEAL;
              end else begin
                state <= ST_SLICE_WAIT;
              end
            end else if (slice.cfg.first_mb > cur_mb) begin
              conceal_end <= slice.cfg.first_mb;
              after <= AFTER_START;
              state <= ST_CONCEAL;
            end else begin
              state <= ST_SLICE_START;
            end
          end
          ST_CONCEAL: begin
            if (!conceal_mb) begin
              unique case (after)
                AFTER_SWITCH: state <= ST_SWITCH;
                AFTER_START: state <= ST_SLICE_START;
                default: state <= ST_PIC_END;
              endcase
            end
          end
          ST_SLICE_START: begin
            if (bsf_vld_start_ready) begin
              state <= ST_MB_START;
            end
          end
          ST_MB_START: begin
            if (begin_decode && nbr_vld_syn_up_valid) begin
              mb_cycles <= '0;
              kind <= MB_I4X4;
              transform_8x8 <= 1'b0;
              i16_mode <= 2'(MODE_DC);
              chroma_mode <= '0;
              cbp_luma <= '0;
              cbp_chroma <= '0;
              pred_count <= '0;
              state <= ST_MB_TYPE;
            end
          end
          ST_MB_TYPE: begin
            if (step) begin
              if (ue_code == 5'd0) begin
                state <= cmd_pic_cfg.transform_8x8_mode ? ST_TRANSFORM : ST_PRED;
              end else if (ue_code == 5'd25) begin
                kind  <= MB_IPCM;
                state <= ST_PCM_ALIGN;
              end else begin
                kind <= MB_I16X16;
                i16_mode <= i16_type[1:0];
                cbp_chroma <= (i16_group >= 3'd3) ? 2'(i16_group - 3'd3) : 2'(i16_group);
                cbp_luma <= (ue_code >= 5'd13) ? 4'hf : 4'h0;
                state <= mono ? ST_QP : ST_CHROMA;
              end
            end
          end
          ST_TRANSFORM: begin
            if (step) begin
              transform_8x8 <= view.window[63];
              kind <= view.window[63] ? MB_I8X8 : MB_I4X4;
              state <= ST_PRED;
            end
          end
          ST_PRED: begin
            if (step) begin
              pred_count <= pred_count + 1'b1;
              if (pred_count == (transform_8x8 ? 3'd1 : 3'd7)) begin
                state <= mono ? ST_CBP : ST_CHROMA;
              end
            end
          end
          ST_CHROMA: begin
            if (step) begin
              chroma_mode <= ue_code[1:0];
              state <= (kind == MB_I16X16) ? ST_QP : ST_CBP;
            end
          end
          ST_CBP: begin
            if (step) begin
              cbp_luma <= cbp_code[3:0];
              cbp_chroma <= cbp_code[5:4];
              state <= (cbp_code == '0) ? ST_MB_END : ST_QP;
            end
          end
          ST_QP: begin
            if (step) begin
              qp <= qp_next;
              blocks_left <= blocks_coded;
              job_slot <= first_slot;
              state <= (blocks_coded == '0) ? ST_MB_END : ST_RESIDUAL;
            end
          end
          ST_RESIDUAL: begin
            if (job_done) begin
              blocks_left <= blocks_after;
              job_slot <= next_slot;
              if (blocks_after == '0) begin
                state <= ST_MB_END;
              end
            end
          end
          ST_PCM_ALIGN: begin
            if (step) begin
              pcm_count <= '0;
              pcm_plane_q <= '0;
              state <= ST_PCM;
            end
          end
          ST_PCM: begin
            if (pcm_valid) begin
              pcm_count <= pcm_count + 1'b1;
              if (pcm_plane_q == 2'd0 && pcm_count == 6'd63 || pcm_plane_q != 2'd0 && pcm_count == 6'd15) begin
                pcm_count   <= '0;
                pcm_plane_q <= pcm_plane_q + 1'b1;
                if (mono || pcm_plane_q == 2'd2) begin
                  state <= ST_MB_END;
                end
              end
            end
          end
          ST_MB_END: begin
            if (finish_done) begin
              if (last_mb) begin
                if (!view.trailing) begin
                  parse_error <= 1'b1;
                end
                state <= slice.cfg.last ? ST_PIC_END : ST_SLICE_WAIT;
              end else if (view.trailing) begin
                if (slice.cfg.last) begin
                  parse_error <= 1'b1;
                  conceal_end <= cmd_pic_cfg.pic_mbs;
                  after <= AFTER_END;
                  state <= ST_CONCEAL;
                end else begin
                  state <= ST_SLICE_WAIT;
                end
              end else begin
                state <= ST_MB_START;
              end
            end
          end
          ST_PIC_END: begin
            if (vld_cmd_result_valid) begin
              state <= ST_IDLE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{view.bits_left, view.bits_left_exact, view.ue_value[31:6],
                           nbr_vld_syn_up.above_right_avail, nbr_vld_syn_up.above_right,
                           nbr_vld_syn_up.above.slice_num, cmd_pic_cfg};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
