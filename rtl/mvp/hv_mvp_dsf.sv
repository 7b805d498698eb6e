module hv_mvp_dsf (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               in_valid,
    input  logic signed [31:0] in_poc_cur,
    input  logic signed [31:0] in_poc_l0,
    input  logic signed [31:0] in_poc_l1,
    input  logic               in_long_term,
    output logic               out_valid,
    output logic               out_unscaled,
    output logic signed [10:0] out_dsf
);

  localparam int unsigned STAGES = 4;

  logic [STAGES-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else if (clear) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[STAGES-1];

  function automatic logic signed [7:0] clip_poc(input logic signed [32:0] value);
    if (value > 33'sd127) begin
      return 8'sd127;
    end
    if (value < -33'sd128) begin
      return -8'sd128;
    end
    return value[7:0];
  endfunction

  // poc distances
  logic signed [32:0] td_wide_s1;
  logic signed [32:0] tb_wide_s1;
  logic               long_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      td_wide_s1 <= 33'(in_poc_l1) - 33'(in_poc_l0);
      tb_wide_s1 <= 33'(in_poc_cur) - 33'(in_poc_l0);
      long_s1 <= in_long_term;
    end
  end

  // reciprocal of td
  logic signed [ 7:0] td_s1;
  logic signed [15:0] tx_s1;
  logic signed [ 7:0] tb_s2;
  logic signed [15:0] tx_s2;
  logic               unscaled_s2;

  assign td_s1 = clip_poc(td_wide_s1);

  hv_mvp_recip u_recip (
      .td(td_s1),
      .tx(tx_s1)
  );

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      tb_s2 <= clip_poc(tb_wide_s1);
      tx_s2 <= tx_s1;
      unscaled_s2 <= long_s1 || (td_s1 == '0);
    end
  end

  // tb times tx
  logic signed [23:0] product_s3;
  logic               unscaled_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      product_s3  <= 24'(tb_s2) * 24'(tx_s2);
      unscaled_s3 <= unscaled_s2;
    end
  end

  // round and clip
  logic signed [23:0] rounded_s3;
  logic               unscaled_s4_q;
  logic signed [10:0] dsf_s4_q;

  assign rounded_s3 = (product_s3 + 24'sd32) >>> 6;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      unscaled_s4_q <= unscaled_s3;
      if (rounded_s3 > 24'sd1023) begin
        dsf_s4_q <= 11'sd1023;
      end else if (rounded_s3 < -24'sd1024) begin
        dsf_s4_q <= -11'sd1024;
      end else begin
        dsf_s4_q <= rounded_s3[10:0];
      end
    end
  end

  assign out_unscaled = unscaled_s4_q;
  assign out_dsf = dsf_s4_q;

endmodule
