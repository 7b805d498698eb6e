// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_mcf_chk
  import hv_pkg::*;
  import hv_mcf_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          flush,
    input logic                                          clear,
    input logic                                          invalidate,
    input logic                                          idle,
    input logic                                          fetch_valid,
    input logic                                          fetch_ready,
    input fetch_cmd_t                                    fetch,
    input logic                                          interlaced,
    input logic                                          setup_take,
    input logic                                          setup_field,
    input logic                                          setup_bottom_field,
    input map_e                                          setup_map,
    input logic                                          setup_bottom,
    input logic                                          row_valid,
    input logic                                          row_ready,
    input ref_row_t                                      row,
    input logic                                          req_valid,
    input logic                                          req_ready,
    input mem_req_t                                      req,
    input logic                                          rsp_valid,
    input logic                                          req_load,
    input logic       [ FILL_PTR_W-1:0]                  fill_wr_ptr,
    input logic       [ FILL_PTR_W-1:0]                  fill_ret_ptr,
    input logic                                          probe_valid,
    input logic       [ STEP_LINES-1:0]                  probe_victim_found,
    input logic                                          probe_fire,
    input logic       [ STEP_LINES-1:0]                  probe_used,
    input logic       [ STEP_LINES-1:0]                  probe_hit,
    input logic       [ STEP_LINES-1:0][      SET_W-1:0] probe_set,
    input logic       [  CMD_SEQ_W-2:0]                  probe_slot,
    input logic       [ STEP_LINES-1:0][      WAY_W-1:0] probe_way,
    input logic       [ STEP_LINES-1:0][   NUM_WAYS-1:0] probe_way_valid,
    input logic                                          issue_valid,
    input logic                                          issue_last,
    input logic       [  CMD_SEQ_W-2:0]                  issue_slot,
    input logic       [   NUM_RAMS-1:0]                  ram_rd_en,
    input logic       [   NUM_RAMS-1:0][BANK_ADDR_W-1:0] ram_rd_addr,
    input logic       [  NUM_BANKS-1:0]                  bank_used,
    input logic                                          issue_upper,
    input logic                                          issue_lower,
    input logic                                          issue_push,
    input logic       [  NUM_BANKS-1:0][BANK_ADDR_W-1:0] upper_addr,
    input logic       [  NUM_BANKS-1:0][BANK_ADDR_W-1:0] lower_addr,
    input logic                                          ram_wr_en,
    input logic       [     BANK_W-1:0]                  ram_wr_bank,
    input logic       [BANK_ADDR_W-1:0]                  ram_wr_addr
);

  localparam int unsigned LINES = NUM_SETS * NUM_WAYS;
  localparam int unsigned LINE_W = SET_W + WAY_W;

  // handshakes hold until taken, except across a picture start
  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      fetch_valid && !fetch_ready |=> fetch_valid && $stable(
      fetch
  ));
  a_row_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      row_valid && !row_ready |=> row_valid && $stable(
      row
  ));
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  // a field command counts field rows of its own parity, and the map follows the storage
  logic taken;
  logic taken_field;
  logic taken_interlaced;
  logic taken_bottom;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= 1'b0;
    end else begin
      taken <= setup_take;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_take) begin
      taken_field <= setup_field;
      taken_interlaced <= interlaced;
      taken_bottom <= setup_field && setup_bottom_field;
    end
  end

  a_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken |-> (setup_map == MAP_FIELD || setup_map == MAP_WEAVE) == taken_field &&
      (setup_map == MAP_FIELD || setup_map == MAP_SPLIT) == taken_interlaced &&
      setup_bottom == taken_bottom);

  // bursts of whole beats inside one 4 KB page
  a_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req.addr[3:0] == '0 && req.len < LEN_W'(MAX_BURST_BEATS) &&
      (9'(req.addr[11:4]) + 9'(req.len)) < 9'd256);

  // at most 32 runs between creation and return, none returned unrequested
  logic [FILL_PTR_W-1:0] accepted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= '0;
    end else if (clear) begin
      accepted <= '0;
    end else if (req_valid && req_ready) begin
      accepted <= accepted + 1'b1;
    end
  end

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      FILL_PTR_W'(fill_wr_ptr - fill_ret_ptr) <= FILL_PTR_W'(FILL_DEPTH));
  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      rsp_valid |-> accepted != fill_ret_ptr);
  a_accepted_bound :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      FILL_PTR_W'(accepted - fill_ret_ptr) <= FILL_PTR_W'(FILL_DEPTH));

  // lines each queued command reads, from its lookup until its last row is read
  logic [CMD_DEPTH-1:0][LINES-1:0] pending;
  logic [LINES-1:0] pending_any;
  logic [STEP_LINES-1:0][LINE_W-1:0] probe_line;
  logic [STEP_LINES-1:0] probe_replace;

  for (genvar l = 0; l < STEP_LINES; l++) begin : g_line
    assign probe_line[l] = {probe_set[l], probe_way[l]};
    assign probe_replace[l] = probe_fire && probe_used[l] && !probe_hit[l] &&
        probe_way_valid[l][probe_way[l]];

    a_victim_unpinned :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        probe_replace[l] |-> !pending_any[probe_line[l]]);
  end

  // both lines of a step are in different sets, so they never take the same line
  a_lines_apart :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      probe_valid && probe_used[0] && probe_used[1] |-> probe_set[0] != probe_set[1]);

  always_comb begin
    pending_any = '0;
    for (int c = 0; c < CMD_DEPTH; c++) pending_any |= pending[c];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (flush) begin
      pending <= '0;
    end else begin
      for (int l = 0; l < STEP_LINES; l++) begin
        if (probe_fire && probe_used[l]) pending[probe_slot][probe_line[l]] <= 1'b1;
      end
      if (issue_valid && issue_last) pending[issue_slot] <= '0;
    end
  end

  // beats of bursts requested before the last invalidation, counted apart from the unit
  localparam int unsigned BEATS_W = 10;

  logic [BEATS_W-1:0] beats_out;
  logic [BEATS_W-1:0] beats_out_next;
  logic [BEATS_W-1:0] stale_beats;
  logic               stale_req;
  logic               beat_stale;
  logic               write_stale;
  logic               write_valid;

  assign beats_out_next = beats_out + ((req_valid && req_ready) ? BEATS_W'(req.len) + 1'b1 : '0) -
      BEATS_W'(rsp_valid);
  assign beat_stale = rsp_valid && (stale_beats != '0 || flush);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_out   <= '0;
      stale_beats <= '0;
      stale_req   <= 1'b0;
      write_stale <= 1'b0;
      write_valid <= 1'b0;
    end else if (clear) begin
      beats_out   <= '0;
      stale_beats <= '0;
      stale_req   <= 1'b0;
      write_stale <= 1'b0;
      write_valid <= 1'b0;
    end else begin
      beats_out   <= beats_out_next;
      write_valid <= rsp_valid;
      write_stale <= beat_stale;
      if (flush) begin
        stale_beats <= beats_out_next;
        stale_req   <= (req_valid && !req_ready) || req_load;
      end else begin
        stale_beats <= stale_beats - BEATS_W'(rsp_valid && stale_beats != '0) +
            ((req_valid && req_ready && stale_req) ? BEATS_W'(req.len) + 1'b1 : '0);
        if (req_valid && req_ready) stale_req <= 1'b0;
      end
    end
  end

  a_stale_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      write_valid && write_stale |-> !ram_wr_en);
  a_write_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n || clear) ram_wr_en |-> write_valid);

  // the lines are emptied only while nothing is in flight, or together with a flush
  a_invalidate_idle :
  assert property (@(posedge clk) disable iff (!rst_n) invalidate && !flush |-> idle);

  // rows written by fills requested since the last invalidation
  logic [NUM_BANKS-1:0][BANK_DEPTH-1:0] filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= '0;
    end else if (invalidate) begin
      filled <= '0;
    end else if (ram_wr_en && !write_stale) begin
      filled[ram_wr_bank][ram_wr_addr] <= 1'b1;
    end
  end

  for (genvar r = 0; r < NUM_RAMS; r++) begin : g_ram
    localparam int unsigned BANK = r % NUM_BANKS;
    logic [LINE_W-1:0] read_line;

    assign read_line = {
      ram_rd_addr[r][BANK_ADDR_W-1-:SET_ROW_W], BANK_W'(BANK), ram_rd_addr[r][2+:WAY_W]
    };

    a_read_pinned :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        ram_rd_en[r] |-> pending[issue_slot][read_line]);
    a_read_filled :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        ram_rd_en[r] |-> filled[BANK][ram_rd_addr[r]]);
    a_read_half :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        ram_rd_en[r] |-> ram_rd_addr[r][0] == 1'(r / NUM_BANKS));
  end

  // two rows read in one cycle never need two words of one RAM
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_pair_one_word :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        bank_used[b] && issue_upper && issue_lower && upper_addr[b][0] == lower_addr[b][0] |->
        upper_addr[b] == lower_addr[b]);
  end

  // how often the rare cases occurred, printed at the end of a run
  int unsigned set_full_waits;
  int unsigned valid_victims;
  int unsigned stale_writes;
  int unsigned split_reads;
  int unsigned paired_reads;
  int unsigned double_misses;
  int unsigned double_same_way;
  int unsigned double_replaces;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_full_waits <= 0;
      valid_victims  <= 0;
      stale_writes   <= 0;
      split_reads    <= 0;
      paired_reads   <= 0;
      double_misses  <= 0;
      double_same_way <= 0;
      double_replaces <= 0;
    end else begin
      if (probe_fire && (&(probe_used & ~probe_hit))) begin
        double_misses <= double_misses + 1;
        if (probe_way[0] == probe_way[1]) double_same_way <= double_same_way + 1;
      end
      if (&probe_replace) double_replaces <= double_replaces + 1;
      if (issue_valid && !issue_push) split_reads <= split_reads + 1;
      if (issue_valid && issue_upper && issue_lower) paired_reads <= paired_reads + 1;
      if (probe_valid && (|(probe_used & ~probe_hit & ~probe_victim_found)))
        set_full_waits <= set_full_waits + 1;
      valid_victims <= valid_victims + $countones(probe_replace);
      if (write_valid && write_stale) stale_writes <= stale_writes + 1;
    end
  end

  final
    $display(
        "hv_mcf_chk: %0d cycles with a set fully pinned, %0d lines replaced, %0d stale beats dropped",
        set_full_waits,
        valid_victims,
        stale_writes
    );
  final
    $display(
        "hv_mcf_chk: %0d transfers with both rows read together, %0d read over two cycles",
        paired_reads,
        split_reads
    );
  final
    $display(
        "hv_mcf_chk: %0d steps with two misses, %0d of them into the same way, %0d replacing two lines",
        double_misses,
        double_same_way,
        double_replaces
    );

endmodule

bind hv_mcf hv_mcf_chk u_hv_mcf_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .flush             (flush),
    .clear             (cmd_eng_clear),
    .invalidate        (invalidate),
    .idle              (mcf_cmd_idle),
    .fetch_valid       (mvp_mcf_fetch_valid),
    .fetch_ready       (mcf_mvp_fetch_ready),
    .fetch             (mvp_mcf_fetch),
    .interlaced        (cmd_pic_cfg.interlaced),
    .setup_take        (fifo_out_valid && fifo_out_ready),
    .setup_field       (fifo_out.field),
    .setup_bottom_field(fifo_out.bottom_field),
    .setup_map         (u_setup.s1.map),
    .setup_bottom      (u_setup.s1.bottom),
    .row_valid         (mcf_interp_row_valid),
    .row_ready         (interp_mcf_row_ready),
    .row               (mcf_interp_row),
    .req_valid         (mcf_mif_rd_req_valid),
    .req_ready         (mif_mcf_rd_req_ready),
    .req               (mcf_mif_rd_req),
    .rsp_valid         (mif_mcf_rd_rsp_valid),
    .req_load          (u_fill.req_load),
    .fill_wr_ptr       (u_fill.wr_ptr),
    .fill_ret_ptr      (u_fill.ret_ptr),
    .probe_valid       (u_tag.probe_valid),
    .probe_victim_found(u_tag.victim_found),
    .probe_fire        (u_tag.probe_fire),
    .probe_used        (u_tag.used),
    .probe_hit         (u_tag.hit),
    .probe_set         ({u_tag.probe.line[1].set, u_tag.probe.line[0].set}),
    .probe_slot        (u_tag.probe.seq[CMD_SEQ_W-2:0]),
    .probe_way         (u_tag.way),
    .probe_way_valid   (u_tag.way_valid),
    .issue_valid       (u_data.issue_valid),
    .issue_last        (u_data.issue_last),
    .issue_slot        (u_data.issue_slot),
    .ram_rd_en         (ram_rd_en),
    .ram_rd_addr       (ram_rd_addr),
    .bank_used         (u_data.bank_used),
    .issue_upper       (u_data.issue_upper),
    .issue_lower       (u_data.issue_lower),
    .issue_push        (u_data.issue_push),
    .upper_addr        (u_data.upper_addr),
    .lower_addr        (u_data.lower_addr),
    .ram_wr_en         (ram_wr_en),
    .ram_wr_bank       (ram_wr_bank),
    .ram_wr_addr       (ram_wr_addr)
);
/* verilator lint_on SYNCASYNCNET */
