// stimulus is driven from initial blocks and DPI results are read whole
/* verilator lint_off PROCASSINIT */
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
module tb_bsf;
  import hv_pkg::*;
  import hv_bsf_pkg::*;

  import "DPI-C" function void tb_seed(input int seed);
  import "DPI-C" function int tb_rand(input int n);
  import "DPI-C" function void tb_new_case(
    input int kind,
    output int mode,
    output longint addr,
    output int bit_offset,
    output longint end_addr
  );
  import "DPI-C" function int tb_mem(input longint addr);
  import "DPI-C" function int tb_total_bits();
  import "DPI-C" function int tb_limit_bits();
  import "DPI-C" function int tb_stop_bit();
  import "DPI-C" function longint tb_exp_window(input int pos);
  import "DPI-C" function int tb_exp_word(input int pos);
  import "DPI-C" function int tb_low_coverage_ok();
  import "DPI-C" function void tb_exp_golomb(
    input  int pos,
    output int valid,
    output int len,
    output int ue,
    output int se
  );
  import "DPI-C" function int tb_coverage_ok();
  import "DPI-C" function void tb_search(
    input  int pos,
    input  int kind,
    input  int zeros,
    input  int keep,
    output int found,
    output int code,
    output int new_pos
  );
  import "DPI-C" function int tb_search_coverage_ok();

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic cmd_pic_start = 1'b0;
  pic_cfg_t cmd_pic_cfg = '0;
  logic cmd_eng_clear = 1'b0;
  logic bsf_cmd_idle;
  logic vld_bsf_start_valid = 1'b0;
  logic bsf_vld_start_ready;
  bsf_start_t vld_bsf_start = '0;
  bsf_win_t bsf_vld_win;
  logic [WIN_OFFSET_W-1:0] vld_bsf_offset;
  logic bsf_vld_view_valid;
  bsf_view_t bsf_vld_view;
  logic vld_bsf_consume_valid = 1'b0;
  logic [5:0] vld_bsf_consume_bits = '0;
  logic vld_bsf_search_valid = 1'b0;
  bsf_search_t vld_bsf_search = '0;
  logic bsf_vld_found_valid;
  bsf_found_t bsf_vld_found;
  logic bsf_mif_rd_req_valid;
  logic mif_bsf_rd_req_ready = 1'b0;
  mem_req_t bsf_mif_rd_req;
  logic mif_bsf_rd_rsp_valid = 1'b0;
  mem_rdata_t mif_bsf_rd_rsp = '0;

  hv_bsf u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_pic_start        (cmd_pic_start),
      .cmd_pic_cfg          (cmd_pic_cfg),
      .cmd_eng_clear        (cmd_eng_clear),
      .bsf_cmd_idle         (bsf_cmd_idle),
      .vld_bsf_start_valid  (vld_bsf_start_valid),
      .bsf_vld_start_ready  (bsf_vld_start_ready),
      .vld_bsf_start        (vld_bsf_start),
      .bsf_vld_win          (bsf_vld_win),
      .vld_bsf_offset       (vld_bsf_offset),
      .vld_bsf_search_valid (vld_bsf_search_valid),
      .vld_bsf_search       (vld_bsf_search),
      .bsf_vld_found_valid  (bsf_vld_found_valid),
      .bsf_vld_found        (bsf_vld_found),
      .bsf_mif_rd_req_valid (bsf_mif_rd_req_valid),
      .mif_bsf_rd_req_ready (mif_bsf_rd_req_ready),
      .bsf_mif_rd_req       (bsf_mif_rd_req),
      .mif_bsf_rd_rsp_valid (mif_bsf_rd_rsp_valid),
      .mif_bsf_rd_rsp       (mif_bsf_rd_rsp)
  );

  // the consumer's offset, as in the parse stage
  hv_vld_bits u_bits (
      .clk          (clk),
      .rst_n        (rst_n),
      .win          (bsf_vld_win),
      .offset       (vld_bsf_offset),
      .view_valid   (bsf_vld_view_valid),
      .view         (bsf_vld_view),
      .consume_valid(vld_bsf_consume_valid),
      .consume_bits (vld_bsf_consume_bits)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  // memory model: in-order bursts after a random latency
  int lat_min = 1;
  int lat_max = 40;
  int ready_pct = 70;
  int gap_pct = 10;
  longint pend_addr[$];
  int pend_len[$];
  longint pend_due[$];
  int beat_in_burst = 0;
  logic req_seen = 1'b0;
  mem_req_t req_held;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // a broken design stops at once rather than at every stall guard
  always @(negedge clk) begin
    if (errors > 20) begin
      $display("FAIL: stopped after %0d errors", errors);
      $fatal(1);
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      // request rules
      if (bsf_mif_rd_req_valid) begin
        if (req_seen && (bsf_mif_rd_req != req_held)) begin
          $display("ERROR %0d: request changed while pending", cycle);
          errors++;
        end
        if (bsf_mif_rd_req.addr[3:0] != 0 || bsf_mif_rd_req.len > 15
            || ({28'h0, bsf_mif_rd_req.addr[11:0]} + (32'(bsf_mif_rd_req.len) + 1) * 16) > 4096) begin
          $display("ERROR %0d: bad request addr %h len %0d", cycle, bsf_mif_rd_req.addr,
                   bsf_mif_rd_req.len);
          errors++;
        end
      end
      mif_bsf_rd_req_ready <= (tb_rand(100) < ready_pct);
    end
  end

  always @(posedge clk) begin
    if (bsf_mif_rd_req_valid && mif_bsf_rd_req_ready) begin
      pend_addr.push_back(longint'(bsf_mif_rd_req.addr));
      pend_len.push_back(int'(bsf_mif_rd_req.len) + 1);
      pend_due.push_back(cycle + longint'(lat_min + tb_rand(lat_max - lat_min + 1)));
      req_seen <= 1'b0;
    end else begin
      req_seen <= bsf_mif_rd_req_valid;
      req_held <= bsf_mif_rd_req;
    end
  end

  always @(posedge clk) begin
    mif_bsf_rd_rsp_valid <= 1'b0;
    if (pend_addr.size() != 0 && pend_due[0] <= cycle && tb_rand(100) >= gap_pct) begin
      mem_rdata_t rsp;
      longint a;
      a = pend_addr[0] + longint'(16 * beat_in_burst);
      for (int b = 0; b < 16; b++) begin
        rsp.data[8*b+:8] = 8'(tb_mem(a + b));
      end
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

  // window coverage: views at every offset, overruns, word drops
  int offset_seen[64];
  int overrun_views = 0;
  int marker_overruns = 0;
  int drops = 0;
  int refills = 0;

  always @(posedge clk) begin
    if (rst_n && !bsf_vld_win.restart && vld_bsf_offset[WIN_OFFSET_W-1]) drops++;
    if (rst_n && u_dut.u_window.take) refills++;
  end

  // the window holds whole words of the stream from the byte of the view's offset back
  task automatic check_window(input int pos);
    int base;
    base = pos - int'(vld_bsf_offset);
    for (int word = 0; word < WIN_WORDS; word++) begin
      logic [31:0] held;
      held = bsf_vld_win.bits[WIN_W-1-32*word-:32];
      if (word < int'(bsf_vld_win.words) ? (held != 32'(tb_exp_word(base + 32 * word)))
                                         : (held != '0)) begin
        $display("ERROR %0d: pos %0d offset %0d word %0d of %0d is %h expected %h", cycle, pos,
                 vld_bsf_offset, word, bsf_vld_win.words, held, tb_exp_word(base + 32 * word));
        errors++;
      end
    end
    offset_seen[vld_bsf_offset]++;
    if (bsf_vld_view.overrun) overrun_views++;
  endtask

  // view checks against the expected stream, whose JPEG data ends at the first marker
  task automatic check_view(input int pos, input int total, input int stop, input int bit0);
    longint exp_window;
    int valid;
    int len;
    int ue;
    int se;
    int left;
    int limit;
    logic low_ok;
    checks++;
    limit = tb_limit_bits();
    check_window(pos);
    exp_window = tb_exp_window(pos);
    // the top 32 bits are known, the rest is a known prefix followed by zeros
    low_ok = 1'b0;
    for (int known = 0; known <= 32; known++) begin
      logic [31:0] mask;
      mask = (known == 0) ? 32'h0 : ~(32'hffffffff >> known);
      if (bsf_vld_view.window[31:0] == (exp_window[31:0] & mask)) low_ok = 1'b1;
    end
    if (bsf_vld_view.window[63:32] != exp_window[63:32] || !low_ok) begin
      $display("ERROR %0d: pos %0d window %h expected %h", cycle, pos, bsf_vld_view.window,
               exp_window);
      errors++;
    end
    // a zero count is exact while its one lies in the 32 known bits, beyond them unknown bits
    // read as zero and can only lengthen it
    for (int offset = 0; offset < VIEW_ZERO_OFFSETS; offset++) begin
      int zeros;
      zeros = 0;
      while (zeros < 16 && !exp_window[63-offset-zeros]) zeros++;
      if ((offset + zeros < 32) ? (int'(bsf_vld_view.zeros[offset]) != zeros)
                                : (int'(bsf_vld_view.zeros[offset]) < zeros
                                   || int'(bsf_vld_view.zeros[offset]) > 16)) begin
        $display("ERROR %0d: pos %0d zeros at %0d are %0d expected %0d", cycle, pos, offset,
                 bsf_vld_view.zeros[offset], zeros);
        errors++;
      end
    end
    if (int'(bsf_vld_view.bit_pos) != (bit0 + pos) % 8) begin
      $display("ERROR %0d: pos %0d bit_pos %0d", cycle, pos, bsf_vld_view.bit_pos);
      errors++;
    end
    tb_exp_golomb(pos, valid, len, ue, se);
    if (bsf_vld_view.ue_valid != valid[0] || (valid != 0 && (int'(bsf_vld_view.ue_len) != len
        || int'(bsf_vld_view.ue_value) != ue || int'(bsf_vld_view.se_value) != se))) begin
      $display("ERROR %0d: pos %0d exp-golomb %0d %0d %0d %0d expected %0d %0d %0d %0d", cycle,
               pos, bsf_vld_view.ue_valid, bsf_vld_view.ue_len, bsf_vld_view.ue_value,
               bsf_vld_view.se_value, valid, len, ue, se);
      errors++;
    end
    left = limit - pos;
    if (left < 0) left = 0;
    if (left > 65535) left = 65535;
    if (bsf_vld_view.bits_left_exact ? (int'(bsf_vld_view.bits_left) != left)
                                     : (int'(bsf_vld_view.bits_left) < left)) begin
      $display("ERROR %0d: pos %0d bits_left %0d exact %0d expected %0d", cycle, pos,
               bsf_vld_view.bits_left, bsf_vld_view.bits_left_exact, left);
      errors++;
    end
    if (bsf_vld_view.trailing != (stop >= 0 && pos == stop && pos <= limit)) begin
      $display("ERROR %0d: pos %0d trailing %0d stop %0d", cycle, pos, bsf_vld_view.trailing, stop);
      errors++;
    end
    if (bsf_vld_view.overrun != (pos > limit)) begin
      $display("ERROR %0d: pos %0d overrun %0d total %0d limit %0d", cycle, pos,
               bsf_vld_view.overrun, total, limit);
      errors++;
    end
    if (pos > limit && limit < total) marker_overruns++;
  endtask

  task automatic start_case(input int kind, output int total, output int stop, output int bit0);
    int mode;
    longint addr;
    longint end_addr;
    tb_new_case(kind, mode, addr, bit0, end_addr);
    total = tb_total_bits();
    stop  = tb_stop_bit();
    @(negedge clk);
    vld_bsf_start_valid = 1'b1;
    vld_bsf_start.mode = bsf_mode_e'(mode);
    vld_bsf_start.addr = ADDR_W'(addr);
    vld_bsf_start.bit_offset = 3'(bit0);
    vld_bsf_start.end_addr = ADDR_W'(end_addr);
    @(negedge clk);
    vld_bsf_start_valid = 1'b0;
  endtask

  // consume with random sizes until past the end, or stop early
  task automatic run_case(input int kind, input int max_bits);
    int pos;
    int total;
    int stop;
    int bit0;
    int n;
    int guard;
    start_case(kind, total, stop, bit0);
    pos   = 0;
    guard = 0;
    while (pos < total + 96 && pos < max_bits) begin
      @(negedge clk);
      vld_bsf_consume_valid = 1'b0;
      guard++;
      if (guard > 200000) begin
        $display("ERROR %0d: view stalled at pos %0d", cycle, pos);
        errors++;
        break;
      end
      if (!bsf_vld_view_valid) continue;
      check_view(pos, total, stop, bit0);
      if (tb_rand(100) < 20) continue;
      case (tb_rand(
          4
      ))
        0: n = 1 + tb_rand(32);
        1: n = 1 + tb_rand(8);
        2: n = bsf_vld_view.ue_valid ? int'(bsf_vld_view.ue_len) : 32;
        default: n = 32;
      endcase
      vld_bsf_consume_valid = 1'b1;
      vld_bsf_consume_bits  = 6'(n);
      pos += n;
    end
    @(negedge clk);
    vld_bsf_consume_valid = 1'b0;
  endtask

  // searches from random positions, checked against the model's marker positions
  int searches = 0;
  int searches_found = 0;
  longint skip_cycles = 0;
  longint skip_bytes = 0;

  task automatic search(input int kind, input int zeros, input int keep, input int pos,
                        output int found, output int new_pos, output int cycles);
    int exp_found;
    int exp_code;
    int guard;
    tb_search(pos, kind, zeros, keep, exp_found, exp_code, new_pos);
    vld_bsf_search_valid = 1'b1;
    vld_bsf_search.kind  = bsf_find_e'(kind);
    vld_bsf_search.zeros = 5'(zeros);
    vld_bsf_search.keep  = keep[0];
    @(negedge clk);
    vld_bsf_search_valid = 1'b0;
    cycles = 1;
    guard = 0;
    while (!bsf_vld_found_valid) begin
      if (bsf_vld_view_valid) begin
        $display("ERROR %0d: view valid during a search", cycle);
        errors++;
      end
      @(negedge clk);
      cycles++;
      if (++guard > 100000) begin
        $display("ERROR %0d: search kind %0d from %0d never ended", cycle, kind, pos);
        errors++;
        break;
      end
    end
    checks++;
    searches++;
    found = int'(bsf_vld_found.found);
    if (found != exp_found || (found != 0 && int'(bsf_vld_found.code) != exp_code)) begin
      $display(
          "ERROR %0d: search kind %0d zeros %0d keep %0d from %0d found %0d code %h expected %0d %h at %0d",
          cycle, kind, zeros, keep, pos, found, bsf_vld_found.code, exp_found, exp_code, new_pos);
      errors++;
    end
    if (found != 0) searches_found++;
  endtask

  task automatic run_search_case(input int kind, input int restart);
    int pos;
    int total;
    int stop;
    int bit0;
    int guard;
    int done;
    int n;
    start_case(kind, total, stop, bit0);
    pos   = 0;
    guard = 0;
    done  = 0;
    while (done < 3) begin
      @(negedge clk);
      vld_bsf_consume_valid = 1'b0;
      if (++guard > 200000) begin
        $display("ERROR %0d: view stalled at pos %0d", cycle, pos);
        errors++;
        break;
      end
      if (!bsf_vld_view_valid) continue;
      check_view(pos, total, stop, bit0);
      if (pos >= total) begin
        done++;
        continue;
      end
      // a JPEG consumer takes no bits once the view is past a marker, and searches
      if (tb_rand(100) < 35 || (kind == 8 && bsf_vld_view.overrun)) begin
        int skind;
        int zeros;
        int keep;
        int found;
        int cycles;
        case (kind)
          6: skind = tb_rand(2);
          7: skind = (tb_rand(5) == 0) ? int'(BSF_FIND_START) : int'(BSF_FIND_RESYNC);
          8: skind = int'(BSF_FIND_JPEG);
          default: skind = int'(BSF_FIND_START);
        endcase
        zeros = 16 + tb_rand(7);
        keep  = tb_rand(2);
        if (restart != 0 && tb_rand(4) == 0) begin
          // a new start drops the search in flight
          vld_bsf_search_valid = 1'b1;
          vld_bsf_search.kind  = bsf_find_e'(skind);
          vld_bsf_search.zeros = 5'(zeros);
          vld_bsf_search.keep  = keep[0];
          @(negedge clk);
          vld_bsf_search_valid = 1'b0;
          repeat (tb_rand(30)) @(negedge clk);
          start_case(kind, total, stop, bit0);
          pos = 0;
          continue;
        end
        n = pos;
        search(skind, zeros, keep, pos, found, pos, cycles);
        if (kind == 9 && pos - n > 8000) begin
          skip_cycles += longint'(cycles);
          skip_bytes += longint'((pos - n) / 8);
        end
        if (found != 0 && keep != 0 && pos < total) begin
          // step into the marker so the next search moves on
          @(negedge clk);
          while (!bsf_vld_view_valid) @(negedge clk);
          check_view(pos, total, stop, bit0);
          vld_bsf_consume_valid = 1'b1;
          vld_bsf_consume_bits  = 6'(1 + tb_rand(24));
          pos += int'(vld_bsf_consume_bits);
        end
        continue;
      end
      if (tb_rand(100) < 30) continue;
      n = (tb_rand(4) == 0) ? 1 + tb_rand(32) : 1 + tb_rand(8);
      vld_bsf_consume_valid = 1'b1;
      vld_bsf_consume_bits = 6'(n);
      pos += n;
    end
    @(negedge clk);
    vld_bsf_consume_valid = 1'b0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_seed(seed);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // emulation prevention, stuffing, raw and Exp-Golomb streams
    for (int i = 0; i < 60; i++) run_case(0, 1 << 30);
    for (int i = 0; i < 30; i++) run_case(1, 1 << 30);
    for (int i = 0; i < 10; i++) run_case(2, 1 << 30);
    for (int i = 0; i < 20; i++) run_case(3, 1 << 30);

    // slow memory, restart while reads are outstanding
    lat_min   = 250;
    lat_max   = 300;
    ready_pct = 90;
    gap_pct   = 0;
    for (int i = 0; i < 10; i++) begin
      run_case(4, 64 + tb_rand(400));
      if (tb_rand(2) == 0) begin
        int total;
        int stop;
        int bit0;
        start_case(4, total, stop, bit0);
      end
      run_case(5, 1 << 30);
    end

    // picture start drops a stream in flight
    run_case(4, 200);
    @(negedge clk);
    cmd_pic_start = 1'b1;
    @(negedge clk);
    cmd_pic_start = 1'b0;
    run_case(5, 1 << 30);

    lat_min   = 1;
    lat_max   = 300;
    ready_pct = 50;
    gap_pct   = 30;
    for (int i = 0; i < 20; i++) run_case(0, 1 << 30);

    // data at addresses 0 and 1, the lead-in before address 0 is taken as non-zero,
    // and JPEG data there that starts with a 0x00 byte
    for (int i = 0; i < 40; i++) run_case(10, 1 << 30);
    for (int i = 0; i < 20; i++) run_case(11, 1 << 30);

    // marker search under random latency, back-pressure and restarts
    for (int i = 0; i < 60; i++) run_search_case(6 + tb_rand(3), i % 3);

    // marker search with a fast memory, and the skip rate over damaged data
    lat_min   = 1;
    lat_max   = 4;
    ready_pct = 100;
    gap_pct   = 0;
    for (int i = 0; i < 90; i++) run_search_case(6 + i % 3, 0);
    for (int i = 0; i < 8; i++) run_search_case(9, 0);
    if (skip_bytes < 8000 || skip_cycles * 4 > skip_bytes * 3) begin
      $display("ERROR: damaged data skipped at %0d cycles for %0d bytes", skip_cycles, skip_bytes);
      errors++;
    end
    $display("skip rate %0d cycles for %0d bytes", skip_cycles, skip_bytes);
    $display("%0d searches, %0d found", searches, searches_found);

    // drain and check idle
    repeat (2000) @(negedge clk);
    if (!bsf_cmd_idle) begin
      $display("ERROR: not idle after the reads completed");
      errors++;
    end
    if (tb_coverage_ok() == 0) errors++;
    if (tb_search_coverage_ok() == 0) errors++;
    if (tb_low_coverage_ok() == 0) errors++;
    for (int offset = 0; offset < 64; offset++) begin
      if (offset_seen[offset] == 0) begin
        $display("coverage: no view at offset %0d", offset);
        errors++;
      end
    end
    if (overrun_views == 0 || marker_overruns == 0 || drops == 0 || refills == 0) begin
      $display("coverage: %0d overrun views, %0d past a marker, %0d word drops, %0d refills",
               overrun_views, marker_overruns, drops, refills);
      errors++;
    end
    $display("%0d word drops, %0d refills, %0d overrun views, %0d past a marker", drops, refills,
             overrun_views, marker_overruns);
    if (errors == 0 && checks > 1000) begin
      $display("%0d checks", checks);
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
