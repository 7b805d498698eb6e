module hv_mcf_tag
  import hv_pkg::*;
  import hv_mcf_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    input  logic      [ MB_DIM_W-1:0] cfg_width_mbs,
    input  logic                      cmd_valid,
    output logic                      cmd_ready,
    input  walk_cmd_t                 cmd,
    input  logic                      slot_free,
    input  logic      [CMD_SEQ_W-1:0] slot_seq,
    output logic                      slot_alloc,
    input  logic      [CMD_SEQ_W-1:0] done_seq,
    output logic                      step_valid,
    input  logic                      step_ready,
    output step_t                     step,
    output logic                      busy
);

  typedef struct packed {
    logic [CMD_SEQ_W-1:0] seq;
    logic [SET_W-1:0]     set;
    logic [TAG_W-1:0]     tag;
    logic [3:0]           need;
    logic [1:0]           col;
    logic [1:0]           m_off;
    logic [1:0]           k;
    logic [ADDR_W-1:0]    mb_addr;
    logic [SET_ROW_W-1:0] base_row;
    logic [3:0]           hash;
    logic                 last_in_col;
    logic                 last_in_cmd;
  } probe_t;

  // next command, held so the lookup does not reach back into the clamp stages
  logic                      next_valid;
  walk_cmd_t                 next_cmd;
  logic      [CMD_SEQ_W-1:0] next_seq;

  // walk state
  logic                      walk_active;
  // the row side fields travel past the walk unused
  /* verilator lint_off UNUSEDSIGNAL */
  walk_cmd_t                 walk;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [CMD_SEQ_W-1:0] walk_seq;
  logic      [          1:0] walk_col;
  logic      [   MB_Y_W-1:0] walk_m;
  logic      [          1:0] walk_m_off;
  logic      [          1:0] walk_k;
  logic      [   ADDR_W-1:0] walk_mb_addr;
  logic      [   ADDR_W-1:0] walk_col_addr;

  // probe and tag arrays
  logic                      probe_valid;
  probe_t                    probe;
  logic                      probe_fire;
  logic                      probe_take;
  logic      [    TAG_W-1:0] way_tag          [NUM_WAYS];
  logic      [CMD_SEQ_W-1:0] way_use          [NUM_WAYS];
  logic      [          3:0] rows_q           [NUM_SETS] [NUM_WAYS];
  logic      [          1:0] victim_start;

  logic                      walk_last_in_col;
  logic                      walk_last_in_cmd;
  logic                      walk_advance;
  logic                      walk_load;
  logic      [   ADDR_W-1:0] row_bytes;
  logic      [   ADDR_W-1:0] mb_bytes;

  assign row_bytes = walk.row.chroma ? ADDR_W'({cfg_width_mbs, 7'b0}) :
      ADDR_W'({cfg_width_mbs, 8'b0});
  assign mb_bytes = walk.row.chroma ? ADDR_W'(DPB_CHROMA_MB_BYTES) : ADDR_W'(DPB_LUMA_MB_BYTES);

  assign walk_last_in_col = (walk_m == walk.m1) && (walk_k == walk.k_last);
  assign walk_last_in_cmd = walk_last_in_col && (walk_col == walk.row.ncol_m1);
  assign probe_take = !probe_valid || probe_fire;
  assign walk_advance = walk_active && probe_take;
  assign cmd_ready = !flush && !next_valid && slot_free;
  assign slot_alloc = cmd_valid && cmd_ready;
  assign walk_load = !flush && (!walk_active || (walk_advance && walk_last_in_cmd)) && next_valid;
  assign busy = next_valid || walk_active || probe_valid;

  // slots of the line being walked and the rows the command needs from them
  logic [3:0] walk_need;
  logic [MB_X_W-1:0] walk_c;
  logic [LINE_ROW_W-1:0] walk_line;

  always_comb begin
    for (int r = 0; r < ROWS_PER_LINE; r++) begin
      logic [3:0] slot;
      logic [PIX_DIM_W-1:0] coord;
      logic parity_ok;
      slot = {walk_k, 2'(r)};
      parity_ok = 1'b1;
      if (walk.row.chroma) begin
        case (walk.row.map)
          MAP_FIELD: begin
            coord = PIX_DIM_W'({walk_m, slot[1:0]});
            parity_ok = (slot[2] == walk.row.bottom);
          end
          MAP_SPLIT: coord = PIX_DIM_W'({walk_m, slot[1:0], slot[2]});
          default:   coord = PIX_DIM_W'({walk_m, slot[2:0]});
        endcase
      end else begin
        case (walk.row.map)
          MAP_FIELD: begin
            coord = PIX_DIM_W'({walk_m, slot[2:0]});
            parity_ok = (slot[3] == walk.row.bottom);
          end
          MAP_SPLIT: coord = PIX_DIM_W'({walk_m, slot[2:0], slot[3]});
          default:   coord = PIX_DIM_W'({walk_m, slot});
        endcase
      end
      walk_need[r] = parity_ok && (coord >= walk.y_lo) && (coord <= walk.y_hi);
    end
  end

  assign walk_c = walk.c0 + MB_X_W'(walk_col);
  assign walk_line = walk.row.chroma ? LINE_ROW_W'({walk_m, walk_k[0]}) :
      LINE_ROW_W'({walk_m, walk_k});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (flush) begin
      next_valid <= 1'b0;
    end else if (slot_alloc) begin
      next_valid <= 1'b1;
    end else if (walk_load) begin
      next_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_alloc) begin
      next_cmd <= cmd;
      next_seq <= slot_seq;
    end
  end

  // walk over columns, then macroblock rows, then lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
    end else if (flush) begin
      walk_active <= 1'b0;
    end else if (walk_load) begin
      walk_active <= 1'b1;
    end else if (walk_advance && walk_last_in_cmd) begin
      walk_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_load) begin
      walk <= next_cmd;
      walk_seq <= next_seq;
      walk_col <= '0;
      walk_m <= next_cmd.row.m0;
      walk_m_off <= '0;
      walk_k <= next_cmd.k_first;
      walk_mb_addr <= next_cmd.mb_addr;
      walk_col_addr <= next_cmd.mb_addr;
    end else if (walk_advance) begin
      if (walk_last_in_col) begin
        walk_col <= walk_col + 1'b1;
        walk_m <= walk.row.m0;
        walk_m_off <= '0;
        walk_k <= walk.k_first;
        walk_mb_addr <= walk_col_addr + mb_bytes;
        walk_col_addr <= walk_col_addr + mb_bytes;
      end else if (walk_k == walk.k_max) begin
        walk_m <= walk_m + 1'b1;
        walk_m_off <= walk_m_off + 1'b1;
        walk_k <= walk.k_min;
        walk_mb_addr <= walk_mb_addr + row_bytes;
      end else begin
        walk_k <= walk_k + 1'b1;
      end
    end
  end

  // probe register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_valid <= 1'b0;
    end else if (flush) begin
      probe_valid <= 1'b0;
    end else if (probe_take) begin
      probe_valid <= walk_active;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_advance) begin
      probe.seq <= walk_seq;
      probe.set <= {walk_line[SET_ROW_W-1:0] ^ walk.row.hash, walk_c[BANK_W-1:0]};
      probe.tag <= {
        walk.dpb, walk.row.chroma, walk_line[LINE_ROW_W-1:SET_ROW_W], walk_c[MB_X_W-1:BANK_W]
      };
      probe.need <= walk_need;
      probe.col <= walk_col;
      probe.m_off <= walk_m_off;
      probe.k <= walk_k;
      probe.mb_addr <= walk_mb_addr;
      probe.base_row <= walk.row.chroma ? {walk_m[2:0], 1'b0} : {walk_m[1:0], 2'b0};
      probe.hash <= walk.row.hash;
      probe.last_in_col <= walk_last_in_col;
      probe.last_in_cmd <= walk_last_in_cmd;
    end
  end

  // hit, or a way that no queued command still reads
  logic [NUM_WAYS-1:0] way_valid;
  logic [NUM_WAYS-1:0] way_hit;
  logic [NUM_WAYS-1:0] way_pinned;
  logic [CMD_SEQ_W-1:0] window;
  logic hit;
  logic [WAY_W-1:0] hit_way;
  logic victim_found;
  logic [WAY_W-1:0] victim_way;
  logic [WAY_W-1:0] way;
  logic [3:0] old_rows;
  logic [3:0] missing;
  logic used;

  assign window = probe.seq - done_seq;
  assign used   = (probe.need != '0);

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      way_valid[w] = (rows_q[probe.set][w] != '0);
      way_hit[w] = way_valid[w] && (way_tag[w] == probe.tag);
      way_pinned[w] = way_valid[w] && (CMD_SEQ_W'(way_use[w] - done_seq) < window);
    end
    hit = |way_hit;
    hit_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (way_hit[w]) hit_way = WAY_W'(w);
    end

    // an empty way first, otherwise the first free way after a rotating start
    victim_found = 1'b0;
    victim_way   = '0;
    for (int i = NUM_WAYS - 1; i >= 0; i--) begin
      logic [WAY_W-1:0] w;
      w = victim_start + WAY_W'(i);
      if (!way_pinned[w]) begin
        victim_found = 1'b1;
        victim_way   = w;
      end
    end
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (!way_valid[w]) victim_way = WAY_W'(w);
    end

    way = hit ? hit_way : victim_way;
    old_rows = hit ? rows_q[probe.set][way] : '0;
    missing = probe.need & ~old_rows;
  end

  assign probe_fire = probe_valid && (!used || hit || victim_found) && (!step_valid || step_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SETS; s++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          rows_q[s][w] <= '0;
        end
      end
      victim_start <= '0;
    end else if (flush) begin
      for (int s = 0; s < NUM_SETS; s++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          rows_q[s][w] <= '0;
        end
      end
    end else if (probe_fire && used) begin
      rows_q[probe.set][way] <= old_rows | probe.need;
      if (!hit) victim_start <= victim_start + 1'b1;
    end
  end

  // tags and last users need no reset, an empty line is never compared
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    logic [    TAG_W-1:0] tags [NUM_SETS];
    logic [CMD_SEQ_W-1:0] users[NUM_SETS];

    always_ff @(posedge clk) begin
      if (probe_fire && used && way == WAY_W'(w)) begin
        tags[probe.set]  <= probe.tag;
        users[probe.set] <= probe.seq;
      end
    end

    assign way_tag[w] = tags[probe.set];
    assign way_use[w] = users[probe.set];
  end

  // step register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
    end else if (flush) begin
      step_valid <= 1'b0;
    end else if (probe_fire) begin
      step_valid <= 1'b1;
    end else if (step_ready) begin
      step_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_fire) begin
      step.seq <= probe.seq;
      step.col <= probe.col;
      step.m_off <= probe.m_off;
      step.k <= probe.k;
      step.way <= way;
      step.used <= used;
      step.miss <= (missing != '0);
      step.miss_first <= missing[0] ? 2'd0 : missing[1] ? 2'd1 : missing[2] ? 2'd2 : 2'd3;
      step.miss_last <= missing[3] ? 2'd3 : missing[2] ? 2'd2 : missing[1] ? 2'd1 : 2'd0;
      step.mb_addr <= probe.mb_addr;
      step.base_row <= probe.base_row;
      step.hash <= probe.hash;
      step.bank <= probe.set[BANK_W-1:0];
      step.last_in_col <= probe.last_in_col;
      step.last_in_cmd <= probe.last_in_cmd;
    end
  end

endmodule
