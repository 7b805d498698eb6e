package hv_cmd_pkg;

  import hv_pkg::*;

  // ring and completion sizes
  localparam int unsigned RING_IDX_W = 12;
  localparam int unsigned RING_SIZE_W = 13;
  localparam int unsigned RING_BASE_W = ADDR_W - 8;
  localparam int unsigned CPL_DEPTH = 8;
  localparam int unsigned CPL_PTR_W = 3;
  localparam int unsigned CPL_COUNT_W = 4;
  localparam int unsigned N_DPB_W = 5;
  localparam int unsigned DPB_BYTES_W = 27;

  // prefetch buffers
  localparam int unsigned DESC_KEEP_WORDS = 32;
  localparam int unsigned DESC_KEEP_BEATS = DESC_KEEP_WORDS / 4;
  localparam int unsigned TBL_WORDS = 56;
  localparam int unsigned TBL_BEATS = TBL_WORDS / 4;
  localparam int unsigned QUANT_WORDS = 64;
  localparam int unsigned HUFF_WORDS = 512;
  localparam int unsigned JPEG_TBL_WORDS = QUANT_WORDS + HUFF_WORDS;
  localparam int unsigned QUANT_BEATS = QUANT_WORDS / 4;
  localparam int unsigned M2_QUANT_WORDS = 32;
  localparam int unsigned M2_QUANT_BEATS = M2_QUANT_WORDS / 4;
  localparam int unsigned HUFF_BEATS = HUFF_WORDS / 4;
  localparam int unsigned TBL_BUF_BEATS = JPEG_TBL_WORDS / 4;
  localparam int unsigned TBL_PTR_W = $clog2(TBL_BUF_BEATS + 2);
  localparam int unsigned BANK_ENTRIES = 4;
  localparam int unsigned BANK_BEATS = 2 * BANK_ENTRIES;
  localparam int unsigned SLICE_BEATS_W = SLICE_NUM_W + 1;

  // reference tables, words 0 to 415 hold everything a unit keeps
  localparam int unsigned REF_WORDS = 416;
  localparam int unsigned REF_BEATS = REF_WORDS / 4;
  localparam int unsigned REF_LIST_BEATS = 32;
  localparam int unsigned REF_WEIGHT_BEATS = 64;
  localparam int unsigned REF_TAIL_BEATS = REF_BEATS - REF_LIST_BEATS - REF_WEIGHT_BEATS;
  localparam int unsigned REF_BUF_BEATS = 2 * MAX_BURST_BEATS;

  // memory request kinds
  typedef enum logic [1:0] {
    REQ_DESC  = 2'd0,
    REQ_TABLE = 2'd1,
    REQ_SLICE = 2'd2,
    REQ_REF   = 2'd3
  } req_kind_e;

  typedef struct packed {
    req_kind_e kind;
    logic      bank;
  } req_tag_t;

  // software fields of one stream
  typedef struct packed {
    std_e                   standard;
    out_fmt_e               out_fmt;
    logic                   interlaced;
    logic [N_DPB_W-1:0]     n_dpb;
    logic [MB_DIM_W-1:0]    width_mbs;
    logic [MB_DIM_W-1:0]    height_mbs;
    logic [MB_ADDR_W-1:0]   size_mbs;
    logic [DPB_BYTES_W-1:0] dpb_bytes;
    logic [RING_BASE_W-1:0] ring_base;
    logic [RING_SIZE_W-1:0] ring_size;
    logic [RING_IDX_W-1:0]  tail;
  } stream_sw_t;

  // completion record
  typedef struct packed {
    logic [MB_ADDR_W-1:0] mbs;
    logic [MB_ADDR_W-1:0] concealed;
    status_e              code;
  } cpl_info_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    cpl_info_t        info;
  } cpl_rec_t;

  // slice list entry as fetched
  typedef struct packed {
    logic [ADDR_W-1:0]    data_addr;
    logic [2:0]           data_bit;
    logic [ADDR_W-1:0]    end_addr;
    logic [MB_ADDR_W-1:0] first_mb;
    logic [30:0]          slice_word;
    logic [ADDR_W-1:0]    ref_table;
    logic                 axi_error;
  } slice_entry_t;

  // first half of an entry, held until its second beat
  typedef struct packed {
    logic [ADDR_W-1:0] data_addr;
    logic [2:0]        data_bit;
    logic [ADDR_W-1:0] end_addr;
    logic              axi_error;
  } slice_half_t;

  // prefetched picture, validated
  typedef struct packed {
    logic [STREAM_W-1:0]    stream;
    logic [RING_IDX_W-1:0]  entry;
    status_e                status;
    std_e                   standard;
    pic_struct_e            structure;
    chroma_fmt_e            chroma;
    logic                   interlaced;
    logic                   is_reference;
    logic                   cabac;
    logic                   transform_8x8_mode;
    logic                   constrained_intra_pred;
    logic                   weighted_pred;
    logic [1:0]             weighted_bipred_idc;
    logic                   direct_8x8_inference;
    logic signed [4:0]      cb_qp_offset;
    logic signed [4:0]      cr_qp_offset;
    logic [MB_DIM_W-1:0]    width_mbs;
    logic [MB_DIM_W-1:0]    height_mbs;
    logic [MB_ADDR_W-1:0]   pic_mbs;
    logic [DPB_IDX_W-1:0]   target_dpb;
    logic                   conceal_ref_valid;
    logic [DPB_IDX_W-1:0]   conceal_ref_dpb;
    logic                   col_valid;
    logic [DPB_IDX_W-1:0]   col_dpb;
    logic                   col_bottom;
    logic signed [31:0]     poc;
    logic signed [31:0]     field_poc_delta;
    logic [N_DPB_W-1:0]     n_dpb;
    out_fmt_e               out_fmt;
    logic [ADDR_W-1:0]      out_luma;
    logic [ADDR_W-1:0]      out_chroma;
    logic [15:0]            out_pitch;
    logic [PIX_DIM_W-1:0]   crop_x;
    logic [PIX_DIM_W-1:0]   crop_y;
    logic [PIX_DIM_W-1:0]   crop_width;
    logic [PIX_DIM_W-1:0]   crop_height;
    logic [ADDR_W-1:0]      bs_addr;
    logic [31:0]            bs_len;
    logic [ADDR_W-1:0]      slice_list;
    logic [SLICE_NUM_W-1:0] slice_count;
    logic [ADDR_W-1:0]      scaling;
    logic [ADDR_W-1:0]      quant;
    logic [ADDR_W-1:0]      huff;
    jpeg_cfg_t              jpeg;
    mpeg2_cfg_t             mpeg2;
  } next_pic_t;

endpackage
