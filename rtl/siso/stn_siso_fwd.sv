// Forward unit of a SISO engine: branch metrics, alpha recursion and normalization.
module stn_siso_fwd
  import stn_pkg::*;
  import stn_siso_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  logic        i_log_map,
    input  logic        i_first_job,
    input  logic        i_load,         // half-iteration start, takes i_start_alpha
    input  metric_vec_t i_start_alpha,
    input  logic        i_in_valid,
    input  logic        i_in_last,
    input  siso_in_t    i_in,
    output logic        o_rec_valid,
    output metric_vec_t o_rec_alpha,
    output metric_t     o_rec_norm,
    output stage_t      o_rec_stage,
    output logic        o_end_valid,
    output metric_vec_t o_end_alpha
);

  // The loop register holds the metrics without normalization. Every
  // comparison and the correction depend on modular differences only, so
  // n_k and the normalized alpha are formed after the loop with results
  // identical to a per-stage subtraction inside it.

  // INPUT REGISTER
  logic in_valid_r;
  logic in_last_r;
  logic signed [CH_W-1:0] systematic_r;
  logic signed [CH_W-1:0] parity_r;
  logic signed [EXT_W-1:0] apriori_r;
  logic hard_r;
  logic decided_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_valid_r <= 1'b0;
      in_last_r  <= 1'b0;
    end else begin
      in_valid_r <= i_in_valid;
      in_last_r  <= i_in_valid && i_in_last;
    end
  end

  // The first half-iteration of a job reads every extrinsic field as zero
  always_ff @(posedge i_clk) begin
    systematic_r <= i_in.systematic;
    parity_r     <= i_in.parity;
    apriori_r    <= i_first_job ? '0 : i_in.apriori;
    hard_r       <= i_first_job ? 1'b0 : i_in.hard;
    decided_r    <= i_first_job ? 1'b0 : i_in.decided;
  end

  // BRANCH METRICS
  localparam int unsigned RAW_SYS_W = EXT_W + 1;
  localparam logic signed [RAW_SYS_W-1:0] SYS_LIMIT = RAW_SYS_W'(SYS_APR_MAX);

  logic signed [RAW_SYS_W-1:0] sys_raw;
  logic signed [SYS_W-1:0] sys_apr;
  metric_t sys_metric;
  metric_t parity_metric;
  branch_t branch;
  logic bm_valid_r;
  logic bm_last_r;
  branch_t branch_r;
  stage_t stage_s2_r;

  assign sys_raw = RAW_SYS_W'(systematic_r) + RAW_SYS_W'(apriori_r);
  assign sys_apr = (sys_raw > SYS_LIMIT) ? SYS_W'(SYS_APR_MAX) :
      (sys_raw < -SYS_LIMIT) ? SYS_W'(-SYS_APR_MAX) : SYS_W'(sys_raw);
  assign sys_metric = MET_W'(sys_apr);
  assign parity_metric = MET_W'(parity_r);

  assign branch.gamma[0] = sys_metric + parity_metric;
  assign branch.gamma[1] = sys_metric;
  assign branch.gamma[2] = parity_metric;
  assign branch.gamma[3] = '0;
  assign branch.diff[0] = sys_metric + parity_metric;
  assign branch.diff[1] = sys_metric - parity_metric;
  assign branch.diff[2] = parity_metric - sys_metric;
  assign branch.diff[3] = -(sys_metric + parity_metric);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bm_valid_r <= 1'b0;
      bm_last_r  <= 1'b0;
    end else begin
      bm_valid_r <= in_valid_r;
      bm_last_r  <= in_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    branch_r   <= branch;
    stage_s2_r <= '{decided: decided_r, hard: hard_r, parity: parity_r, sys_apr: sys_apr};
  end

  // ALPHA RECURSION
  metric_vec_t metric_r;
  metric_vec_t metric_nxt;

  stn_siso_acs #(
      .BACKWARD(1'b0)
  ) u_acs (
      .i_clk    (i_clk),
      .i_check  (i_rst_n && bm_valid_r),
      .i_log_map(i_log_map),
      .i_metrics(metric_r),
      .i_branch (branch_r),
      .o_metrics(metric_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      metric_r <= i_start_alpha;
    end else if (bm_valid_r) begin
      metric_r <= metric_nxt;
    end
  end

  // METRIC STREAM
  // Element e of the stream is the loop register before stage e, for
  // e = 0 to W. The element after the last stage gives the segment-end alpha.
  logic stream_end_r;
  logic stream_valid;
  logic s3_valid_r;
  logic s3_last_r;
  logic s4_valid_r;
  logic s4_last_r;
  logic s5_record_r;
  logic s5_end_r;

  assign stream_valid = bm_valid_r || stream_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stream_end_r <= 1'b0;
      s3_valid_r   <= 1'b0;
      s3_last_r    <= 1'b0;
      s4_valid_r   <= 1'b0;
      s4_last_r    <= 1'b0;
      s5_record_r  <= 1'b0;
      s5_end_r     <= 1'b0;
    end else begin
      stream_end_r <= bm_valid_r && bm_last_r;
      s3_valid_r   <= stream_valid;
      s3_last_r    <= stream_end_r;
      s4_valid_r   <= s3_valid_r;
      s4_last_r    <= s3_last_r;
      s5_record_r  <= s4_valid_r && !s4_last_r;
      s5_end_r     <= s4_valid_r && s4_last_r;
    end
  end

  // NORMALIZATION
  metric_vec_t metric_s3_r;
  metric_t top_s3_r;
  metric_vec_t alpha_s4_r;
  metric_t top_s4_r;
  metric_vec_t alpha_s5_r;
  metric_t norm_s5_r;
  stage_t stage_s3_r;
  stage_t stage_s4_r;
  stage_t stage_s5_r;

  always_ff @(posedge i_clk) begin
    metric_s3_r <= metric_r;
    top_s3_r    <= mod_max8(metric_r);
    for (int s = 0; s < STATES; s++) begin
      alpha_s4_r[s] <= metric_s3_r[s] - top_s3_r;
    end
    top_s4_r   <= top_s3_r;

    // n_e = top_{e+1} - top_e, element e + 1 being one stage behind
    norm_s5_r  <= top_s3_r - top_s4_r;
    alpha_s5_r <= alpha_s4_r;

    stage_s3_r <= stage_s2_r;
    stage_s4_r <= stage_s3_r;
    stage_s5_r <= stage_s4_r;
  end

  // RECORD AND SEGMENT END
  assign o_rec_valid = s5_record_r;
  assign o_rec_alpha = alpha_s5_r;
  assign o_rec_norm  = norm_s5_r;
  assign o_rec_stage = stage_s5_r;
  assign o_end_valid = s5_end_r;
  assign o_end_alpha = alpha_s5_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_load_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> !(in_valid_r || bm_valid_r || stream_end_r));

  a_last_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_last |-> i_in_valid);

  logic stored_alpha_ok;
  logic start_alpha_ok;

  assign stored_alpha_ok = alpha_normalized(alpha_s5_r);
  assign start_alpha_ok  = metric_spread_ok(i_start_alpha);

  a_stored_alpha :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rec_valid || o_end_valid) |-> stored_alpha_ok);

  a_start_alpha :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> start_alpha_ok);
`endif

endmodule
