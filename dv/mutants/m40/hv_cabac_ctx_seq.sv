module hv_cabac_ctx_seq (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic init_start,
    input logic [1:0] init_slice_type,
    input logic [1:0] init_idc,
    input logic [5:0] init_qp,
    input logic [17:0] rd_idx,
    input logic wr_valid,
    input logic [8:0] wr_idx,
    input logic [6:0] wr_state
);

  localparam int unsigned CTX_BITS = 460 * 7;
  localparam int unsigned GROUP_BITS = 8 * 7;
  localparam int unsigned GROUPS = 58;

  logic trigger;

  logic gold_init_busy;
  logic gate_init_busy;
  logic [13:0] gold_rd_state;
  logic [13:0] gate_rd_state;
  logic [CTX_BITS-1:0] gold_ctx;
  logic [CTX_BITS-1:0] gate_ctx;
  logic gold_calc_valid;
  logic gate_calc_valid;
  logic [5:0] gold_calc_group;
  logic [5:0] gate_calc_group;
  logic [5:0] gold_group;
  logic [5:0] gate_group;
  logic gold_fetch_valid;
  logic gate_fetch_valid;
  logic [1:0] gold_table_sel;
  logic [1:0] gate_table_sel;
  logic [5:0] gold_qp;
  logic [5:0] gate_qp;
  logic [127:0] gold_calc_mn;
  logic [127:0] gate_calc_mn;

  miter miter (
      .in_clk(clk),
      .in_rst_n(rst_n),
      .in_clear(clear),
      .in_init_start(init_start),
      .in_init_slice_type(init_slice_type),
      .in_init_idc(init_idc),
      .in_init_qp(init_qp),
      .in_rd_idx(rd_idx),
      .in_wr_valid(wr_valid),
      .in_wr_idx(wr_idx),
      .in_wr_state(wr_state),
      .trigger(trigger),
      .gold_init_busy(gold_init_busy),
      .gate_init_busy(gate_init_busy),
      .gold_rd_state(gold_rd_state),
      .gate_rd_state(gate_rd_state),
      .gold_ctx(gold_ctx),
      .gate_ctx(gate_ctx),
      .gold_calc_valid(gold_calc_valid),
      .gate_calc_valid(gate_calc_valid),
      .gold_calc_group(gold_calc_group),
      .gate_calc_group(gate_calc_group),
      .gold_group(gold_group),
      .gate_group(gate_group),
      .gold_fetch_valid(gold_fetch_valid),
      .gate_fetch_valid(gate_fetch_valid),
      .gold_table_sel(gold_table_sel),
      .gate_table_sel(gate_table_sel),
      .gold_qp(gold_qp),
      .gate_qp(gate_qp),
      .gold_calc_mn(gold_calc_mn),
      .gate_calc_mn(gate_calc_mn)
  );

  // groups written since the last start, counted only while the initialisation runs undisturbed
  logic [6:0] written = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || init_start) begin
      written <= '0;
    end else if (gold_calc_valid) begin
      written <= written + 1'b1;
    end
  end

  always_comb begin
    if ($initstate) begin
      assume (!rst_n);
      assume (gold_calc_mn == gate_calc_mn);
    end
  end

  // hv_cabac decodes only after an initialisation that ran to its end, and the contexts agree then.
  // The assertions hold in the first cycle as well, so the induction covers every later one.
  always_comb begin
    assert (gold_init_busy == gate_init_busy);
    if (written == 7'(GROUPS) && !gold_init_busy) assert (gold_rd_state == gate_rd_state);

    // invariants that make the step inductive
    assert (gold_calc_valid == gate_calc_valid);
    assert (gold_calc_group == gate_calc_group);
    assert (gold_group == gate_group);
    assert (gold_fetch_valid == gate_fetch_valid);
    assert (gold_table_sel == gate_table_sel);
    assert (gold_qp == gate_qp);
    assert (gold_calc_mn == gate_calc_mn);
    assert (written <= 7'(GROUPS));
    if (gold_calc_valid) assert (7'(gold_calc_group) == written && written < 7'(GROUPS));
    if (gold_fetch_valid) assert (7'(gold_group) == written + 7'(gold_calc_valid) && gold_group < 6'(GROUPS));
  end

  // every group written since the start agrees in both copies
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned LOW = GROUP_BITS * g;
    localparam int unsigned WIDTH = (LOW + GROUP_BITS > CTX_BITS) ? CTX_BITS - LOW : GROUP_BITS;
    always_comb begin
      if (written > 7'(g)) assert (gold_ctx[LOW+:WIDTH] == gate_ctx[LOW+:WIDTH]);
    end
  end

endmodule
