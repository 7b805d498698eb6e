module hv_mcf_tag
  import hv_pkg::*;
  import hv_mcf_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    input  logic                      invalidate,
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
    logic [SET_W-1:0]     set;
    logic [TAG_W-1:0]     tag;
    logic [3:0]           need;
    logic [1:0]           m_off;
    logic [1:0]           k;
    logic [ADDR_W-1:0]    mb_addr;
    logic [SET_ROW_W-1:0] base_row;
  } probe_line_t;

  typedef struct packed {
    logic [CMD_SEQ_W-1:0]         seq;
    logic [1:0]                   col;
    logic [3:0]                   hash;
    logic                         last_in_col;
    logic                         last_in_cmd;
    probe_line_t [STEP_LINES-1:0] line;
  } probe_t;

  // next command, held so the lookup does not reach back into the clamp stages
  logic                      next_valid;
  walk_cmd_t                 next_cmd;
  logic      [CMD_SEQ_W-1:0] next_seq;

  // walk state, the first line of the next pair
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
  logic      [          3:0] rows_q        [NUM_SETS][NUM_WAYS];
  logic      [          1:0] victim_start;

  logic                      walk_advance;
  logic                      walk_load;
  logic      [   ADDR_W-1:0] row_bytes;
  logic      [   ADDR_W-1:0] mb_bytes;

  assign row_bytes = walk.row.chroma ? ADDR_W'({cfg_width_mbs, 7'b0}) :
      ADDR_W'({cfg_width_mbs, 8'b0});
  assign mb_bytes = walk.row.chroma ? ADDR_W'(DPB_CHROMA_MB_BYTES) : ADDR_W'(DPB_LUMA_MB_BYTES);

  // rows of line k of macroblock row m that the command needs
  // A field access to frame-ordered storage also takes the other parity's row beside each of its
  // rows, so its lines fill in long bursts and a prediction from the other field hits them.
  function automatic logic [3:0] line_need(
      input logic chroma, input map_e map, input logic bottom, input logic [PIX_DIM_W-1:0] y_lo,
      input logic [PIX_DIM_W-1:0] y_hi, input logic [MB_Y_W-1:0] m, input logic [1:0] k);
    logic [3:0] need;
    for (int r = 0; r < ROWS_PER_LINE; r++) begin
      logic [3:0] slot;
      logic [PIX_DIM_W-1:0] coord;
      logic parity_ok;
      slot = {k, 2'(r)};
      parity_ok = 1'b1;
      if (chroma) begin
        case (map)
          MAP_FIELD: begin
            coord = PIX_DIM_W'({m, slot[1:0]});
            parity_ok = (slot[2] == bottom);
          end
          MAP_SPLIT: coord = PIX_DIM_W'({m, slot[1:0], slot[2]});
          MAP_WEAVE: coord = PIX_DIM_W'({m, slot[2:1]});
          default:   coord = PIX_DIM_W'({m, slot[2:0]});
        endcase
      end else begin
        case (map)
          MAP_FIELD: begin
            coord = PIX_DIM_W'({m, slot[2:0]});
            parity_ok = (slot[3] == bottom);
          end
          MAP_SPLIT: coord = PIX_DIM_W'({m, slot[2:0], slot[3]});
          MAP_WEAVE: coord = PIX_DIM_W'({m, slot[3:1]});
          default:   coord = PIX_DIM_W'({m, slot});
        endcase
      end
      need[r] = parity_ok && (coord >= y_lo) && (coord <= y_hi);
    end
    return need;
  endfunction

  // the pair of lines at the walk position
  logic                  first_last;
  logic                  first_wrap;
  logic                  second_valid;
  logic [    MB_Y_W-1:0] second_m;
  logic [           1:0] second_m_off;
  logic [           1:0] second_k;
  logic                  second_last;
  logic                  second_wrap;
  logic                  pair_last_in_col;
  logic                  pair_last_in_cmd;
  logic [    ADDR_W-1:0] addr_down_one;
  logic [    ADDR_W-1:0] addr_down_two;
  logic [    ADDR_W-1:0] second_mb_addr;
  logic [    MB_Y_W-1:0] pair_m           [STEP_LINES];
  logic [           1:0] pair_m_off       [STEP_LINES];
  logic [           1:0] pair_k           [STEP_LINES];
  logic [    ADDR_W-1:0] pair_mb_addr     [STEP_LINES];
  logic [LINE_ROW_W-1:0] pair_line        [STEP_LINES];
  logic [    MB_X_W-1:0] walk_c;

  assign first_last = (walk_m == walk.m1) && (walk_k == walk.k_last);
  assign first_wrap = (walk_k == walk.k_max);
  assign second_valid = !first_last;
  assign second_m = first_wrap ? walk_m + 1'b1 : walk_m;
  assign second_m_off = first_wrap ? walk_m_off + 1'b1 : walk_m_off;
  assign second_k = first_wrap ? walk.k_min : walk_k + 1'b1;
  assign second_last = (second_m == walk.m1) && (second_k == walk.k_last);
  assign second_wrap = (second_k == walk.k_max);
  assign pair_last_in_col = first_last || second_last;
  assign pair_last_in_cmd = pair_last_in_col && (walk_col == walk.row.ncol_m1);

  // Chroma field lines are one per macroblock, so a pair can move the walk down two macroblocks.
  assign addr_down_one = walk_mb_addr + row_bytes;
  assign addr_down_two = walk_mb_addr + {row_bytes[ADDR_W-2:0], 1'b0};
  assign second_mb_addr = first_wrap ? addr_down_one : walk_mb_addr;

  assign pair_m[0] = walk_m;
  assign pair_m_off[0] = walk_m_off;
  assign pair_k[0] = walk_k;
  assign pair_mb_addr[0] = walk_mb_addr;
  assign pair_m[1] = second_m;
  assign pair_m_off[1] = second_m_off;
  assign pair_k[1] = second_k;
  assign pair_mb_addr[1] = second_mb_addr;

  for (genvar l = 0; l < STEP_LINES; l++) begin : g_pair
    assign pair_line[l] = walk.row.chroma ? LINE_ROW_W'({pair_m[l], pair_k[l][0]}) :
        LINE_ROW_W'({pair_m[l], pair_k[l]});
  end

  assign walk_c = walk.c0 + MB_X_W'(walk_col);
  assign probe_take = !probe_valid || probe_fire;
  assign walk_advance = walk_active && probe_take;
  assign cmd_ready = !flush && !next_valid && slot_free;
  assign slot_alloc = cmd_valid && cmd_ready;
  assign walk_load = !flush && (!walk_active || (walk_advance && pair_last_in_cmd)) && next_valid;
  assign busy = next_valid || walk_active || probe_valid;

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

  // walk over columns, then macroblock rows, then lines, two lines at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
    end else if (flush) begin
      walk_active <= 1'b0;
    end else if (walk_load) begin
      walk_active <= 1'b1;
    end else if (walk_advance && pair_last_in_cmd) begin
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
      if (pair_last_in_col) begin
        walk_col <= walk_col + 1'b1;
        walk_m <= walk.row.m0;
        walk_m_off <= '0;
        walk_k <= walk.k_first;
        walk_mb_addr <= walk_col_addr + mb_bytes;
        walk_col_addr <= walk_col_addr + mb_bytes;
      end else if (second_wrap) begin
        walk_m <= second_m + 1'b1;
        walk_m_off <= second_m_off + 1'b1;
        walk_k <= walk.k_min;
        walk_mb_addr <= first_wrap ? addr_down_two : addr_down_one;
      end else begin
        walk_m <= second_m;
        walk_m_off <= second_m_off;
        walk_k <= second_k + 1'b1;
        walk_mb_addr <= second_mb_addr;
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
      probe.col <= walk_col;
      probe.hash <= walk.row.hash;
      probe.last_in_col <= pair_last_in_col;
      probe.last_in_cmd <= pair_last_in_cmd;
      for (int l = 0; l < STEP_LINES; l++) begin
        probe.line[l].set <= {pair_line[l][SET_ROW_W-1:0] ^ walk.row.hash, walk_c[BANK_W-1:0]};
        probe.line[l].tag <= {
          walk.dpb, walk.row.chroma, pair_line[l][LINE_ROW_W-1:SET_ROW_W], walk_c[MB_X_W-1:BANK_W]
        };
        probe.line[l].need <= (!walk.row.gray && (l == 0 || second_valid)) ? line_need(
            walk.row.chroma,
            walk.row.map,
            walk.row.bottom,
            walk.y_lo,
            walk.y_hi,
            pair_m[l],
            pair_k[l]
        ) : '0;
        probe.line[l].m_off <= pair_m_off[l];
        probe.line[l].k <= pair_k[l];
        probe.line[l].mb_addr <= pair_mb_addr[l];
        probe.line[l].base_row <= walk.row.chroma ? {pair_m[l][2:0], 1'b0} : {pair_m[l][1:0], 2'b0};
      end
    end
  end

  // hit, or a way that no queued command still reads
  // The sets of one command are all distinct, so the two lines never meet in a set.
  logic [STEP_LINES-1:0][ NUM_WAYS-1:0] way_valid;
  logic [STEP_LINES-1:0][ NUM_WAYS-1:0] way_hit;
  logic [STEP_LINES-1:0][ NUM_WAYS-1:0] way_pinned;
  logic [STEP_LINES-1:0][    TAG_W-1:0] way_tag      [NUM_WAYS];
  logic [STEP_LINES-1:0][CMD_SEQ_W-1:0] way_use      [NUM_WAYS];
  logic [ CMD_SEQ_W-1:0]                window;
  logic [STEP_LINES-1:0]                used;
  logic [STEP_LINES-1:0]                hit;
  logic [STEP_LINES-1:0]                miss;
  logic [STEP_LINES-1:0]                victim_found;
  logic [STEP_LINES-1:0][    WAY_W-1:0] way;
  logic [STEP_LINES-1:0][          3:0] old_rows;
  logic [STEP_LINES-1:0][          3:0] missing;
  logic [STEP_LINES-1:0]                line_ok;

  // an empty way first, otherwise the first free way after the start
  function automatic logic [WAY_W:0] pick_victim(input logic [NUM_WAYS-1:0] valid,
                                                 input logic [NUM_WAYS-1:0] pinned,
                                                 input logic [WAY_W-1:0] start);
    logic found;
    logic [WAY_W-1:0] choice;
    found  = 1'b0;
    choice = '0;
    for (int i = NUM_WAYS - 1; i >= 0; i--) begin
      logic [WAY_W-1:0] w;
      w = start + WAY_W'(i);
      if (!pinned[w]) begin
        found  = 1'b1;
        choice = w;
      end
    end
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (!valid[w]) choice = WAY_W'(w);
    end
    return {found, choice};
  endfunction

  assign window = probe.seq - done_seq;

  always_comb begin
    for (int l = 0; l < STEP_LINES; l++) begin
      used[l] = (probe.line[l].need != '0);
      old_rows[l] = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        way_valid[l][w] = (rows_q[probe.line[l].set][w] != '0);
        way_hit[l][w] = way_valid[l][w] && (way_tag[w][l] == probe.line[l].tag);
        way_pinned[l][w] = way_valid[l][w] && (CMD_SEQ_W'(way_use[w][l] - done_seq) < window);
        if (way_hit[l][w]) old_rows[l] = rows_q[probe.line[l].set][w];
      end
      hit[l]  = |way_hit[l];
      miss[l] = used[l] && !hit[l];
    end
  end

  // The second line starts its rotation one way later when the first one replaces a line,
  // so a pair chooses exactly as two single lookups would.
  logic [WAY_W:0] first_victim;
  logic [WAY_W:0] second_victim;
  logic [WAY_W:0] second_victim_after;

  assign first_victim = pick_victim(way_valid[0], way_pinned[0], victim_start);
  assign second_victim = pick_victim(way_valid[1], way_pinned[1], victim_start);
  assign second_victim_after = pick_victim(way_valid[1], way_pinned[1], victim_start + 1'b1);

  always_comb begin
    logic [  WAY_W:0] victim  [STEP_LINES];
    logic [WAY_W-1:0] hit_way;
    victim[0] = first_victim;
    victim[1] = miss[0] ? second_victim_after : second_victim;
    for (int l = 0; l < STEP_LINES; l++) begin
      hit_way = '0;
      for (int w = NUM_WAYS - 1; w >= 0; w--) begin
        if (way_hit[l][w]) hit_way = WAY_W'(w);
      end
      victim_found[l] = victim[l][WAY_W];
      way[l] = hit[l] ? hit_way : victim[l][WAY_W-1:0];
      missing[l] = probe.line[l].need & ~old_rows[l];
      line_ok[l] = !used[l] || hit[l] || victim_found[l];
    end
  end

  assign probe_fire = probe_valid && (&line_ok) && (!step_valid || step_ready);

  // Lines are emptied only by the invalidate strobe, and a step that a flush drops records no rows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SETS; s++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          rows_q[s][w] <= '0;
        end
      end
      victim_start <= '0;
    end else if (invalidate) begin
      for (int s = 0; s < NUM_SETS; s++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          rows_q[s][w] <= '0;
        end
      end
    end else if (probe_fire && !flush) begin
      for (int l = 0; l < STEP_LINES; l++) begin
        if (used[l]) rows_q[probe.line[l].set][way[l]] <= old_rows[l] | probe.line[l].need;
      end
      victim_start <= victim_start + 2'(miss[0]) + 2'(miss[1]);
    end
  end

  // tags and last users need no reset, an empty line is never compared
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    logic [    TAG_W-1:0] tags [NUM_SETS];
    logic [CMD_SEQ_W-1:0] users[NUM_SETS];

    always_ff @(posedge clk) begin
      for (int l = 0; l < STEP_LINES; l++) begin
        if (probe_fire && used[l] && way[l] == WAY_W'(w)) begin
          tags[probe.line[l].set]  <= probe.line[l].tag;
          users[probe.line[l].set] <= probe.seq;
        end
      end
    end

    for (genvar l = 0; l < STEP_LINES; l++) begin : g_line
      assign way_tag[w][l] = tags[probe.line[l].set];
      assign way_use[w][l] = users[probe.line[l].set];
    end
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
      step.hash <= probe.hash;
      step.bank <= probe.line[0].set[BANK_W-1:0];
      step.last_in_col <= probe.last_in_col;
      step.last_in_cmd <= probe.last_in_cmd;
      for (int l = 0; l < STEP_LINES; l++) begin
        step.line[l].m_off <= probe.line[l].m_off;
        step.line[l].k <= probe.line[l].k;
        step.line[l].way <= way[l];
        step.line[l].used <= used[l];
        step.line[l].miss <= (missing[l] != '0);
        step.line[l].miss_first <= missing[l][0] ? 2'd0 : missing[l][1] ? 2'd1 :
            missing[l][2] ? 2'd2 : 2'd3;
        step.line[l].miss_last <= missing[l][3] ? 2'd3 : missing[l][2] ? 2'd2 :
            missing[l][1] ? 2'd1 : 2'd0;
        step.line[l].mb_addr <= probe.line[l].mb_addr;
        step.line[l].base_row <= probe.line[l].base_row;
      end
    end
  end

endmodule
