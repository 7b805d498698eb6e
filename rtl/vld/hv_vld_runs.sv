module hv_vld_runs
  import hv_pkg::*;
(
    input logic [3:0] zeros_left,
    input logic [4:0] runs_left,
    input logic       second_room,

    input logic [63:0] window,
    input logic [VIEW_ZERO_OFFSETS-1:0][4:0] zeros,

    output logic [5:0] code_bits,
    output logic       batch_all,
    output logic [4:0] zero_runs,
    output logic       run_valid,
    output logic [3:0] run_value,
    output logic [4:0] run_skip,
    output logic       second_take,
    output logic [3:0] second_value
);

  localparam int unsigned HEAD_ONES = 16;

  // a zero run is coded 1, 11 or 111 by the zeros left and keeps that count
  logic [1:0] run_size;

  always_comb begin
    if (zeros_left <= 4'd2) begin
      run_size = 2'd1;
    end else if (zeros_left <= 4'd6) begin
      run_size = 2'd2;
    end else begin
      run_size = 2'd3;
    end
  end

  // leading ones of the head as a thermometer
  logic [HEAD_ONES:0] ones_to;

  always_comb begin
    logic all_ones;
    all_ones   = 1'b1;
    ones_to[0] = 1'b1;
    for (int count = 1; count <= HEAD_ONES; count++) begin
      all_ones = all_ones && window[64-count];
      ones_to[count] = all_ones;
    end
  end

  // every remaining run is zero
  logic [5:0] batch_bits;

  assign batch_bits = 6'(runs_left) * 6'(run_size);
  assign batch_all  = (batch_bits <= 6'(HEAD_ONES)) && ones_to[batch_bits[4:0]];

  // a run code behind every whole number of zero runs the head can hold, picked by the count
  // of zero runs actually there
  logic [HEAD_ONES:0] runs_are;
  logic [HEAD_ONES:0][4:0] offset_at;
  logic [HEAD_ONES:0] valid_at;
  logic [HEAD_ONES:0][3:0] len_at;
  logic [HEAD_ONES:0][3:0] value_at;
  logic [HEAD_ONES:0][5:0] bits_at;
  logic [HEAD_ONES:0][4:0] skip_at;

  always_comb begin
    for (int count = 0; count <= HEAD_ONES; count++) begin
      int next;
      offset_at[count] = (count * run_size <= HEAD_ONES) ? 5'(count * run_size) : '0;
      next = (count + 1) * run_size;
      if (count * run_size > HEAD_ONES) begin
        runs_are[count] = 1'b0;
      end else if (next > HEAD_ONES) begin
        runs_are[count] = ones_to[offset_at[count]];
      end else begin
        runs_are[count] = ones_to[offset_at[count]] && !ones_to[next];
      end
    end
  end

  for (genvar count = 0; count <= HEAD_ONES; count++) begin : g_run
    hv_vld_run_before u_run_before (
        .zeros_left(zeros_left),
        .head_zeros(zeros[offset_at[count]]),
        .head      (window[63-offset_at[count]-:3]),
        .code_valid(valid_at[count]),
        .code_len  (len_at[count]),
        .run_before(value_at[count])
    );

    assign skip_at[count] = 5'(count) + {1'b0, value_at[count]};

    assign bits_at[count] = {1'b0, offset_at[count]}
        + (valid_at[count] ? {2'b00, len_at[count]} : 6'd1);
  end

  logic [5:0] batched_bits;

  always_comb begin
    zero_runs = '0;
    run_valid = 1'b0;
    run_value = '0;
    run_skip = '0;
    batched_bits = '0;
    for (int count = 0; count <= HEAD_ONES; count++) begin
      if (runs_are[count]) begin
        zero_runs = zero_runs | 5'(count);
        run_valid = run_valid | valid_at[count];
        run_value = run_value | value_at[count];
        run_skip = run_skip | skip_at[count];
        batched_bits = batched_bits | bits_at[count];
      end
    end
    if (batch_all) begin
      zero_runs = runs_left;
    end
  end

  // a second run code behind a first one that is not a zero run, while at most six zeros are
  // left, so both codes are three bits at most
  logic [2:0] second_head;
  logic [3:0] second_zeros_left;
  logic second_valid;
  logic [3:0] second_len;

  always_comb begin
    unique case (len_at[0])
      4'd1: second_head = window[62:60];
      4'd2: second_head = window[61:59];
      default: second_head = window[60:58];
    endcase
    second_zeros_left = zeros_left - value_at[0];
  end

  hv_vld_run_before u_second_run (
      .zeros_left(second_zeros_left),
      .head_zeros(5'd0),
      .head      (second_head),
      .code_valid(second_valid),
      .code_len  (second_len),
      .run_before(second_value)
  );

  assign second_take = (zeros_left <= 4'd6) && runs_are[0] && valid_at[0]
      && (value_at[0] < zeros_left)
      && second_room && second_valid && (second_value < second_zeros_left);

  always_comb begin
    if (batch_all) begin
      code_bits = batch_bits;
    end else if (second_take) begin
      code_bits = {2'b00, len_at[0]} + {2'b00, second_len};
    end else begin
      code_bits = batched_bits;
    end
  end

endmodule
