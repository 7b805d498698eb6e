module hv_interp
  import hv_pkg::*;
  import hv_interp_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      cmd_pic_start,
    // only the chroma format is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pic_cfg_t  cmd_pic_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      cmd_eng_clear,
    output logic      interp_cmd_idle,
    input  logic      mvp_interp_cmd_valid,
    output logic      interp_mvp_cmd_ready,
    input  pred_cmd_t mvp_interp_cmd,
    input  logic      mcf_interp_row_valid,
    output logic      interp_mcf_row_ready,
    // rows are counted from the command, and a row with a read error is used as delivered
    /* verilator lint_off UNUSEDSIGNAL */
    input  ref_row_t  mcf_interp_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      interp_ipred_pix_valid,
    input  logic      ipred_interp_pix_ready,
    output pix_blk_t  interp_ipred_pix
);

  logic clear;

  assign clear = cmd_eng_clear;

  // picture configuration
  logic cfg_mono;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_mono <= 1'b0;
    end else if (clear) begin
      cfg_mono <= 1'b0;
    end else if (cmd_pic_start) begin
      cfg_mono <= (cmd_pic_cfg.chroma == CHROMA_MONO);
    end
  end

  // commands and rows
  logic                                      seq_filt_valid_s0;
  logic     [REF_ROW_SAMPLES-1:0][PIX_W-1:0] seq_filt_pix_s0;
  logic     [REF_ROW_SAMPLES-1:0][PIX_W-1:0] seq_filt_below_s0;
  row_tag_t                                  seq_filt_tag_s0;
  logic                                      seq_idle;
  logic                                      buf_seq_free_valid;
  logic                                      buf_seq_free_bank;

  hv_interp_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .cfg_mono(cfg_mono),
      .mvp_interp_cmd_valid(mvp_interp_cmd_valid),
      .interp_mvp_cmd_ready(interp_mvp_cmd_ready),
      .mvp_interp_cmd(mvp_interp_cmd),
      .mcf_interp_row_valid(mcf_interp_row_valid),
      .interp_mcf_row_ready(interp_mcf_row_ready),
      .mcf_interp_row_pix(mcf_interp_row.pix),
      .mcf_interp_row_pix_below(mcf_interp_row.pix_below),
      .buf_seq_free_valid(buf_seq_free_valid),
      .buf_seq_free_bank(buf_seq_free_bank),
      .seq_filt_valid_s0(seq_filt_valid_s0),
      .seq_filt_pix_s0(seq_filt_pix_s0),
      .seq_filt_below_s0(seq_filt_below_s0),
      .seq_filt_tag_s0(seq_filt_tag_s0),
      .seq_idle(seq_idle)
  );

  // horizontal filter
  logic                                 hfilt_valid_s2;
  row_tag_t                             hfilt_tag_s2;
  logic     [FULL_COLS-1:0][ PIX_W-1:0] hfilt_full_s2;
  logic     [    LANES-1:0][HALF_W-1:0] hfilt_half_s2;
  logic                                 hfilt_busy;

  hv_interp_hfilt u_hfilt (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .seq_filt_valid_s0(seq_filt_valid_s0),
      .seq_filt_pix_s0(seq_filt_pix_s0),
      .seq_filt_below_s0(seq_filt_below_s0),
      .seq_filt_tag_s0(seq_filt_tag_s0),
      .hfilt_valid_s2(hfilt_valid_s2),
      .hfilt_tag_s2(hfilt_tag_s2),
      .hfilt_full_s2(hfilt_full_s2),
      .hfilt_half_s2(hfilt_half_s2),
      .hfilt_busy(hfilt_busy)
  );

  // vertical filter and quarter positions
  logic                            vfilt_valid_s5;
  row_tag_t                        vfilt_tag_s5;
  logic                            vfilt_valid_s6;
  row_tag_t                        vfilt_tag_s6;
  logic     [LANES-1:0][PIX_W-1:0] vfilt_pred_s6;
  logic                            vfilt_busy;

  hv_interp_vfilt u_vfilt (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .hfilt_valid_s2(hfilt_valid_s2),
      .hfilt_tag_s2(hfilt_tag_s2),
      .hfilt_full_s2(hfilt_full_s2),
      .hfilt_half_s2(hfilt_half_s2),
      .vfilt_valid_s5(vfilt_valid_s5),
      .vfilt_tag_s5(vfilt_tag_s5),
      .vfilt_valid_s6(vfilt_valid_s6),
      .vfilt_tag_s6(vfilt_tag_s6),
      .vfilt_pred_s6(vfilt_pred_s6),
      .vfilt_busy(vfilt_busy)
  );

  // weighting
  logic                            wgt_valid_s9;
  row_tag_t                        wgt_tag_s9;
  logic     [LANES-1:0][PIX_W-1:0] wgt_pix_s9;
  logic                            wgt_busy;

  hv_interp_wgt u_wgt (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .vfilt_valid_s5(vfilt_valid_s5),
      .vfilt_tag_s5(vfilt_tag_s5),
      .vfilt_valid_s6(vfilt_valid_s6),
      .vfilt_tag_s6(vfilt_tag_s6),
      .vfilt_pred_s6(vfilt_pred_s6),
      .wgt_valid_s9(wgt_valid_s9),
      .wgt_tag_s9(wgt_tag_s9),
      .wgt_pix_s9(wgt_pix_s9),
      .wgt_busy(wgt_busy)
  );

  // macroblock buffer
  logic buf_idle;

  hv_interp_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .cfg_mono(cfg_mono),
      .wgt_valid_s9(wgt_valid_s9),
      .wgt_tag_s9(wgt_tag_s9),
      .wgt_pix_s9(wgt_pix_s9),
      .buf_seq_free_valid(buf_seq_free_valid),
      .buf_seq_free_bank(buf_seq_free_bank),
      .interp_ipred_pix_valid(interp_ipred_pix_valid),
      .ipred_interp_pix_ready(ipred_interp_pix_ready),
      .interp_ipred_pix(interp_ipred_pix),
      .buf_idle(buf_idle)
  );

  // rows in flight keep the unit busy
  assign interp_cmd_idle = seq_idle && !seq_filt_valid_s0 && !hfilt_busy && !vfilt_busy &&
      !wgt_busy && buf_idle;

endmodule
