module hv_cabac
  import hv_pkg::*;
  import hv_cabac_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic cmd_eng_clear,
    output logic cabac_idle,

    input  logic         slice_abort,
    input  logic         slice_valid,
    output logic         slice_ready,
    input  cabac_slice_t slice,
    output logic         slice_done,
    output logic         slice_clean,
    output logic         slice_error,

    input  logic            bsf_cabac_view_valid,
    input  bsf_view_t       bsf_cabac_view,
    output logic            cabac_bsf_consume_valid,
    output logic      [5:0] cabac_bsf_consume_bits,

    input  logic       mb_valid,
    output logic       mb_ready,
    input  cabac_nbr_t mb_nbr,

    output logic      cabac_coef_valid,
    input  logic      coef_cabac_ready,
    output coef_blk_t cabac_coef,
    output logic      cabac_mb_valid,
    input  logic      mb_cabac_ready,
    output cabac_mb_t cabac_mb
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_INIT,
    ST_DECODE,
    ST_DRAIN
  } state_e;

  state_e state;
  cabac_slice_t cfg;
  logic clear;
  logic init_start;
  logic init_busy;
  logic init_seen;
  logic slice_go;
  logic mb_error;
  logic slice_end;
  logic drain_start;
  logic drain_busy;
  logic drain_clean;

  assign slice_ready = (state == ST_IDLE);
  assign clear = cmd_eng_clear || slice_abort || (slice_valid && slice_ready);
  assign init_start = slice_valid && slice_ready;
  assign slice_go = (state == ST_INIT) && init_seen && !init_busy;
  assign drain_start = slice_end;
  assign cabac_idle = (state == ST_IDLE);

  // slice sequence: context initialisation, macroblocks, then the check of the data after the end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      cfg <= '0;
      init_seen <= 1'b0;
      slice_done <= 1'b0;
      slice_clean <= 1'b0;
      slice_error <= 1'b0;
    end else if (cmd_eng_clear || slice_abort) begin
      state <= ST_IDLE;
      init_seen <= 1'b0;
      slice_done <= 1'b0;
      slice_error <= 1'b0;
    end else begin
      slice_done  <= 1'b0;
      slice_error <= 1'b0;
      unique case (state)
        ST_IDLE: begin
          if (slice_valid) begin
            cfg <= slice;
            init_seen <= 1'b0;
            state <= ST_INIT;
          end
        end
        ST_INIT: begin
          init_seen <= 1'b1;
          if (slice_go) state <= ST_DECODE;
        end
        ST_DECODE: begin
          if (mb_error) begin
            slice_error <= 1'b1;
            state <= ST_IDLE;
          end else if (slice_end) begin
            state <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (init_seen && !drain_busy) begin
            slice_done <= 1'b1;
            slice_clean <= drain_clean;
            state <= ST_IDLE;
          end
          init_seen <= 1'b1;
        end
        default: begin
        end
      endcase
      if (slice_end) init_seen <= 1'b0;
    end
  end

  // bit buffer
  logic bits_ready;
  logic [HEAD_W-1:0] bits_head;
  logic [2:0] bits_pos;
  logic bits_used_valid;
  logic [USED_W-1:0] bits_used;
  logic overrun;

  hv_cabac_bits u_bits (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .view_valid   (bsf_cabac_view_valid),
      .view         (bsf_cabac_view),
      .consume_valid(cabac_bsf_consume_valid),
      .consume_bits (cabac_bsf_consume_bits),
      .ready        (bits_ready),
      .head         (bits_head),
      .bit_pos      (bits_pos),
      .used_valid   (bits_used_valid),
      .used_bits    (bits_used),
      .overrun      (overrun),
      .drain_start  (drain_start),
      .drain_busy   (drain_busy),
      .drain_clean  (drain_clean)
  );

  // contexts
  logic [1:0][CTX_W-1:0] ctx_rd_idx;
  ctx_state_t [1:0] ctx_rd_state;
  logic ctx_wr_valid;
  logic [CTX_W-1:0] ctx_wr_idx;
  ctx_state_t ctx_wr_state;

  hv_cabac_ctx u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear && !init_start),
      .init_start     (init_start),
      .init_slice_type(slice.slice_type),
      .init_idc       (slice.cabac_init_idc),
      .init_qp        (slice.slice_qp),
      .init_busy      (init_busy),
      .rd_idx         (ctx_rd_idx),
      .rd_state       (ctx_rd_state),
      .wr_valid       (ctx_wr_valid),
      .wr_idx         (ctx_wr_idx),
      .wr_state       (ctx_wr_state)
  );

  // arithmetic decoder
  bin_req_t [1:0] next_req;
  logic step;
  logic bin_valid;
  logic bin;
  logic [7:0] raw;
  bin_kind_e cur_kind;

  hv_cabac_engine u_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear || mb_error),
      .next_req       (next_req),
      .step           (step),
      .bin_valid      (bin_valid),
      .bin            (bin),
      .raw            (raw),
      .cur_kind       (cur_kind),
      .ctx_rd_idx     (ctx_rd_idx),
      .ctx_rd_state   (ctx_rd_state),
      .ctx_wr_valid   (ctx_wr_valid),
      .ctx_wr_idx     (ctx_wr_idx),
      .ctx_wr_state   (ctx_wr_state),
      .bits_ready     (bits_ready),
      .bits_head      (bits_head),
      .bits_pos       (bits_pos),
      .bits_used_valid(bits_used_valid),
      .bits_used      (bits_used)
  );

  // residual blocks
  logic job_valid;
  res_job_t job;
  logic res_busy;
  bin_req_t [1:0] res_req;
  logic res_done;
  logic res_coded;
  logic res_error;
  logic [63:0][COEF_W-1:0] res_levels;

  hv_cabac_res u_res (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear || mb_error),
      .job_valid(job_valid),
      .job      (job),
      .busy     (res_busy),
      .next_req (res_req),
      .step     (step),
      .bin_valid(bin_valid),
      .bin      (bin),
      .done     (res_done),
      .coded    (res_coded),
      .error    (res_error),
      .levels   (res_levels)
  );

  // macroblock layer
  logic blk_valid;
  logic blk_ready;
  coef_blk_t blk;
  logic rec_valid;
  logic rec_ready;

  hv_cabac_mb u_mb (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .slice_go  (slice_go),
      .slice     (cfg),
      .mb_valid  (mb_valid),
      .mb_ready  (mb_ready),
      .mb_nbr    (mb_nbr),
      .next_req  (next_req),
      .step      (step),
      .bin_valid (bin_valid),
      .bin       (bin),
      .raw       (raw),
      .job_valid (job_valid),
      .job       (job),
      .res_busy  (res_busy),
      .res_req   (res_req),
      .res_done  (res_done),
      .res_coded (res_coded),
      .res_error (res_error),
      .res_levels(res_levels),
      .blk_valid (blk_valid),
      .blk_ready (blk_ready),
      .blk       (blk),
      .rec_valid (rec_valid),
      .rec_ready (rec_ready),
      .rec       (cabac_mb),
      .overrun   (overrun),
      .mb_error  (mb_error),
      .slice_end (slice_end)
  );

  // blocks leave through a FIFO so that the ready of hv_itq stays out of the bin loop, and the
  // record waits until the FIFO is empty
  logic [1:0] coef_count;

  hv_fifo #(
      .WIDTH($bits(coef_blk_t)),
      .DEPTH(2)
  ) u_coef_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (blk_valid),
      .in_ready (blk_ready),
      .in_data  (blk),
      .out_valid(cabac_coef_valid),
      .out_ready(coef_cabac_ready),
      .out_data (cabac_coef),
      .count    (coef_count)
  );

  assign cabac_mb_valid = rec_valid && (coef_count == '0);
  assign rec_ready = mb_cabac_ready && (coef_count == '0);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_kind;
  assign unused_kind = ^cur_kind;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
