module hv_vld_slice
  import hv_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     cmd_pic_start,
    input pic_cfg_t cmd_pic_cfg,
    input logic     cmd_eng_clear,

    input  logic       cmd_vld_slice_valid,
    output logic       vld_cmd_slice_ready,
    input  slice_cmd_t cmd_vld_slice,
    input  logic       inter_enable,

    output logic                       vld_cmd_slot_free_valid,
    output logic          [SLOT_W-1:0] vld_cmd_slot_free,
    output logic                       vld_cmd_result_valid,
    output parse_result_t              vld_cmd_result,

    output logic       vld_bsf_start_valid,
    input  logic       bsf_vld_start_ready,
    output bsf_start_t vld_bsf_start,
    input  logic       view_trailing,
    input  logic       data_error,

    output logic     push_valid,
    input  logic     push_ready,
    output logic     vld_nbr_syn_wr_valid,
    input  logic     nbr_vld_syn_wr_ready,
    input  logic     nbr_vld_syn_up_valid,
    input  logic     up_above_avail,
    input  mb_kind_e up_above_kind,
    output logic     conceal_up_ready,

    output logic                             parse_go,
    output logic        [     QP_W-1:0]      slice_qp,
    output slice_type_e                      slice_type,
    output logic        [          1:0]      cabac_init_idc,
    output logic        [          1:0][4:0] num_ref_minus1,
    output logic        [MB_ADDR_W-1:0]      mbs_left,
    output logic                             up_held,
    output logic                             last_mb,
    input  logic                             mb_complete,
    input  logic                             mb_error,
    output logic                             finish_done,
    output logic                             concealing,
    output logic                             conceal_begin,

    output logic ctx_above_ok,
    output logic ctx_left_ok,
    output logic ctx_corner_ok,
    output logic ctx_prev_ok,

    output logic          [     MB_X_W-1:0] rec_mb_x,
    output logic          [     MB_Y_W-1:0] rec_mb_y,
    output logic                            rec_bottom,
    input  logic                            mbaff_pic,
    output logic          [     SLOT_W-1:0] rec_slot,
    output logic          [SLICE_NUM_W-1:0] rec_slice_num,
    output logic          [       QP_W-1:0] rec_qp,
    output deblock_ctrl_t                   rec_deblock,
    output logic                            slot_used,

    input  logic pic_done,
    input  logic out_idle,
    output logic vld_cmd_idle
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SLICE_WAIT,
    ST_SLICE_EVAL,
    ST_SWITCH,
    ST_CONCEAL,
    ST_SLICE_START,
    ST_DECODE,
    ST_PIC_END
  } state_e;

  typedef enum logic [1:0] {
    AFTER_SWITCH,
    AFTER_START,
    AFTER_END
  } after_e;

  localparam logic [QP_W-1:0] QP_DEFAULT = QP_W'(26);

  state_e state;
  after_e after;

  // picture position
  logic [MB_ADDR_W-1:0] cur_mb;
  logic [MB_DIM_W-1:0] mb_x;
  logic [MB_DIM_W-1:0] mb_y;
  logic mb_bottom;
  logic mbaff;
  logic pic_full;
  logic done_seen;
  logic [MB_ADDR_W-1:0] concealed;
  logic parse_error;

  // the picture size is kept in flops from the start, so no port reaches an output or the
  // position tests through logic
  logic [MB_ADDR_W-1:0] pic_mbs;
  logic [MB_DIM_W-1:0] width_mbs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pic_mbs   <= '0;
      width_mbs <= '0;
    end else if (cmd_eng_clear) begin
      pic_mbs   <= '0;
      width_mbs <= '0;
    end else if (cmd_pic_start) begin
      pic_mbs   <= cmd_pic_cfg.pic_mbs;
      width_mbs <= cmd_pic_cfg.width_mbs;
    end
  end

  assign last_mb = (cur_mb == pic_mbs - 1'b1);
  assign pic_full = (cur_mb >= pic_mbs);
  // an MBAFF frame walks pairs, and mb_y then counts pair rows
  assign mbaff = mbaff_pic;
  assign rec_mb_x = MB_X_W'(mb_x);
  assign rec_mb_y = mbaff ? MB_Y_W'({mb_y, mb_bottom}) : MB_Y_W'(mb_y);
  assign rec_bottom = mbaff && mb_bottom;

  // slice command and the slot records carry
  slice_cmd_t slice;
  logic have_slot;
  logic [MB_ADDR_W-1:0] slice_first_mb;
  logic [MB_ADDR_W-1:0] conceal_end;

  logic first_valid;
  logic slice_damaged;
  assign first_valid = (slice.cfg.first_mb >= cur_mb) && (slice.cfg.first_mb < pic_mbs);
  assign slice_damaged = slice.cfg.entry_error || ((slice.cfg.slice_type != SLICE_I) && !inter_enable)
      || !first_valid;
  assign slice_qp = slice.cfg.slice_qp;
  assign slice_type = slice.cfg.slice_type;
  assign cabac_init_idc = slice.cfg.cabac_init_idc;
  assign num_ref_minus1 = {slice.cfg.num_ref_l1_minus1, slice.cfg.num_ref_l0_minus1};
  assign mbs_left = pic_mbs - cur_mb;

  // handshakes of a finished macroblock, each taken once
  logic push_done;
  logic wr_done;
  logic up_done;
  logic conceal_mb;
  logic finishing;

  assign concealing = (state == ST_CONCEAL);
  assign conceal_mb = concealing && !pic_full && (cur_mb < conceal_end);
  assign finishing = conceal_mb || mb_complete;
  assign vld_nbr_syn_wr_valid = finishing && !wr_done;
  assign push_valid = finishing && !push_done;
  assign conceal_up_ready = conceal_mb && !up_done;
  assign finish_done = finishing && (wr_done || nbr_vld_syn_wr_ready) && (push_done || push_ready)
      && (up_done || nbr_vld_syn_up_valid || !concealing);
  assign conceal_begin = finish_done && concealing;

  // the bundle of the current macroblock is already taken by a parse that failed
  assign up_held = up_done;

  // above and left availability (ITU-T H.264, 6.4.9 and 6.4.10), a concealed neighbour is never available
  logic left_decoded;
  logic above_in_slice;
  logic left_in_slice;
  logic corner_in_slice;
  logic prev_in_slice;
  logic [MB_ADDR_W:0] row_step;

  // in MBAFF frames the pairs above and left are tested from the top macroblock of the current pair
  assign row_step = mbaff ? (MB_ADDR_W + 1)'({width_mbs, 1'b0}) : (MB_ADDR_W + 1)'(width_mbs);

  // above, left, corner and previous macroblock inside the slice
  function automatic logic [3:0] slice_tests(input logic [MB_ADDR_W-1:0] mb, input logic bottom);
    logic [MB_ADDR_W:0] distance;
    logic not_before;
    distance   = {1'b0, mb} - (MB_ADDR_W + 1)'(bottom) - {1'b0, slice_first_mb};
    not_before = !distance[MB_ADDR_W];
    return {
      not_before && (distance >= row_step),
      not_before && (distance >= (mbaff ? (MB_ADDR_W + 1)'(2) : (MB_ADDR_W + 1)'(1))),
      not_before && (mbaff ? (distance >= row_step + (MB_ADDR_W + 1)'(2)) : (distance > row_step)),
      mb > slice_first_mb
    };
  endfunction

  // the tests are registered from the position of the next cycle, so a macroblock start sees them
  // straight from flops. the first macroblock of a slice starts cycles after slice_first_mb is set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {above_in_slice, left_in_slice, corner_in_slice, prev_in_slice} <= '0;
    end else if (finish_done) begin
      {above_in_slice, left_in_slice, corner_in_slice, prev_in_slice} <=
          slice_tests(cur_mb + 1'b1, mbaff && !mb_bottom);
    end else begin
      {above_in_slice, left_in_slice, corner_in_slice, prev_in_slice} <=
          slice_tests(cur_mb, rec_bottom);
    end
  end

  assign ctx_above_ok = !concealing && !up_done && up_above_avail && (up_above_kind != MB_CONCEAL)
      && above_in_slice;
  assign ctx_left_ok = !concealing && (mb_x != '0) && left_in_slice && left_decoded;
  assign ctx_corner_ok = !concealing && (mb_x != '0) && corner_in_slice;
  // the macroblock before a bottom one is the top one of its own pair
  assign ctx_prev_ok = !concealing && prev_in_slice && (rec_bottom || left_decoded);

  // bitstream start and commands
  assign vld_bsf_start_valid = (state == ST_SLICE_START);
  assign vld_bsf_start = '{
          mode: BSF_MODE_H264,
          addr: slice.cfg.data_addr,
          bit_offset: slice.cfg.data_bit,
          end_addr: slice.cfg.end_addr
      };
  assign parse_go = (state == ST_SLICE_START) && bsf_vld_start_ready;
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
  assign vld_cmd_result = '{mbs: pic_mbs, concealed: concealed, parse_error: parse_error};
  assign vld_cmd_idle = (state == ST_IDLE) && out_idle;

  // state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      after <= AFTER_END;
      slice <= '0;
      cur_mb <= '0;
      mb_x <= '0;
      mb_y <= '0;
      mb_bottom <= 1'b0;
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
      push_done <= 1'b0;
      wr_done <= 1'b0;
      up_done <= 1'b0;
      left_decoded <= 1'b0;
    end else if (cmd_eng_clear) begin
      state <= ST_IDLE;
      push_done <= 1'b0;
      wr_done <= 1'b0;
      up_done <= 1'b0;
    end else if (cmd_pic_start) begin
      state <= ST_SLICE_WAIT;
      cur_mb <= '0;
      mb_x <= '0;
      mb_y <= '0;
      mb_bottom <= 1'b0;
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
    end else begin
      if (pic_done) begin
        done_seen <= 1'b1;
      end
      if (data_error) begin
        parse_error <= 1'b1;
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
        mb_bottom <= mbaff && !mb_bottom;
        if (!mbaff || mb_bottom) begin
          left_decoded <= !concealing;
          if (mb_x == width_mbs - 1'b1) begin
            mb_x <= '0;
            mb_y <= mb_y + 1'b1;
          end else begin
            mb_x <= mb_x + 1'b1;
          end
        end
        if (concealing) begin
          concealed   <= concealed + 1'b1;
          parse_error <= 1'b1;
        end
      end

      // the upper record of the failing macroblock is already taken
      if (mb_error) begin
        up_done <= 1'b1;
        parse_error <= 1'b1;
        if (slice.cfg.last) begin
          conceal_end <= pic_mbs;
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
                conceal_end <= pic_mbs;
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
            if (slice_damaged) begin
              parse_error <= 1'b1;
              if (slice.cfg.last) begin
                conceal_end <= pic_mbs;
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
              state <= ST_DECODE;
            end
          end
          ST_DECODE: begin
            if (finish_done) begin
              if (last_mb) begin
                if (!view_trailing) begin
                  parse_error <= 1'b1;
                end
                state <= slice.cfg.last ? ST_PIC_END : ST_SLICE_WAIT;
              end else if (view_trailing) begin
                if (slice.cfg.last) begin
                  parse_error <= 1'b1;
                  conceal_end <= pic_mbs;
                  after <= AFTER_END;
                  state <= ST_CONCEAL;
                end else begin
                  state <= ST_SLICE_WAIT;
                end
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
  logic unused_cfg;
  assign unused_cfg = ^cmd_pic_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
