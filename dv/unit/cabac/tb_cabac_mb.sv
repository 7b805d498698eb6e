// stimulus is driven from initial blocks and DPI results are read whole
/* verilator lint_off PROCASSINIT */
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDLOOP */
module tb_cabac_mb;
  import hv_pkg::*;
  import hv_cabac_pkg::*;

  import "DPI-C" function void tb_seed(input int seed);
  import "DPI-C" function int tb_rand(input int n);
  import "DPI-C" function int tb_mem(input longint addr);
  import "DPI-C" function void tb_new_picture(
    input  int damage,
    output int w,
    output int h,
    output int mono,
    output int t8,
    output int field,
    output int slice_count,
    output int expect_error
  );
  import "DPI-C" function void tb_slice(
    input  int     k,
    output int     first,
    output int     count,
    output int     qp,
    output longint addr,
    output longint end_addr
  );
  import "DPI-C" function int tb_got_block(
    input int addr,
    input int blk,
    input bit [255:0] coef
  );
  import "DPI-C" function int tb_check_record(
    input int addr,
    input int kind,
    input int t8,
    input int i16,
    input int prev,
    input bit [47:0] rem,
    input int chroma,
    input int cbp,
    input int qp,
    input int sent,
    input int end_of_slice
  );
  import "DPI-C" function int tb_summary();
  import "DPI-C" function int tb_open_clip(
    input string path,
    input int    mbaff
  );
  import "DPI-C" function int tb_open_case(
    input string name,
    input int    seed
  );
  import "DPI-C" function int tb_clip_bin(
    input int ctx_idx,
    input int bin
  );
  import "DPI-C" function void tb_clip_picture(
    output int w,
    output int h,
    output int mono,
    output int t8,
    output int field,
    output int slice_count,
    output int direct_8x8,
    output int mbaff
  );
  import "DPI-C" function void tb_clip_slice(
    input  int     k,
    output int     first,
    output int     count,
    output int     qp,
    output longint addr,
    output int     bit_offset,
    output longint end_addr,
    output int     slice_type,
    output int     idc,
    output int     ref_l0,
    output int     ref_l1
  );
  import "DPI-C" function void tb_clip_nbr(
    input  int                      addr,
    output bit [NBR_CABAC_BITS-1:0] nbr,
    output int                      kind,
    output int                      t8,
    output int                      cbp,
    output int                      chroma
  );
  import "DPI-C" function int tb_clip_inter(
    input int addr,
    input bit [$bits(mb_inter_syn_t)-1:0] inter,
    input bit [NBR_CABAC_BITS-1:0] nbr
  );
  import "DPI-C" function void tb_clip_counts(
    output int p_pictures,
    output int b_pictures
  );

  localparam int unsigned MAX_MBS = 16384;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // bitstream fetch and its memory
  logic cmd_pic_start = 1'b0;
  pic_cfg_t cmd_pic_cfg = '0;
  logic bsf_cmd_idle;
  logic start_valid = 1'b0;
  logic start_ready;
  bsf_start_t start = '0;
  bsf_win_t win;
  logic [WIN_OFFSET_W-1:0] win_offset;
  logic view_valid;
  bsf_view_t view;
  logic consume_valid;
  logic [5:0] consume_bits;
  logic bsf_mif_rd_req_valid;
  logic mif_bsf_rd_req_ready = 1'b0;
  mem_req_t bsf_mif_rd_req;
  logic mif_bsf_rd_rsp_valid = 1'b0;
  mem_rdata_t mif_bsf_rd_rsp = '0;

  logic bsf_found_valid;
  hv_bsf_pkg::bsf_found_t bsf_found;

  hv_bsf u_bsf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_pic_start        (cmd_pic_start),
      .cmd_pic_cfg          (cmd_pic_cfg),
      .cmd_eng_clear        (1'b0),
      .bsf_cmd_idle         (bsf_cmd_idle),
      .vld_bsf_start_valid  (start_valid),
      .bsf_vld_start_ready  (start_ready),
      .vld_bsf_start        (start),
      .bsf_vld_win          (win),
      .vld_bsf_offset       (win_offset),
      .vld_bsf_search_valid (1'b0),
      .vld_bsf_search       ('0),
      .bsf_vld_found_valid  (bsf_found_valid),
      .bsf_vld_found        (bsf_found),
      .bsf_mif_rd_req_valid (bsf_mif_rd_req_valid),
      .mif_bsf_rd_req_ready (mif_bsf_rd_req_ready),
      .bsf_mif_rd_req       (bsf_mif_rd_req),
      .mif_bsf_rd_rsp_valid (mif_bsf_rd_rsp_valid),
      .mif_bsf_rd_rsp       (mif_bsf_rd_rsp)
  );

  hv_vld_bits u_offset (
      .clk          (clk),
      .rst_n        (rst_n),
      .win          (win),
      .offset       (win_offset),
      .view_valid   (view_valid),
      .view         (view),
      .consume_valid(consume_valid),
      .consume_bits (consume_bits)
  );

  int ready_pct = 80;
  int lat_min = 1;
  int lat_max = 40;
  longint pend_addr[$];
  int pend_len[$];
  longint pend_due[$];
  int beat_in_burst = 0;

  always @(negedge clk) mif_bsf_rd_req_ready <= (tb_rand(100) < ready_pct);

  always @(posedge clk) begin
    if (bsf_mif_rd_req_valid && mif_bsf_rd_req_ready) begin
      pend_addr.push_back(longint'(bsf_mif_rd_req.addr));
      pend_len.push_back(int'(bsf_mif_rd_req.len) + 1);
      pend_due.push_back(cycle + longint'(lat_min + tb_rand(lat_max - lat_min + 1)));
    end
  end

  always @(posedge clk) begin
    mif_bsf_rd_rsp_valid <= 1'b0;
    if (pend_addr.size() != 0 && pend_due[0] <= cycle) begin
      mem_rdata_t rsp;
      longint a;
      a = pend_addr[0] + longint'(16 * beat_in_burst);
      for (int b = 0; b < 16; b++) rsp.data[8*b+:8] = 8'(tb_mem(a + b));
      rsp.error = 1'b0;
      rsp.last  = (beat_in_burst == pend_len[0] - 1);
      mif_bsf_rd_rsp <= rsp;
      mif_bsf_rd_rsp_valid <= 1'b1;
      if (rsp.last) begin
        void'(pend_addr.pop_front());
        void'(pend_len.pop_front());
        void'(pend_due.pop_front());
        beat_in_burst = 0;
      end else begin
        beat_in_burst++;
      end
    end
  end

  // decoder under test
  logic cabac_idle;
  logic slice_abort = 1'b0;
  logic slice_valid = 1'b0;
  logic slice_ready;
  cabac_slice_t slice = '0;
  logic slice_done;
  logic slice_clean;
  logic slice_error;
  logic mb_valid = 1'b0;
  logic mb_ready;
  cabac_nbr_t mb_nbr = '0;
  logic cabac_coef_valid;
  logic coef_cabac_ready = 1'b0;
  coef_blk_t cabac_coef;
  logic cabac_mb_valid;
  logic mb_cabac_ready = 1'b0;
  cabac_mb_t cabac_mb;

  hv_cabac u_cabac (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cmd_eng_clear          (1'b0),
      .cabac_idle             (cabac_idle),
      .slice_abort            (slice_abort),
      .slice_valid            (slice_valid),
      .slice_ready            (slice_ready),
      .slice                  (slice),
      .slice_done             (slice_done),
      .slice_clean            (slice_clean),
      .slice_error            (slice_error),
      .bsf_cabac_view_valid   (view_valid),
      .bsf_cabac_view         (view),
      .cabac_bsf_consume_valid(consume_valid),
      .cabac_bsf_consume_bits (consume_bits),
      .mb_valid               (mb_valid),
      .mb_ready               (mb_ready),
      .mb_nbr                 (mb_nbr),
      .cabac_coef_valid       (cabac_coef_valid),
      .coef_cabac_ready       (coef_cabac_ready),
      .cabac_coef             (cabac_coef),
      .cabac_mb_valid         (cabac_mb_valid),
      .mb_cabac_ready         (mb_cabac_ready),
      .cabac_mb               (cabac_mb)
  );

  int errors = 0;
  int width = 1;
  int height = 1;
  int records = 0;
  int slice_first = 0;
  nbr_syn_t nbr_rows[MAX_MBS];
  bit mbaff_pic = 1'b0;

  // pair record of an MBAFF pair as hv_nbr stores it, the bottom record with the top one merged in
  function automatic nbr_syn_t pair_record(input int pair);
    nbr_syn_t top;
    nbr_syn_t rec;
    top = nbr_rows[2*pair];
    rec = nbr_rows[2*pair+1];
    rec.cabac.pair_top = top.cabac.own;
    rec.cabac.pair_top_syn.kind = top.kind;
    rec.cabac.pair_top_syn.transform_8x8 = top.transform_8x8;
    rec.cabac.pair_top_syn.cbp = top.cbp;
    rec.cabac.pair_top_syn.chroma_mode = top.chroma_mode;
    return rec;
  endfunction
  longint mb_cycles = 0;
  longint mb_count = 0;
  longint type_cycles[3] = '{0, 0, 0};
  longint type_bins[3] = '{0, 0, 0};
  bit fast = 1'b0;
  longint type_mbs[3] = '{0, 0, 0};
  longint mb_bins = 0;
  always @(posedge clk) begin
    if (u_cabac.bin_valid && u_cabac.u_engine.cur.kind inside {BIN_DECISION, BIN_BYPASS, BIN_TERMINATE}) begin
      mb_bins <= mb_bins + 1;
    end
  end

  // slice ends are pulses, held here until the next slice
  logic done_seen = 1'b0;
  logic error_seen = 1'b0;
  logic clean_seen = 1'b0;

  always @(posedge clk) begin
    if (slice_valid && slice_ready) begin
      done_seen  <= 1'b0;
      error_seen <= 1'b0;
    end
    if (slice_done) begin
      done_seen  <= 1'b1;
      clean_seen <= slice_clean;
    end
    if (slice_error) error_seen <= 1'b1;
  end

  always @(negedge clk) begin
    coef_cabac_ready <= (tb_rand(100) < ready_pct);
    mb_cabac_ready   <= (tb_rand(100) < ready_pct);
  end

  always @(posedge clk) begin
    if (cabac_coef_valid && coef_cabac_ready) begin
      if (tb_got_block(records, int'(cabac_coef.blk), cabac_coef.coef) != 0) errors++;
    end
    if (cabac_mb_valid && mb_cabac_ready) begin
      nbr_syn_t row;
      if (tb_check_record(
              records,
              int'(cabac_mb.kind),
              int'(cabac_mb.transform_8x8),
              int'(cabac_mb.i16_mode),
              int'(cabac_mb.prev_flag),
              cabac_mb.rem_mode,
              int'(cabac_mb.chroma_mode),
              int'(cabac_mb.cbp),
              int'(cabac_mb.qp_y),
              int'(cabac_mb.coef_sent),
              int'(cabac_mb.end_of_slice)
          ) != 0) begin
        errors++;
      end
      row = '0;
      row.kind = cabac_mb.kind;
      row.transform_8x8 = cabac_mb.transform_8x8;
      row.cbp = cabac_mb.cbp;
      row.chroma_mode = cabac_mb.chroma_mode;
      row.field = cabac_mb.field;
      row.cabac.own = cabac_mb.nbr;
      if (clip_run) begin
        int kind;
        int t8;
        int cbp;
        int chroma;
        bit [NBR_CABAC_BITS-1:0] own;
        if (tb_clip_inter(records, cabac_mb.inter, cabac_mb.nbr) != 0) errors++;
        tb_clip_nbr(records, own, kind, t8, cbp, chroma);
        row.kind = mb_kind_e'(kind);
        row.transform_8x8 = t8[0];
        row.cbp = 6'(cbp);
        row.chroma_mode = 2'(chroma);
        row.cabac.own = nbr_cabac_t'(own);
      end
      nbr_rows[records] = row;
      records++;
    end
  end

  // bins of clips against the model
  logic clip_run = 1'b0;
  always @(posedge clk) begin
    if (clip_run && u_cabac.bin_valid) begin
      unique case (u_cabac.u_engine.cur.kind)
        BIN_DECISION:
        if (tb_clip_bin(int'(u_cabac.u_engine.cur.ctx_idx), int'(u_cabac.bin)) != 0) errors++;
        BIN_BYPASS: if (tb_clip_bin(-1, int'(u_cabac.bin)) != 0) errors++;
        BIN_TERMINATE: if (tb_clip_bin(276, int'(u_cabac.bin)) != 0) errors++;
        default: begin
        end
      endcase
    end
  end

  // a stall anywhere fails the test
  longint last_event = 0;
  always @(posedge clk) begin
    if (cabac_mb_valid || slice_done || slice_error || slice_valid || cabac_coef_valid)
      last_event <= cycle;
    if (cycle - last_event > 300000) begin
      $display(
          "ERROR %0d: no progress, syntax state %0d, residual phase %0d, engine %0d, bits ready %0d",
          cycle, u_cabac.u_mb.cur.state, u_cabac.u_res.cur.phase, u_cabac.u_engine.cur.kind,
          u_cabac.bits_ready);
      $display("FAIL");
      $fatal(1);
    end
  end

  // macroblocks of one slice with their neighbours
  task automatic run_slice(input int first, input int count, input int qp, input longint addr,
                           input int bit_offset, input longint end_addr, input int mono,
                           input int t8, input int field, input int expect_error,
                           input cabac_slice_t inter_cfg);
    longint t0;
    longint bins0;
    longint t_mb;
    longint limit;
    @(negedge clk);
    limit = 400000 + 10000 * longint'(count);
    start = '{
        mode: BSF_MODE_H264,
        addr: ADDR_W'(addr),
        bit_offset: 3'(bit_offset),
        end_addr: ADDR_W'(end_addr)
    };
    start_valid = 1'b1;
    slice = '{
        slice_type: inter_cfg.slice_type,
        cabac_init_idc: inter_cfg.cabac_init_idc,
        slice_qp: QP_W'(qp),
        transform_8x8_mode: t8[0],
        mono: mono[0],
        field: field[0],
        mbaff: mbaff_pic,
        num_ref_minus1: inter_cfg.num_ref_minus1,
        direct_8x8_inference: inter_cfg.direct_8x8_inference
    };
    slice_valid = 1'b1;
    @(negedge clk);
    start_valid = 1'b0;
    slice_valid = 1'b0;
    t0 = cycle;
    bins0 = mb_bins;
    for (int k = 0; k < count; k++) begin
      int mb;
      int x;
      int y;
      mb = first + k;
      if (!fast) repeat (tb_rand(3)) @(negedge clk);
      if (mbaff_pic) begin
        int pair;
        pair = mb / 2;
        x = pair % width;
        y = pair / width;
        mb_nbr.left_ok = (x > 0) && (2 * pair - 2 >= first);
        mb_nbr.above_ok = (y > 0) && (2 * (pair - width) >= first);
        mb_nbr.prev_ok = (k > 0);
        mb_nbr.bottom = mb[0];
        while (records < 2 * (pair - width + ((x < width - 1) ? 1 : 0)) + 2 && y > 0 && !error_seen
            && !done_seen)
        @(negedge clk);
        mb_nbr.above = (y > 0) ? pair_record(pair - width) : nbr_syn_t'(tb_rand(1 << 30));
      end else begin
        x = mb % width;
        y = mb / width;
        mb_nbr.left_ok = (x > 0) && (k > 0);
        mb_nbr.above_ok = (y > 0) && (mb - width >= first);
        mb_nbr.prev_ok = (k > 0);
        mb_nbr.bottom = 1'b0;
        while (records < mb - width + ((x < width - 1) ? 1 : 0) + 1 && y > 0 && !error_seen && !done_seen)
        @(negedge clk);
        mb_nbr.above = (y > 0) ? nbr_rows[mb-width] : nbr_syn_t'(tb_rand(1 << 30));
      end
      // ready only changes at a clock edge, so a high ready here is taken at the next one
      mb_valid = 1'b1;
      t_mb = cycle;
      while (!mb_ready) begin
        @(negedge clk);
        if (error_seen || done_seen || cycle - t_mb > 200000) break;
      end
      @(negedge clk);
      mb_valid = 1'b0;
      if (error_seen || done_seen) break;
    end
    // damage can hide the end of the slice, which the picture size then gives
    while (!done_seen && !error_seen && cycle - t0 < limit
        && !(expect_error == 2 && records == first + count && mb_ready)) begin
      @(negedge clk);
    end
    if (expect_error == 2 && !done_seen && !error_seen && records == first + count) begin
      slice_abort = 1'b1;
      @(negedge clk);
      slice_abort = 1'b0;
      error_seen  = 1'b1;
    end
    if (!done_seen && !error_seen) begin
      $display("ERROR: slice at %0d timed out", first);
      errors++;
    end else if (expect_error == 1 && !error_seen) begin
      $display("ERROR: damaged slice at %0d ended without an error", first);
      errors++;
    end else if (expect_error == 0 && (error_seen || !clean_seen)) begin
      if (error_seen) $display("ERROR: slice at %0d failed", first);
      else $display("ERROR: slice at %0d ends with data after the stop bit", first);
      errors++;
    end
    if (expect_error == 0) begin
      mb_cycles += cycle - t0;
      mb_count += count;
      type_cycles[inter_cfg.slice_type] += cycle - t0;
      type_bins[inter_cfg.slice_type] += mb_bins - bins0;
      type_mbs[inter_cfg.slice_type] += count;
      while (records < first + count && cycle - t0 < limit) @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic run_picture(input int damage);
    cabac_slice_t intra_cfg;
    int mono;
    int t8;
    int field;
    int slice_count;
    int expect_error;
    tb_new_picture(damage, width, height, mono, t8, field, slice_count, expect_error);
    intra_cfg = '0;
    intra_cfg.slice_type = SLICE_I;
    records = 0;
    for (int k = 0; k < slice_count && errors == 0; k++) begin
      int first;
      int count;
      int qp;
      longint addr;
      longint end_addr;
      tb_slice(k, first, count, qp, addr, end_addr);
      run_slice(first, count, qp, addr, 0, end_addr, mono, t8, field, expect_error, intra_cfg);
    end
  endtask

  // every CABAC picture of a clip or of a written case against the reference model
  task automatic run_clip(input int pictures, input string source);
    int p_pictures;
    int b_pictures;
    clip_run = 1'b1;
    if (pictures == 0) begin
      $display("ERROR: no CABAC picture in %s", source);
      errors++;
    end
    for (int p = 0; p < pictures && errors == 0; p++) begin
      int mono;
      int t8;
      int field;
      int slice_count;
      int direct_8x8;
      int mbaff;
      tb_clip_picture(width, height, mono, t8, field, slice_count, direct_8x8, mbaff);
      mbaff_pic = mbaff[0];
      records   = 0;
      for (int k = 0; k < slice_count && errors == 0; k++) begin
        int first;
        int count;
        int qp;
        longint addr;
        int bit_offset;
        longint end_addr;
        int slice_type;
        int idc;
        int ref_l0;
        int ref_l1;
        cabac_slice_t inter_cfg;
        tb_clip_slice(k, first, count, qp, addr, bit_offset, end_addr, slice_type, idc, ref_l0,
                      ref_l1);
        inter_cfg = '0;
        inter_cfg.slice_type = slice_type_e'(slice_type);
        inter_cfg.cabac_init_idc = 2'(idc);
        inter_cfg.num_ref_minus1 = {5'(ref_l1), 5'(ref_l0)};
        inter_cfg.direct_8x8_inference = direct_8x8[0];
        while (records < first) @(negedge clk);
        run_slice(first, count, qp, addr, bit_offset, end_addr, mono, t8, field, 0, inter_cfg);
      end
    end
    tb_clip_counts(p_pictures, b_pictures);
    $display("clip pictures: %0d with P slices, %0d with B slices", p_pictures, b_pictures);
    for (int t = 0; t < 3; t++) begin
      if (type_mbs[t] != 0) begin
        $display("%s slices: %0d macroblocks, %0d cycles and %0d bins per macroblock",
                 t == 0 ? "P" : t == 1 ? "B" : "I", type_mbs[t], type_cycles[t] / type_mbs[t],
                 type_bins[t] / type_mbs[t]);
      end
    end
  endtask

  initial begin
    string clip_path;
    string case_name;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_seed(seed);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    cmd_pic_cfg.standard = STD_H264;
    cmd_pic_start = 1'b1;
    @(negedge clk);
    cmd_pic_start = 1'b0;

    // memory and consumers without stalls, for cycle counts
    if ($test$plusargs("fast")) begin
      fast = 1'b1;
      ready_pct = 100;
      lat_max = 4;
    end

    if ($value$plusargs("case=%s", case_name)) begin
      run_clip(tb_open_case(case_name, seed), case_name);
    end else if ($value$plusargs("clip=%s", clip_path)) begin
      run_clip(tb_open_clip(clip_path, $test$plusargs("mbaff") ? 1 : 0), clip_path);
    end
    if (clip_run) begin
      if (tb_summary() == 0) errors++;
      if (errors != 0) begin
        $display("FAIL: %0d errors", errors);
        $fatal(1);
      end
      $display("PASS");
      $finish;
    end

    for (int p = 0; p < 40 && errors == 0; p++) run_picture(0);

    // out-of-range mb_qp_delta, random damage and slices cut short, each ending the slice
    for (int p = 0; p < 30 && errors == 0; p++) run_picture(1 + p % 3);

    ready_pct = 100;
    lat_max   = 4;
    mb_cycles = 0;
    mb_count  = 0;
    mb_bins   = 0;
    for (int p = 0; p < 10 && errors == 0; p++) run_picture(0);
    $display("intra macroblocks: %0d cycles and %0d bins per macroblock with fast memory",
             mb_cycles / mb_count, mb_bins / mb_count);

    if (tb_summary() == 0) errors++;
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDLOOP */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
