module hv_cabac_ctx
  import hv_pkg::*;
  import hv_cabac_tbl_pkg::*;
  import hv_cabac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic                   init_start,
    input  slice_type_e            init_slice_type,
    input  logic        [     1:0] init_idc,
    input  logic        [QP_W-1:0] init_qp,
    output logic                   init_busy,

    input  logic       [      1:0][CTX_W-1:0] rd_idx,
    output ctx_state_t [      1:0]            rd_state,
    input  logic                              wr_valid,
    input  logic       [CTX_W-1:0]            wr_idx,
    input  ctx_state_t                        wr_state
);

  localparam int unsigned LANES = 8;
  localparam int unsigned GROUPS = (NUM_CTX + LANES - 1) / LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  ctx_state_t [NUM_CTX-1:0] ctx;

  // reads of both candidates
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      rd_state[port] = (rd_idx[port] < CTX_W'(NUM_CTX)) ? ctx[rd_idx[port]] : '0;
    end
  end

  // initialisation, eight contexts per cycle in two stages (ITU-T H.264, 9.3.1.1)
  logic [1:0] table_sel;
  logic [QP_W-1:0] qp;
  logic [GROUP_W-1:0] group;
  logic fetch_valid;
  logic calc_valid;
  logic [GROUP_W-1:0] calc_group;
  logic [LANES-1:0][15:0] calc_mn;

  assign init_busy = fetch_valid || calc_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_sel <= '0;
      qp <= '0;
      group <= '0;
      fetch_valid <= 1'b0;
      calc_valid <= 1'b0;
      calc_group <= '0;
    end else if (clear) begin
      fetch_valid <= 1'b0;
      calc_valid  <= 1'b0;
    end else if (init_start) begin
      table_sel <= (init_slice_type == SLICE_I) ? 2'd3 : init_idc;
      qp <= (init_qp > QP_W'(51)) ? QP_W'(51) : init_qp;
      group <= '0;
      fetch_valid <= 1'b1;
      calc_valid <= 1'b0;
    end else begin
      calc_valid <= fetch_valid;
      calc_group <= group;
      if (fetch_valid) begin
        group <= group + 1'b1;
        if (group == GROUP_W'(GROUPS - 1)) begin
          fetch_valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        calc_mn[lane] <= (LANES * group + lane < NUM_CTX) ? INIT_MN[table_sel][LANES*group+lane] : '0;
      end
    end
  end

  // preCtxState = Clip3(1, 126, ((m * SliceQPY) >> 4) + n)
  ctx_state_t [LANES-1:0] calc_state;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [15:0] product;
      logic signed [15:0] pre;
      product = $signed(calc_mn[lane][15:8]) * $signed({1'b0, qp});
      pre = (product >>> 4) + 16'($signed(calc_mn[lane][7:0]));
      if (pre < 16'sd1) begin
        pre = 16'sd1;
      end else if (pre > 16'sd126) begin
        pre = 16'sd126;
      end
      if (pre <= 16'sd63) begin
        calc_state[lane] = '{state: 6'(16'sd63 - pre), mps: 1'b0};
      end else begin
        calc_state[lane] = '{state: 6'(pre - 16'sd64), mps: 1'b1};
      end
    end
  end

  // contexts, written by the initialisation or by a decoded bin
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx <= '0;
    end else if (calc_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (LANES * calc_group + lane < NUM_CTX) begin
          ctx[LANES*calc_group+lane] <= calc_state[lane];
        end
      end
    end else if (wr_valid) begin
      ctx[wr_idx] <= wr_state;
    end
  end

endmodule
