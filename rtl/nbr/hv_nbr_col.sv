module hv_nbr_col
  import hv_pkg::*;
#(
    parameter int unsigned RECS = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       start,
    input  logic                       cfg_read,
    input  logic       [   ADDR_W-1:0] cfg_base,
    input  logic       [ MB_DIM_W-1:0] cfg_width,
    input  logic                       cfg_mbaff,
    input  logic                       cfg_pair,
    input  logic                       cfg_field,
    input  logic                       cfg_bottom,
    input  logic                       cfg_col_bottom,
    input  logic       [MB_ADDR_W-1:0] cfg_mbs,
    // co-located records to hv_mvp
    output logic                       col_valid,
    input  logic                       col_ready,
    output mot_store_t                 col,
    // co-located reads
    output logic                       rd_req_valid,
    input  logic                       rd_req_ready,
    output mem_req_t                   rd_req,
    input  logic                       rd_rsp_valid,
    // errors reach hv_cmd from hv_mif, the data is used as returned
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rdata_t                 rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       idle
);

  // bytes 0 to 147 of an entry are defined, so ten beats are read
  localparam int unsigned BEATS = 10;
  localparam int unsigned SLOT_BEATS = 16;
  localparam int unsigned BEAT_W = $clog2(SLOT_BEATS);
  localparam int unsigned HALF_BEATS = 8;
  localparam int unsigned HALF_SHIFT = $clog2(HALF_BEATS * BEAT_BYTES);
  localparam int unsigned REC_W = $clog2(RECS);
  localparam int unsigned CNT_W = $clog2(RECS + 1);
  localparam int unsigned OUT_W = $clog2(RECS * BEATS + 1) + 1;
  localparam int unsigned USED_BITS = BEATS * DATA_W;

  logic                 active;
  logic [  MB_ADDR_W:0] issued;
  logic [   ADDR_W-1:0] entry_addr;
  logic                 due;
  logic                 issue;
  logic                 second_due;
  logic [    CNT_W-1:0] reserved;
  logic [    CNT_W-1:0] filled;
  logic [    OUT_W-1:0] beats_out;
  logic [    OUT_W-1:0] stale;
  logic [    OUT_W-1:0] accepted_beats;
  logic                 beat_live;
  logic [    REC_W-1:0] wr_rec;
  logic [   BEAT_W-1:0] wr_beat;
  logic                 rec_done;
  logic [    REC_W-1:0] rd_rec;
  logic [   BEAT_W-1:0] ld_beat;
  logic                 ld_read;
  logic                 ld_pend;
  logic [   BEAT_W-1:0] ld_pend_beat;
  logic                 ld_last;
  logic                 loading;
  logic                 asm_full;
  logic                 rec_free;
  logic [USED_BITS-1:0] asm_rec;
  logic [USED_BITS-1:0] asm_lower;
  logic [   DATA_W-1:0] ram_rd_data;
  logic [  MB_ADDR_W:0] entries;
  logic                 ld_lower;
  logic                 ld_pend_lower;

  // interlaced streams read both entries of the frame macroblock pair for every macroblock
  hv_nbr_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (start),
      .base        (cfg_base),
      .cfg_width   (cfg_width),
      .cfg_pair    (cfg_mbaff || cfg_pair),
      .cfg_repeat  (cfg_pair && !cfg_field),
      .cfg_skip_row(1'b0),
      .cfg_bottom  (1'b0),
      .step        (issue),
      .addr        (entry_addr)
  );

  assign entries = cfg_pair ? {cfg_mbs, 1'b0} : {1'b0, cfg_mbs};

  // one request per entry, split at a 4 KB page, and only with a free slot
  assign due = active && (issued != entries) && (reserved != CNT_W'(RECS));
  assign issue = due && (!rd_req_valid || (rd_req_ready && !second_due));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      issued <= '0;
      rd_req_valid <= 1'b0;
      second_due <= 1'b0;
    end else if (clear) begin
      active <= 1'b0;
      issued <= '0;
      rd_req_valid <= 1'b0;
      second_due <= 1'b0;
    end else begin
      if (start) begin
        active <= cfg_read;
      end
      if (issue) begin
        issued <= issued + 1'b1;
        rd_req_valid <= 1'b1;
        second_due <= (entry_addr[11:HALF_SHIFT] == '1);
      end else if (rd_req_valid && rd_req_ready) begin
        rd_req_valid <= second_due;
        second_due   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      rd_req.addr <= entry_addr;
      rd_req.len  <= (entry_addr[11:HALF_SHIFT] == '1) ? LEN_W'(HALF_BEATS - 1) : LEN_W'(BEATS - 1);
    end else if (rd_req_valid && rd_req_ready && second_due) begin
      rd_req.addr <= rd_req.addr + ADDR_W'(HALF_BEATS * BEAT_BYTES);
      rd_req.len  <= LEN_W'(BEATS - HALF_BEATS - 1);
    end
  end

  // beats of a request cut off by a picture start are dropped as they come in
  assign beat_live = rd_rsp_valid && (stale == '0);
  assign rec_done = beat_live && (wr_beat == BEAT_W'(BEATS - 1));

  assign accepted_beats = (rd_req_valid && rd_req_ready) ? OUT_W'(rd_req.len) + 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_out <= '0;
      stale <= '0;
    end else if (clear) begin
      beats_out <= '0;
      stale <= stale + beats_out + accepted_beats - OUT_W'(rd_rsp_valid);
    end else begin
      beats_out <= beats_out + accepted_beats - OUT_W'(beat_live);
      if (rd_rsp_valid && (stale != '0)) begin
        stale <= stale - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_rec   <= '0;
      wr_beat  <= '0;
      reserved <= '0;
      filled   <= '0;
    end else if (clear) begin
      wr_rec   <= '0;
      wr_beat  <= '0;
      reserved <= '0;
      filled   <= '0;
    end else begin
      if (beat_live) begin
        wr_beat <= rec_done ? '0 : wr_beat + 1'b1;
        if (rec_done) begin
          wr_rec <= wr_rec + 1'b1;
        end
      end
      reserved <= reserved + CNT_W'(issue) - CNT_W'(rec_free);
      filled   <= filled + CNT_W'(rec_done) - CNT_W'(rec_free);
    end
  end

  hv_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RECS * SLOT_BEATS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (beat_live),
      .wr_addr({wr_rec, wr_beat}),
      .wr_data(rd_rsp.data),
      .rd_en  (ld_read),
      .rd_addr({rd_rec, ld_beat}),
      .rd_data(ram_rd_data)
  );

  // records are assembled behind the output register
  assign ld_read  = !asm_full && (filled != '0) && ((ld_beat != '0) || !loading);
  assign ld_last  = (ld_beat == BEAT_W'(BEATS - 1));
  assign rec_free = ld_read && ld_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rec <= '0;
      ld_beat <= '0;
      ld_pend <= 1'b0;
      ld_lower <= 1'b0;
      loading <= 1'b0;
      asm_full <= 1'b0;
      col_valid <= 1'b0;
    end else if (clear) begin
      rd_rec <= '0;
      ld_beat <= '0;
      ld_pend <= 1'b0;
      ld_lower <= 1'b0;
      loading <= 1'b0;
      asm_full <= 1'b0;
      col_valid <= 1'b0;
    end else begin
      ld_pend <= ld_read;
      if (ld_read) begin
        ld_beat <= ld_last ? '0 : ld_beat + 1'b1;
        loading <= 1'b1;
        if (ld_last) begin
          rd_rec   <= rd_rec + 1'b1;
          ld_lower <= cfg_pair && !ld_lower;
        end
      end
      if (ld_pend && (ld_pend_beat == BEAT_W'(BEATS - 1))) begin
        loading  <= 1'b0;
        asm_full <= !cfg_pair || ld_pend_lower;
      end else if (asm_full && (!col_valid || col_ready)) begin
        asm_full <= 1'b0;
      end
      if (asm_full && (!col_valid || col_ready)) begin
        col_valid <= 1'b1;
      end else if (col_ready) begin
        col_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ld_read) begin
      ld_pend_beat  <= ld_beat;
      ld_pend_lower <= ld_lower;
    end
  end

  for (genvar i = 0; i < BEATS; i++) begin : g_beat
    always_ff @(posedge clk) begin
      if (ld_pend && !ld_pend_lower && (ld_pend_beat == BEAT_W'(i))) begin
        asm_rec[i*DATA_W+:DATA_W] <= ram_rd_data;
      end
      if (ld_pend && ld_pend_lower && (ld_pend_beat == BEAT_W'(i))) begin
        asm_lower[i*DATA_W+:DATA_W] <= ram_rd_data;
      end
    end
  end

  // frame row parity of the record in a frame picture
  logic                col_load;
  logic [MB_DIM_W-1:0] out_x;
  logic                out_row_odd;

  assign col_load = asm_full && (!col_valid || col_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_x <= '0;
      out_row_odd <= 1'b0;
    end else if (clear || start) begin
      out_x <= '0;
      out_row_odd <= 1'b0;
    end else if (col_load) begin
      if (out_x + 1'b1 == cfg_width) begin
        out_x <= '0;
        out_row_odd <= !out_row_odd;
      end else begin
        out_x <= out_x + 1'b1;
      end
    end
  end

  // A field picture decides by the entry of the parity that D_COLOC names, because the other
  // entry may hold the field being decoded, an older picture of the buffer or memory that was
  // never written. An entry of a field picture is passed on whole. A field pair of a frame
  // wrote both entries, so the entry of the current parity is taken, as clause 8.4.1.2.1
  // gives. Over a frame pair the top half comes from the upper and the bottom half from the
  // lower entry. A frame picture takes the entry of its own row over a frame pair. Over a
  // field pair half (y mod 2) of the upper entry becomes the top half and that of the lower
  // entry the bottom half, and hv_mvp picks the parity.
  function automatic mot_store_t pair_record(input mot_store_t upper, input mot_store_t lower,
                                             input logic row_odd);
    mot_store_t out;
    mot_store_t named;
    logic       col_field;

    named = (cfg_field && cfg_col_bottom) ? lower : upper;
    col_field = named.flags[1];
    if (cfg_field && named.flags[2]) begin
      return named;
    end
    if (cfg_field && col_field) begin
      return cfg_bottom ? lower : upper;
    end
    if (!cfg_field && !col_field) begin
      return row_odd ? lower : upper;
    end

    out = '0;
    out.flags = {6'd0, col_field, upper.flags[0] && lower.flags[0]};
    for (int quad = 0; quad < 4; quad++) begin
      logic [1:0] from;
      from = cfg_field ? 2'(quad) : {row_odd, quad[0]};
      for (int list = 0; list < 2; list++) begin
        out.ref_idx[list][quad] = quad[1] ? lower.ref_idx[list][from] : upper.ref_idx[list][from];
        out.ref_pic[list][quad] = quad[1] ? lower.ref_pic[list][from] : upper.ref_pic[list][from];
        for (int sub = 0; sub < 4; sub++) begin
          out.mv[list][4*quad+sub] = quad[1] ? lower.mv[list][4*from+sub] : upper.mv[list][4*from+sub];
        end
      end
    end
    return out;
  endfunction

  mot_store_t upper_rec;
  mot_store_t lower_rec;

  assign upper_rec = mot_store_t'($bits(mot_store_t)'(asm_rec));
  assign lower_rec = mot_store_t'($bits(mot_store_t)'(asm_lower));

  always_ff @(posedge clk) begin
    if (col_load) begin
      col <= cfg_pair ? pair_record(upper_rec, lower_rec, out_row_odd) : upper_rec;
    end
  end

  // records waiting for hv_mvp do not hold the picture open
  assign idle = !due && !rd_req_valid && (beats_out == '0) && (stale == '0);

endmodule
