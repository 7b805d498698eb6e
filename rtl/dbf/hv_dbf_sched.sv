module hv_dbf_sched (
    input  logic [5:0] slot,
    output logic [1:0] comp,
    output logic       horizontal,
    output logic [1:0] edge_idx,
    output logic [1:0] seg,
    output logic       pass
);

  localparam logic [1:0] COMP_LUMA = 2'd0;
  localparam logic [1:0] COMP_CB = 2'd1;
  localparam logic [1:0] COMP_CR = 2'd2;

  // per direction the order is luma edge 0, Cb 0, Cr 0, luma 1, Cb 1, Cr 1, luma 2, luma 3.
  // Horizontal edge 0 has a second pass for the other field of a frame macroblock under a
  // field pair, and its segments are issued only then.
  always_comb begin
    logic [4:0] pos;
    horizontal = (slot >= 6'd24);
    pos = horizontal ? 5'(slot - 6'd24) : slot[4:0];
    pass = 1'b0;
    if (!horizontal) begin
      if (pos < 5'd4) begin
        comp = COMP_LUMA;
        edge_idx = 2'd0;
        seg = pos[1:0];
      end else if (pos < 5'd6) begin
        comp = COMP_CB;
        edge_idx = 2'd0;
        seg = {1'b0, pos[0]};
      end else if (pos < 5'd8) begin
        comp = COMP_CR;
        edge_idx = 2'd0;
        seg = {1'b0, pos[0]};
      end else if (pos < 5'd12) begin
        comp = COMP_LUMA;
        edge_idx = 2'd1;
        seg = pos[1:0];
      end else if (pos < 5'd14) begin
        comp = COMP_CB;
        edge_idx = 2'd1;
        seg = {1'b0, pos[0]};
      end else if (pos < 5'd16) begin
        comp = COMP_CR;
        edge_idx = 2'd1;
        seg = {1'b0, pos[0]};
      end else begin
        comp = COMP_LUMA;
        edge_idx = (pos < 5'd20) ? 2'd2 : 2'd3;
        seg = pos[1:0];
      end
    end else if (pos < 5'd8) begin
      comp = COMP_LUMA;
      edge_idx = 2'd0;
      seg = pos[1:0];
      pass = pos[2];
    end else if (pos < 5'd12) begin
      comp = COMP_CB;
      edge_idx = 2'd0;
      seg = {1'b0, pos[0]};
      pass = pos[1];
    end else if (pos < 5'd16) begin
      comp = COMP_CR;
      edge_idx = 2'd0;
      seg = {1'b0, pos[0]};
      pass = pos[1];
    end else if (pos < 5'd20) begin
      comp = COMP_LUMA;
      edge_idx = 2'd1;
      seg = pos[1:0];
    end else if (pos < 5'd22) begin
      comp = COMP_CB;
      edge_idx = 2'd1;
      seg = {1'b0, pos[0]};
    end else if (pos < 5'd24) begin
      comp = COMP_CR;
      edge_idx = 2'd1;
      seg = {1'b0, pos[0]};
    end else begin
      comp = COMP_LUMA;
      edge_idx = (pos < 5'd28) ? 2'd2 : 2'd3;
      seg = pos[1:0];
    end
  end

endmodule
