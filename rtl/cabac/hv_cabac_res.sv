module hv_cabac_res
  import hv_pkg::*;
  import hv_cabac_tbl_pkg::*;
  import hv_cabac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic     job_valid,
    input  res_job_t job,
    output logic     busy,

    output bin_req_t [1:0] next_req,
    input  logic           step,
    input  logic           bin_valid,
    input  logic           bin,

    output logic                    done,
    output logic                    coded,
    output logic                    error,
    output logic [63:0][COEF_W-1:0] levels
);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_CBF,
    PH_SIG,
    PH_LAST,
    PH_PREFIX,
    PH_SUFFIX,
    PH_SIGN
  } phase_e;

  typedef struct packed {
    phase_e      phase;
    logic [5:0]  pos;
    logic [6:0]  count;
    logic [3:0]  prefix;
    logic        fixed;
    logic [3:0]  order;
    logic [3:0]  fixed_left;
    logic [14:0] suffix;
    logic [2:0]  gt1;
    logic [2:0]  eq1;
    logic [15:0] magnitude;
  } res_state_t;

  // effects of one decoded bin on the block
  typedef struct packed {
    logic push;
    logic push_next;
    logic write;
    logic finish;
    logic coded;
    logic overflow;
  } res_effect_t;

  res_state_t cur;
  res_job_t   cfg;
  res_job_t   cfg_now;

  assign cfg_now = (job_valid && cur.phase == PH_IDLE) ? job : cfg;
  assign busy = (cur.phase != PH_IDLE);

  // the functions read only some fields of the records they are given
  /* verilator lint_off UNUSEDSIGNAL */

  // context offsets by ctxBlockCat (ITU-T H.264, tables 9-34 and 9-40)
  function automatic logic [CTX_W-1:0] cbf_base(input logic [2:0] cat);
    return CTX_W'(85) + CTX_W'({cat, 2'b00});
  endfunction

  function automatic logic [CTX_W-1:0] map_offset(input logic [2:0] cat);
    unique case (cat)
      3'd0: return CTX_W'(0);
      3'd1: return CTX_W'(15);
      3'd2: return CTX_W'(29);
      3'd3: return CTX_W'(44);
      default: return CTX_W'(47);
    endcase
  endfunction

  function automatic logic [CTX_W-1:0] level_offset(input logic [2:0] cat);
    unique case (cat)
      3'd0: return CTX_W'(227);
      3'd1: return CTX_W'(237);
      3'd2: return CTX_W'(247);
      3'd3: return CTX_W'(257);
      3'd4: return CTX_W'(266);
      default: return CTX_W'(426);
    endcase
  endfunction

  function automatic logic [CTX_W-1:0] map_inc(input res_job_t c, input logic [5:0] pos,
                                               input logic last);
    if (c.cat == CAT_LUMA_8X8) begin
      return last ? CTX_W'(LAST_8X8_INC[0][pos]) : CTX_W'(SIG_8X8_INC[c.field][pos]);
    end else if (c.cat == CAT_CHROMA_DC) begin
      return (pos > 6'd2) ? CTX_W'(2) : CTX_W'(pos);
    end
    return CTX_W'(pos);
  endfunction

  function automatic bin_req_t request(input res_state_t s, input res_job_t c);
    bin_req_t req;
    logic [CTX_W-1:0] base;
    req = '{kind: BIN_NONE, ctx: '0};
    unique case (s.phase)
      PH_CBF: req = '{kind: BIN_DECISION, ctx: cbf_base(c.cat) + CTX_W'(c.cbf_inc)};
      PH_SIG: begin
        if (c.cat == CAT_LUMA_8X8) begin
          base = c.field ? CTX_W'(436) : CTX_W'(402);
        end else begin
          base = (c.field ? CTX_W'(277) : CTX_W'(105)) + map_offset(c.cat);
        end
        req = '{kind: BIN_DECISION, ctx: base + map_inc(c, s.pos, 1'b0)};
      end
      PH_LAST: begin
        if (c.cat == CAT_LUMA_8X8) begin
          base = c.field ? CTX_W'(451) : CTX_W'(417);
        end else begin
          base = (c.field ? CTX_W'(338) : CTX_W'(166)) + map_offset(c.cat);
        end
        req = '{kind: BIN_DECISION, ctx: base + map_inc(c, s.pos, 1'b1)};
      end
      PH_PREFIX: begin
        if (s.prefix == '0) begin
          base = (s.gt1 != '0) ? CTX_W'(0) : ((s.eq1 >= 3'd3) ? CTX_W'(4) : CTX_W'(s.eq1) + 1'b1);
        end else if (c.cat == CAT_CHROMA_DC) begin
          base = CTX_W'(5) + ((s.gt1 >= 3'd3) ? CTX_W'(3) : CTX_W'(s.gt1));
        end else begin
          base = CTX_W'(5) + ((s.gt1 >= 3'd4) ? CTX_W'(4) : CTX_W'(s.gt1));
        end
        req = '{kind: BIN_DECISION, ctx: level_offset(c.cat) + base};
      end
      PH_SUFFIX, PH_SIGN: req = '{kind: BIN_BYPASS, ctx: '0};
      default: begin
      end
    endcase
    return req;
  endfunction

  function automatic logic [2:0] count_up(input logic [2:0] value);
    return (value == 3'd7) ? value : value + 1'b1;
  endfunction

  // state after the bin in flight decodes as b
  function automatic res_state_t advance(input res_state_t s, input res_job_t c, input logic start,
                                         input logic decoded, input logic b,
                                         output res_effect_t fx);
    res_state_t n;
    logic [5:0] last_pos;
    n = s;
    fx = '0;
    last_pos = 6'(c.max_coeff - 1'b1);
    unique case (s.phase)
      PH_IDLE: begin
        if (start) begin
          n = '0;
          n.phase = (c.cat == CAT_LUMA_8X8) ? PH_SIG : PH_CBF;
        end
      end
      PH_CBF: begin
        if (decoded) begin
          if (b) begin
            n.phase = PH_SIG;
          end else begin
            n.phase   = PH_IDLE;
            fx.finish = 1'b1;
          end
        end
      end
      PH_SIG, PH_LAST: begin
        if (decoded) begin
          if (s.phase == PH_SIG && b) begin
            fx.push = 1'b1;
            n.count = s.count + 1'b1;
            n.phase = PH_LAST;
          end else if (s.phase == PH_LAST && b) begin
            n.phase = PH_PREFIX;
          end else begin
            n.pos = s.pos + 1'b1;
            if (s.pos + 1'b1 == last_pos) begin
              fx.push_next = 1'b1;
              n.count = s.count + 1'b1;
              n.phase = PH_PREFIX;
            end else begin
              n.phase = PH_SIG;
            end
          end
        end
      end
      PH_PREFIX: begin
        if (decoded) begin
          if (b) begin
            n.prefix = s.prefix + 1'b1;
            if (s.prefix == 4'd13) begin
              n.phase = PH_SUFFIX;
              n.gt1   = count_up(s.gt1);
            end
          end else begin
            n.magnitude = 16'(s.prefix) + 1'b1;
            n.phase = PH_SIGN;
            if (s.prefix == '0) begin
              n.eq1 = count_up(s.eq1);
            end else begin
              n.gt1 = count_up(s.gt1);
            end
          end
        end
      end
      PH_SUFFIX: begin
        if (decoded) begin
          if (!s.fixed && b) begin
            n.suffix = s.suffix + (15'd1 << s.order);
            n.order  = s.order + 1'b1;
            if (s.order == 4'd14) begin
              fx.overflow = 1'b1;
              n.phase = PH_IDLE;
            end
          end else if (!s.fixed && s.order == '0) begin
            n.magnitude = 16'd15;
            n.phase = PH_SIGN;
          end else if (!s.fixed) begin
            n.fixed = 1'b1;
            n.fixed_left = s.order;
            n.magnitude = '0;
          end else begin
            n.magnitude  = {s.magnitude[14:0], b};
            n.fixed_left = s.fixed_left - 1'b1;
            if (s.fixed_left == 4'd1) begin
              n.magnitude = 16'd15 + 16'(s.suffix) + {s.magnitude[14:0], b};
              n.phase = PH_SIGN;
            end
          end
        end
      end
      PH_SIGN: begin
        if (decoded) begin
          fx.write = 1'b1;
          n.count  = s.count - 1'b1;
          n.prefix = '0;
          n.fixed  = 1'b0;
          n.order  = '0;
          n.suffix = '0;
          if (s.count == 7'd1) begin
            n.phase   = PH_IDLE;
            fx.finish = 1'b1;
            fx.coded  = 1'b1;
          end else begin
            n.phase = PH_PREFIX;
          end
        end
      end
      default: begin
      end
    endcase
    return n;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // both successors and their requests
  logic start;
  logic decoded;
  res_state_t [1:0] succ;
  res_effect_t [1:0] effect;
  res_effect_t fx;
  res_state_t nxt;

  assign start   = job_valid && (cur.phase == PH_IDLE);
  assign decoded = step && bin_valid && (cur.phase != PH_IDLE);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      succ[b] = advance(cur, cfg_now, start, decoded, 1'(b), effect[b]);
      next_req[b] = request(succ[b], cfg_now);
    end
    nxt = bin ? succ[1] : succ[0];
    fx  = bin ? effect[1] : effect[0];
  end

  // block position of a scan position
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [5:0] place(input res_job_t c, input logic [5:0] pos);
    unique case (c.cat)
      CAT_LUMA_8X8: return SCAN_8X8[c.field][pos];
      CAT_CHROMA_DC: return pos;
      CAT_LUMA_AC, CAT_CHROMA_AC: return {2'b00, SCAN_4X4[c.field][pos[3:0]+1'b1]};
      default: return {2'b00, SCAN_4X4[c.field][pos[3:0]]};
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // places of the significant coefficients, levels come back in reverse order
  logic [63:0][5:0] stack;
  logic [5:0] top_place;
  assign top_place = stack[6'(cur.count-1'b1)];

  always_ff @(posedge clk) begin
    if (fx.push) begin
      stack[cur.count[5:0]] <= place(cfg, cur.pos);
    end else if (fx.push_next) begin
      stack[cur.count[5:0]] <= place(cfg, cur.pos + 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur <= '0;
      cfg <= '0;
      levels <= '0;
      done <= 1'b0;
      coded <= 1'b0;
      error <= 1'b0;
    end else if (clear) begin
      cur   <= '0;
      done  <= 1'b0;
      coded <= 1'b0;
      error <= 1'b0;
    end else begin
      done  <= 1'b0;
      error <= 1'b0;
      if (start) begin
        cfg <= job;
        levels <= '0;
      end
      if (start || decoded) begin
        cur <= nxt;
      end
      if (decoded && fx.write) begin
        levels[top_place] <= bin ? -cur.magnitude : cur.magnitude;
      end
      if (decoded && (fx.finish || fx.overflow)) begin
        done  <= fx.finish;
        coded <= fx.coded;
        error <= fx.overflow;
      end
    end
  end

endmodule
