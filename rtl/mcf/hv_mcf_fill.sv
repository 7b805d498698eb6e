module hv_mcf_fill
  import hv_pkg::*;
  import hv_mcf_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic                         clear,
    input  logic                         step_valid,
    output logic                         step_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t                        step,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [ FILL_PTR_W-1:0] fill_ticket,
    output logic       [ FILL_PTR_W-1:0] fill_done,
    output logic                         mcf_mif_rd_req_valid,
    input  logic                         mif_mcf_rd_req_ready,
    output mem_req_t                     mcf_mif_rd_req,
    input  logic                         mif_mcf_rd_rsp_valid,
    // beats are counted here, so last is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rdata_t                   mif_mcf_rd_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         ram_wr_valid,
    output logic       [     BANK_W-1:0] ram_wr_bank,
    output logic       [BANK_ADDR_W-1:0] ram_wr_addr,
    output logic       [     DATA_W-1:0] ram_wr_data,
    output logic                         ram_wr_error,
    output logic                         ram_wr_drop,
    output logic       [           31:0] bytes_read,
    output logic       [           31:0] bursts,
    output logic                         busy
);

  localparam int unsigned INDEX_W = $clog2(FILL_DEPTH);
  localparam int unsigned DROP_W = $clog2(FILL_DEPTH + 1);

  // open run of the column being walked
  logic                   run_valid;
  fill_t                  run;
  logic  [           3:0] run_end;
  logic  [           1:0] run_m_off;

  // queue pointers of written, requested, returning and written-back runs
  fill_t                  queue      [FILL_DEPTH];
  logic  [FILL_PTR_W-1:0] wr_ptr;
  logic  [FILL_PTR_W-1:0] req_ptr;
  logic  [FILL_PTR_W-1:0] ret_ptr;
  logic  [FILL_PTR_W-1:0] done_ptr;
  logic  [FILL_PTR_W-1:0] used;
  logic  [           3:0] beat;
  logic  [    DROP_W-1:0] drop_count;

  assign used = wr_ptr - ret_ptr;
  assign step_ready = (used <= FILL_PTR_W'(FILL_DEPTH - FILL_PUSH_MAX));
  assign fill_done = done_ptr;
  assign busy = (wr_ptr != done_ptr) || run_valid;

  // merge the missing rows of consecutive lines of one macroblock
  logic                    step_take;
  fill_t                   next_run;
  logic                    next_run_valid;
  logic  [            3:0] next_run_end;
  logic  [            1:0] next_run_m_off;
  fill_t                   push_data      [FILL_PUSH_MAX];
  logic  [FILL_PUSH_W-1:0] push_count;

  assign step_take = step_valid && step_ready;

  // A step can close the open run, its first line's run and its second line's run, so up to
  // three bursts are queued in one cycle.
  always_comb begin
    next_run = run;
    next_run_valid = run_valid;
    next_run_end = run_end;
    next_run_m_off = run_m_off;
    push_count = '0;
    for (int p = 0; p < FILL_PUSH_MAX; p++) push_data[p] = run;

    for (int l = 0; l < STEP_LINES; l++) begin
      logic [3:0] seg_first;
      logic [3:0] seg_last;
      seg_first = {step.line[l].k, step.line[l].miss_first};
      seg_last  = {step.line[l].k, step.line[l].miss_last};
      if (step.line[l].miss) begin
        if (next_run_valid && (step.line[l].m_off == next_run_m_off) &&
            (seg_first == next_run_end + 1'b1)) begin
          next_run.beats_m1 = seg_last - next_run.slot;
          next_run.ways[step.line[l].k] = step.line[l].way;
        end else begin
          if (next_run_valid) begin
            push_data[push_count] = next_run;
            push_count = push_count + 1'b1;
          end
          next_run = '0;
          next_run.addr = step.line[l].mb_addr | ADDR_W'({seg_first, 4'b0});
          next_run.beats_m1 = seg_last - seg_first;
          next_run.slot = seg_first;
          next_run.bank = step.bank;
          next_run.base_row = step.line[l].base_row;
          next_run.hash = step.hash;
          next_run.ways[step.line[l].k] = step.line[l].way;
          next_run_valid = 1'b1;
          next_run_m_off = step.line[l].m_off;
        end
        next_run_end = seg_last;
      end
    end

    if (step.last_in_col && next_run_valid) begin
      push_data[push_count] = next_run;
      push_count = push_count + 1'b1;
    end
    if (!step_take) push_count = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid <= 1'b0;
    end else if (flush) begin
      run_valid <= 1'b0;
    end else if (step_take) begin
      run_valid <= next_run_valid && !step.last_in_col;
    end
  end

  always_ff @(posedge clk) begin
    if (step_take) begin
      run <= next_run;
      run_m_off <= next_run_m_off;
      run_end <= next_run_end;
    end
  end

  // a command may read once the write pointer after its own fills is done
  assign fill_ticket = wr_ptr + FILL_PTR_W'(push_count);

  always_ff @(posedge clk) begin
    for (int p = 0; p < FILL_PUSH_MAX; p++) begin
      if (push_count > FILL_PUSH_W'(p)) queue[INDEX_W'(wr_ptr+FILL_PTR_W'(p))] <= push_data[p];
    end
  end

  // requests, registered
  logic  req_load;
  /* verilator lint_off UNUSEDSIGNAL */
  fill_t req_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_entry = queue[INDEX_W'(req_ptr)];
  assign req_load  = (!mcf_mif_rd_req_valid || mif_mcf_rd_req_ready) && (req_ptr != wr_ptr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcf_mif_rd_req_valid <= 1'b0;
      mcf_mif_rd_req <= '0;
      bytes_read <= '0;
      bursts <= '0;
    end else if (clear) begin
      mcf_mif_rd_req_valid <= 1'b0;
      bytes_read <= '0;
      bursts <= '0;
    end else begin
      if (req_load) begin
        mcf_mif_rd_req_valid <= 1'b1;
        mcf_mif_rd_req.addr  <= req_entry.addr;
        mcf_mif_rd_req.len   <= LEN_W'(req_entry.beats_m1);
      end else if (mif_mcf_rd_req_ready) begin
        mcf_mif_rd_req_valid <= 1'b0;
      end
      if (mcf_mif_rd_req_valid && mif_mcf_rd_req_ready) begin
        bytes_read <= bytes_read + 32'({mcf_mif_rd_req.len, 4'b0}) + 32'(BEAT_BYTES);
        bursts <= bursts + 1'b1;
      end
    end
  end

  // returning beats to the line rows their run was allocated to
  /* verilator lint_off UNUSEDSIGNAL */
  fill_t       ret_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [3:0] ret_slot;
  logic  [1:0] ret_line;
  logic        ret_last;

  assign ret_entry = queue[INDEX_W'(ret_ptr)];
  assign ret_slot  = ret_entry.slot + beat;
  assign ret_line  = ret_slot[3:2];
  assign ret_last  = (beat == ret_entry.beats_m1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_valid <= 1'b0;
      ram_wr_drop <= 1'b0;
      beat <= '0;
    end else if (clear) begin
      ram_wr_valid <= 1'b0;
      beat <= '0;
    end else begin
      ram_wr_valid <= mif_mcf_rd_rsp_valid;
      ram_wr_drop  <= (drop_count != '0) || flush;
      if (mif_mcf_rd_rsp_valid) begin
        beat <= ret_last ? '0 : beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mif_mcf_rd_rsp_valid) begin
      ram_wr_bank <= ret_entry.bank;
      ram_wr_addr <= {
        (ret_entry.base_row | SET_ROW_W'(ret_line)) ^ ret_entry.hash,
        ret_entry.ways[ret_line],
        ret_slot[1:0]
      };
      ram_wr_data <= mif_mcf_rd_rsp.data;
      ram_wr_error <= mif_mcf_rd_rsp.error;
    end
  end

  // a picture start drops runs not yet requested, and the data of those in flight
  logic [FILL_PTR_W-1:0] req_ptr_next;
  logic [FILL_PTR_W-1:0] ret_ptr_next;
  logic                  ret_step;
  logic                  wb_step;

  assign req_ptr_next = req_ptr + FILL_PTR_W'(req_load);
  assign ret_step = mif_mcf_rd_rsp_valid && ret_last;
  assign ret_ptr_next = ret_ptr + FILL_PTR_W'(ret_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      req_ptr <= '0;
      ret_ptr <= '0;
      done_ptr <= '0;
      wb_step <= 1'b0;
      drop_count <= '0;
    end else if (clear) begin
      wr_ptr <= '0;
      req_ptr <= '0;
      ret_ptr <= '0;
      done_ptr <= '0;
      wb_step <= 1'b0;
      drop_count <= '0;
    end else begin
      req_ptr <= req_ptr_next;
      ret_ptr <= ret_ptr_next;
      wb_step <= ret_step;
      if (wb_step) done_ptr <= done_ptr + 1'b1;
      if (flush) begin
        wr_ptr <= req_ptr_next;
        drop_count <= DROP_W'(req_ptr_next - ret_ptr_next);
      end else begin
        wr_ptr <= wr_ptr + FILL_PTR_W'(push_count);
        if (ret_step && drop_count != '0) drop_count <= drop_count - 1'b1;
      end
    end
  end

endmodule
