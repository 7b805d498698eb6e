// assertions sample the reset synchronously through disable iff, which is harmless
/* verilator lint_off SYNCASYNCNET */
module hv_dbf_chk
  import hv_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cmd_eng_clear,
    input logic                    ipred_dbf_mb_valid,
    input logic                    dbf_ipred_mb_ready,
    // only the field and bottom flags of the record are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input mb_rec_t                 ipred_dbf_mb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    dbf_nbr_flt_wr_valid,
    input logic                    nbr_dbf_flt_wr_ready,
    input nbr_flt_t                dbf_nbr_flt_wr,
    input logic                    dbf_nbr_flt_up_ready,
    input logic                    dbf_mif_wr_req_valid,
    input logic                    mif_dbf_wr_req_ready,
    input mem_req_t                dbf_mif_wr_req,
    input logic                    dbf_mif_wr_data_valid,
    input logic                    mif_dbf_wr_data_ready,
    input mem_wdata_t              dbf_mif_wr_data,
    input logic                    dbf_cmd_pic_done,
    input logic                    patch_valid,
    input logic                    snap_ready,
    // only the standard, the structure and the plane addresses are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input pic_cfg_t                cmd_pic_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    tile_valid,
    input logic       [ADDR_W-1:0] tile_addr
);

  localparam int unsigned OWED_W = 12;

  logic [OWED_W-1:0] beats_owed;
  logic req_fire;
  logic data_fire;
  logic [8:0] req_end_beat;
  logic field_pic;
  // only the slot parity bit of each offset is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] luma_offset;
  logic [6:0] chroma_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tile_parity;
  logic mbaff_pic;
  logic expect_bottom;
  logic pair_field;
  logic jpeg_pic;
  logic mpeg2_pic;

  assign req_fire = dbf_mif_wr_req_valid && mif_dbf_wr_req_ready;
  assign data_fire = dbf_mif_wr_data_valid && mif_dbf_wr_data_ready;
  assign req_end_beat = {1'b0, dbf_mif_wr_req.addr[11:4]} + {1'b0, dbf_mif_wr_req.len};

  // parity of the tile row slot being written, the chroma plane lying above the luma plane
  assign field_pic = (cmd_pic_cfg.structure == PIC_TOP) || (cmd_pic_cfg.structure == PIC_BOTTOM);
  assign luma_offset = tile_addr[7:0] - cmd_pic_cfg.target.luma[7:0];
  assign chroma_offset = tile_addr[6:0] - cmd_pic_cfg.target.chroma[6:0];
  assign tile_parity = (tile_addr >= cmd_pic_cfg.target.chroma) ? chroma_offset[6] : luma_offset[7];

  assign jpeg_pic = (cmd_pic_cfg.standard == STD_JPEG);
  assign mpeg2_pic = (cmd_pic_cfg.standard == STD_MPEG2);

  // MBAFF records come as top and bottom of one pair
  assign mbaff_pic = (cmd_pic_cfg.structure == PIC_MBAFF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_bottom <= 1'b0;
      pair_field <= 1'b0;
    end else if (cmd_eng_clear) begin
      expect_bottom <= 1'b0;
      pair_field <= 1'b0;
    end else if (ipred_dbf_mb_valid && dbf_ipred_mb_ready) begin
      expect_bottom <= mbaff_pic && !expect_bottom;
      pair_field <= ipred_dbf_mb.info.field;
    end
  end

  // beats of accepted requests not yet sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_owed <= '0;
    end else if (cmd_eng_clear) begin
      beats_owed <= '0;
    end else begin
      beats_owed <= beats_owed + (req_fire ? OWED_W'(dbf_mif_wr_req.len) + OWED_W'(1) : '0) - OWED_W'(data_fire);
    end
  end

  // handshakes hold their payload until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      dbf_mif_wr_req_valid && !mif_dbf_wr_req_ready |=> dbf_mif_wr_req_valid && $stable(
      dbf_mif_wr_req
  ));
  a_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      dbf_mif_wr_data_valid && !mif_dbf_wr_data_ready |=> dbf_mif_wr_data_valid && $stable(
      dbf_mif_wr_data
  ));
  a_record_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      dbf_nbr_flt_wr_valid && !nbr_dbf_flt_wr_ready |=> dbf_nbr_flt_wr_valid && $stable(
      dbf_nbr_flt_wr
  ));

  // write client rules
  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbf_mif_wr_req_valid |-> dbf_mif_wr_req.addr[3:0] == 4'd0);
  a_req_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbf_mif_wr_req_valid |-> dbf_mif_wr_req.len < LEN_W'(MAX_BURST_BEATS));
  a_req_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbf_mif_wr_req_valid |-> req_end_beat < 9'd256);
  a_data_after_req :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      dbf_mif_wr_data_valid |-> beats_owed != '0);
  a_data_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      beats_owed != '0 |-> dbf_mif_wr_data_valid);

  // a field picture writes only the row slots of its own parity
  a_field_slots :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      tile_valid && field_pic && cmd_pic_cfg.interlaced |->
      tile_parity == (cmd_pic_cfg.structure == PIC_BOTTOM));

  // every H.264 record of a field picture is a field macroblock, and no record of a frame
  // picture is. MPEG-2 records leave the flag clear.
  a_field_record :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      ipred_dbf_mb_valid && field_pic && !mpeg2_pic |-> ipred_dbf_mb.info.field);
  a_frame_record :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      ipred_dbf_mb_valid && (cmd_pic_cfg.structure == PIC_FRAME) |-> !ipred_dbf_mb.info.field);

  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      ipred_dbf_mb_valid && mbaff_pic |-> (ipred_dbf_mb.info.bottom == expect_bottom) &&
      (!expect_bottom || (ipred_dbf_mb.info.field == pair_field)));

  // a JPEG picture has no row scratch and no DPB buffer
  a_jpeg_no_bundle :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      jpeg_pic |-> !dbf_nbr_flt_up_ready);
  a_jpeg_no_record :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      jpeg_pic |-> !dbf_nbr_flt_wr_valid);
  a_jpeg_no_tile :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear) jpeg_pic |-> !tile_valid);

  // an MPEG-2 picture is not filtered and keeps no filtered row
  a_mpeg2_no_bundle :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      mpeg2_pic |-> !dbf_nbr_flt_up_ready);
  a_mpeg2_no_record :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      mpeg2_pic |-> !dbf_nbr_flt_wr_valid);

  // pulses
  a_pic_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dbf_cmd_pic_done |=> !dbf_cmd_pic_done);

  // the left-edge patch only meets a held snapshot
  a_patch_held :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_eng_clear)
      patch_valid |-> !snap_ready);


endmodule

bind hv_dbf hv_dbf_chk u_hv_dbf_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cmd_eng_clear        (cmd_eng_clear),
    .ipred_dbf_mb_valid   (ipred_dbf_mb_valid),
    .dbf_ipred_mb_ready   (dbf_ipred_mb_ready),
    .ipred_dbf_mb         (ipred_dbf_mb),
    .dbf_nbr_flt_wr_valid (dbf_nbr_flt_wr_valid),
    .nbr_dbf_flt_wr_ready (nbr_dbf_flt_wr_ready),
    .dbf_nbr_flt_wr       (dbf_nbr_flt_wr),
    .dbf_nbr_flt_up_ready (dbf_nbr_flt_up_ready),
    .dbf_mif_wr_req_valid (dbf_mif_wr_req_valid),
    .mif_dbf_wr_req_ready (mif_dbf_wr_req_ready),
    .dbf_mif_wr_req       (dbf_mif_wr_req),
    .dbf_mif_wr_data_valid(dbf_mif_wr_data_valid),
    .mif_dbf_wr_data_ready(mif_dbf_wr_data_ready),
    .dbf_mif_wr_data      (dbf_mif_wr_data),
    .dbf_cmd_pic_done     (dbf_cmd_pic_done),
    .patch_valid          (patch_valid),
    .snap_ready           (snap_ready),
    .cmd_pic_cfg          (cmd_pic_cfg),
    .tile_valid           (tile_valid),
    .tile_addr            (tile_addr)
);
/* verilator lint_on SYNCASYNCNET */
