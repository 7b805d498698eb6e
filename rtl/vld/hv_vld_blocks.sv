module hv_vld_blocks
  import hv_pkg::*;
  import hv_vld_pkg::*;
(
    input mb_kind_e                     kind,
    input logic                         transform_8x8,
    input logic                         mono,
    input logic     [              3:0] cbp_luma,
    input logic     [              1:0] cbp_chroma,
    input logic                         bank,
    input logic     [NUM_COEF_BLKS-1:0] blocks_left,
    input logic     [              4:0] job_slot,

    output logic     [NUM_COEF_BLKS-1:0] blocks_coded,
    output logic     [NUM_COEF_BLKS-1:0] blocks_after,
    output logic     [              4:0] first_slot,
    output logic     [              4:0] next_slot,
    output res_job_t                     job
);

  // residual blocks in syntax order, slot 0 luma DC, 1-16 luma, 17-18 chroma DC, 19-26 chroma AC
  always_comb begin
    blocks_coded = '0;
    blocks_coded[0] = (kind == MB_I16X16);
    for (int quad = 0; quad < 4; quad++) begin
      blocks_coded[1+4*quad+:4] = {4{cbp_luma[quad]}};
    end
    if (!mono) begin
      blocks_coded[17+:2] = {2{cbp_chroma != 2'd0}};
      blocks_coded[19+:8] = {8{cbp_chroma == 2'd2}};
    end
    blocks_after = blocks_left & ~(NUM_COEF_BLKS'(1) << job_slot);
    first_slot = '0;
    next_slot = '0;
    for (int slot = NUM_COEF_BLKS - 1; slot >= 0; slot--) begin
      if (blocks_coded[slot]) first_slot = 5'(slot);
      if (blocks_after[slot]) next_slot = 5'(slot);
    end
  end

  // block index, scan and coefficient range of a slot
  always_comb begin
    job = '0;
    job.bank = bank;
    job.max_coeff = 5'd16;
    if (job_slot == 5'd0) begin
      job.blk  = BLK_IDX_W'(BLK_LUMA_DC);
      job.scan = SCAN_4X4;
    end else if (job_slot <= 5'd16) begin
      job.blk = job_slot - 1'b1;
      if (transform_8x8) begin
        job.scan = SCAN_8X8;
        job.blk  = {job_slot - 1'b1} & 5'b11100;
        job.sub  = 2'(job_slot - 1'b1);
      end else if (kind == MB_I16X16) begin
        job.scan = SCAN_4X4;
        job.max_coeff = 5'd15;
        job.start = 1'b1;
      end else begin
        job.scan = SCAN_4X4;
      end
    end else if (job_slot <= 5'd18) begin
      job.blk = job_slot;
      job.scan = SCAN_2X2;
      job.max_coeff = 5'd4;
    end else begin
      job.blk = job_slot;
      job.scan = SCAN_4X4;
      job.max_coeff = 5'd15;
      job.start = 1'b1;
    end
  end

endmodule
