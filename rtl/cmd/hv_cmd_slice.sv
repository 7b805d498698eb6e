module hv_cmd_slice
  import hv_pkg::*;
  import hv_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // picture control
    input  logic                   pic_slice_clear,
    input  logic                   pic_slice_stage_en,
    input  logic                   pic_slice_offer_en,
    input  logic [     ADDR_W-1:0] pic_slice_bs_addr,
    input  logic [     ADDR_W-1:0] pic_slice_bs_end,
    input  logic [SLICE_NUM_W-1:0] pic_slice_last_num,
    input  logic                   pic_slice_whole,
    output logic                   slice_pic_axi_error,

    // entries of the picture in flight
    input  logic         fetch_pic_slice_valid,
    input  slice_entry_t fetch_pic_slice,
    output logic         pic_fetch_slice_pop,

    // parse stage
    output logic       cmd_vld_slice_valid,
    input  logic       vld_cmd_slice_ready,
    output slice_cmd_t cmd_vld_slice,
    output logic       cmd_mvp_slice_valid,
    output slice_cmd_t cmd_mvp_slice,

    // reference table loader
    output logic              slice_ref_start_valid,
    output logic [ADDR_W-1:0] slice_ref_start_addr,
    output logic [SLOT_W-1:0] slice_ref_start_slot,
    output logic              slice_ref_start_weights,
    input  logic              pic_slice_weighted_pred,
    input  logic [       1:0] pic_slice_bipred_idc,
    input  logic              ref_slice_busy,
    input  logic              ref_slice_done_valid,
    input  logic              ref_slice_done_error,

    input logic              vld_cmd_slot_free_valid,
    input logic [SLOT_W-1:0] vld_cmd_slot_free,
    input logic              dbf_cmd_slot_free_valid,
    input logic [SLOT_W-1:0] dbf_cmd_slot_free
);

  slice_entry_t entry;
  logic [30:0] slice_word;
  slice_type_e entry_type;
  logic entry_error;

  logic stage_valid_q;
  slice_cfg_t stage_q;
  logic stage_move;
  logic [SLICE_NUM_W-1:0] slice_num_q;

  logic load_valid_q;
  logic load_wait_q;
  slice_cmd_t load_q;
  logic load_move;
  logic table_needed;

  logic out_valid_q;
  slice_cmd_t out_q;
  logic [NUM_SLOTS-1:0] busy_q;
  logic [NUM_SLOTS-1:0] slot_freed;
  logic slot_found;
  logic [SLOT_W-1:0] slot_sel;

  // entry checks, the one entry of a jpeg or mpeg-2 picture is an i slice from macroblock 0
  always_comb begin
    entry = fetch_pic_slice;
    slice_word = entry.slice_word;
    if (pic_slice_whole) begin
      slice_word[1:0] = SLICE_I;
      entry.first_mb  = '0;
    end
    entry_type = slice_type_e'(slice_word[1:0]);
    entry_error = entry.axi_error || (slice_word[1:0] == 2'd3) ||
        (entry.data_addr < pic_slice_bs_addr) || (entry.end_addr > pic_slice_bs_end) ||
        (entry.end_addr <= entry.data_addr);
  end

  // lowest free slot
  always_comb begin
    slot_found = 1'b0;
    slot_sel   = '0;
    for (int i = NUM_SLOTS - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        slot_found = 1'b1;
        slot_sel   = SLOT_W'(i);
      end
    end
  end

  // a p or b slice claims its slot first and is offered once its table is written
  assign table_needed = !stage_q.entry_error && (stage_q.slice_type != SLICE_I);
  assign load_move = load_valid_q && !load_wait_q && (!out_valid_q || vld_cmd_slice_ready);
  assign stage_move = stage_valid_q && pic_slice_offer_en && slot_found &&
      (!load_valid_q || load_move) && !(table_needed && ref_slice_busy);
  assign pic_fetch_slice_pop = pic_slice_stage_en && !pic_slice_clear && fetch_pic_slice_valid &&
      (!stage_valid_q || stage_move);

  // staged entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_q <= '0;
      slice_num_q <= '0;
      slice_pic_axi_error <= 1'b0;
    end else if (pic_slice_clear) begin
      stage_valid_q <= 1'b0;
      slice_num_q <= '0;
      slice_pic_axi_error <= 1'b0;
    end else begin
      if (pic_fetch_slice_pop) begin
        stage_valid_q <= 1'b1;
        slice_num_q <= slice_num_q + 1'b1;
        stage_q <= '{
            slice_num: slice_num_q,
            last: slice_num_q == pic_slice_last_num,
            entry_error: entry_error,
            first_mb: entry.first_mb,
            data_addr: entry.data_addr,
            data_bit: entry.data_bit,
            end_addr: entry.end_addr,
            slice_type: entry_type,
            slice_qp: slice_word[7:2],
            cabac_init_idc: slice_word[9:8],
            num_ref_l0_minus1: slice_word[14:10],
            num_ref_l1_minus1: slice_word[19:15],
            direct_spatial: slice_word[20],
            deblock_idc: slice_word[22:21],
            alpha_offset_div2: slice_word[26:23],
            beta_offset_div2: slice_word[30:27],
            ref_table: entry.ref_table
        };
        if (entry.axi_error) slice_pic_axi_error <= 1'b1;
      end else if (stage_move) begin
        stage_valid_q <= 1'b0;
      end
      if (ref_slice_done_valid && ref_slice_done_error) slice_pic_axi_error <= 1'b1;
    end
  end

  // slot claimed, table loading
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      load_wait_q <= 1'b0;
      load_q <= '0;
    end else if (pic_slice_clear) begin
      load_valid_q <= 1'b0;
      load_wait_q  <= 1'b0;
    end else if (stage_move) begin
      load_valid_q <= 1'b1;
      load_wait_q <= table_needed;
      load_q <= '{slot: slot_sel, cfg: stage_q};
    end else begin
      if (load_move) load_valid_q <= 1'b0;
      if (ref_slice_done_valid) begin
        load_wait_q <= 1'b0;
        load_q.cfg.entry_error <= load_q.cfg.entry_error || ref_slice_done_error;
      end
    end
  end

  assign slice_ref_start_valid = stage_move && table_needed;
  assign slice_ref_start_addr = {stage_q.ref_table[ADDR_W-1:4], 4'h0};
  assign slice_ref_start_slot = slot_sel;
  assign slice_ref_start_weights = (stage_q.slice_type == SLICE_P) ? pic_slice_weighted_pred :
      (pic_slice_bipred_idc == 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_mvp_slice_valid <= 1'b0;
      cmd_mvp_slice <= '0;
    end else begin
      cmd_mvp_slice_valid <= stage_move && !pic_slice_clear;
      if (stage_move) cmd_mvp_slice <= '{slot: slot_sel, cfg: stage_q};
    end
  end

  // offered slice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else if (pic_slice_clear) begin
      out_valid_q <= 1'b0;
    end else if (load_move) begin
      out_valid_q <= 1'b1;
      out_q <= load_q;
    end else if (vld_cmd_slice_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign cmd_vld_slice_valid = out_valid_q;
  assign cmd_vld_slice = out_q;

  // slot ownership
  always_comb begin
    slot_freed = '0;
    if (vld_cmd_slot_free_valid) slot_freed[vld_cmd_slot_free] = 1'b1;
    if (dbf_cmd_slot_free_valid) slot_freed[dbf_cmd_slot_free] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else if (pic_slice_clear) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_q & ~slot_freed;
      if (stage_move) busy_q[slot_sel] <= 1'b1;
    end
  end

endmodule
