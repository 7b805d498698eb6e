module hv_mif_fence
  import hv_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  fence_cfg_t               cfg,
    input  logic                     advance,
    input  logic       [ ADDR_W-1:0] addr_s2,
    input  logic       [   ADDR_W:0] end_s2,
    output logic       [NUM_DPB+1:0] hit_s3
);

  localparam int unsigned NUM_RANGES = NUM_DPB + 2;

  logic [   NUM_DPB-1:0][ADDR_W:0] dpb_end_q;
  logic [NUM_RANGES-1:0]           hit_s2;

  // buffer ends lag a configuration change by a cycle, which is harmless
  // because the configuration changes only while no write is in flight
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_DPB; i++) begin
      dpb_end_q[i] <= {1'b0, cfg.dpb_base[i]} + {1'b0, cfg.dpb_size};
    end
  end

  // the burst must lie wholly inside one range
  always_comb begin
    for (int i = 0; i < NUM_DPB; i++) begin
      hit_s2[i] = cfg.dpb_valid[i] && (addr_s2 >= cfg.dpb_base[i]) && (end_s2 <= dpb_end_q[i]);
    end
    hit_s2[NUM_DPB] = cfg.out_valid && (addr_s2 >= cfg.out_luma_base)
        && (end_s2 <= {1'b0, cfg.out_luma_end});
    hit_s2[NUM_DPB+1] = cfg.out_valid && (addr_s2 >= cfg.out_chroma_base)
        && (end_s2 <= {1'b0, cfg.out_chroma_end});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s3 <= '0;
    end else if (advance) begin
      hit_s3 <= hit_s2;
    end
  end

endmodule
