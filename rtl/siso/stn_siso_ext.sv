// Extrinsic unit of a SISO engine: max-star trees, scaling and hard decision.
module stn_siso_ext
  import stn_pkg::*;
  import stn_siso_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_log_map,
    input  logic        [SCALE_W-1:0] i_scale,
    input  logic                      i_first_job,
    input  logic                      i_valid,
    input  logic                      i_last,
    input  metric_vec_t               i_alpha,      // alpha_k
    input  metric_vec_t               i_beta,       // beta_{k+1}
    input  stage_t                    i_stage,
    input  logic                      i_bit_valid,  // own decided bit of the stage
    input  logic                      i_bit,
    output logic                      o_valid,
    output logic                      o_last,
    output siso_out_t                 o_out
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned HALVES = 2;  // trees of four states
  localparam int signed SCALE_ROUND = 8;
  localparam int unsigned SCALE_SHIFT = 4;

  // Exact max-star of two extrinsic sums
  function automatic ext_sum_t maxs(input ext_sum_t x, input ext_sum_t y, input logic log_map);
    ext_diff_t difference;
    ext_sum_t  larger;
    difference = DIFF_W'(x) - DIFF_W'(y);
    larger = difference[DIFF_W-1] ? y : x;
    return larger + (log_map ? $signed(LE_W'(correction(difference))) : ext_sum_t'(0));
  endfunction

  function automatic logic signed [EXT_W-1:0] sat_ext(input logic signed [PROD_W-1:0] x);
    if (x > PROD_W'(EXT_MAX)) begin
      return EXT_W'(EXT_MAX);
    end else if (x < -PROD_W'(EXT_MAX)) begin
      return EXT_W'(-EXT_MAX);
    end else begin
      return EXT_W'(x);
    end
  endfunction

  // VALID PIPELINE
  logic [DEPTH-1:0] valid_r;
  logic [DEPTH-1:0] last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
      last_r  <= '0;
    end else begin
      valid_r <= {valid_r[DEPTH-2:0], i_valid};
      last_r  <= {last_r[DEPTH-2:0], i_valid && i_last};
    end
  end

  // STAGE DATA
  stage_t stage_r[1:3];
  logic bit_valid_r[1:3];
  logic bit_r[1:3];

  always_ff @(posedge i_clk) begin
    stage_r[1] <= i_stage;
    stage_r[2] <= stage_r[1];
    stage_r[3] <= stage_r[2];
    bit_valid_r[1] <= i_bit_valid;
    bit_valid_r[2] <= bit_valid_r[1];
    bit_valid_r[3] <= bit_valid_r[2];
    bit_r[1] <= i_bit;
    bit_r[2] <= bit_r[1];
    bit_r[3] <= bit_r[2];
  end

  // SUMS PER STATE AND INPUT
  // Beta is taken relative to state 0 before it joins the sum
  metric_vec_t relative;
  ext_sum_t parity_term[2][STATES];
  ext_sum_t lambda[2][STATES];
  ext_sum_t lambda_r[2][STATES];

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      relative[s] = i_beta[s] - i_beta[0];
    end
    for (int s = 0; s < STATES; s++) begin
      for (int u = 0; u < 2; u++) begin
        parity_term[u][s] = (leave_parity(2'(s >> 1)) ^ u[0]) ? '0 : LE_W'(i_stage.parity);
        lambda[u][s] = LE_W'($signed(i_alpha[s])) + parity_term[u][s] +
            LE_W'($signed(relative[next_state(STATE_W'(s), u[0])]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lambda_r <= lambda;
  end

  // MAX-STAR TREES
  ext_sum_t pair  [2] [2*HALVES];
  ext_sum_t half  [2] [  HALVES];
  ext_sum_t half_r[2] [  HALVES];
  ext_sum_t total [2];
  ext_sum_t le;
  ext_sum_t le_r;

  always_comb begin
    for (int u = 0; u < 2; u++) begin
      for (int i = 0; i < 2 * HALVES; i++) begin
        pair[u][i] = maxs(lambda_r[u][2*i], lambda_r[u][2*i+1], i_log_map);
      end
      for (int i = 0; i < HALVES; i++) begin
        half[u][i] = maxs(pair[u][2*i], pair[u][2*i+1], i_log_map);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    half_r <= half;
  end

  always_comb begin
    for (int u = 0; u < 2; u++) begin
      total[u] = maxs(half_r[u][0], half_r[u][1], i_log_map);
    end
    le = total[0] - total[1];
  end

  always_ff @(posedge i_clk) begin
    le_r <= le;
  end

  // SCALING AND DECISION
  logic signed [SCALE_W:0] scale_factor;
  logic signed [PROD_W-1:0] product;
  logic signed [PROD_W-1:0] scaled;
  ext_diff_t decision_sum;
  logic computed_hard;
  logic flagged;
  logic flagged_hard;
  logic hard;
  siso_out_t out_r;

  assign scale_factor = $signed({1'b0, i_scale});
  assign product = PROD_W'(le_r) * PROD_W'(scale_factor);
  assign scaled = (product + PROD_W'(SCALE_ROUND)) >>> SCALE_SHIFT;
  assign decision_sum = DIFF_W'(stage_r[3].sys_apr) + DIFF_W'(le_r);
  assign computed_hard = decision_sum[DIFF_W-1];

  // Own decided bit first, then a flagged word read, then the computed word.
  // A flagged word is rebuilt from its hard bit, which is how every flagged
  // word is written.
  assign flagged = bit_valid_r[3] || stage_r[3].decided;
  assign flagged_hard = bit_valid_r[3] ? bit_r[3] : stage_r[3].hard;
  assign hard = flagged ? flagged_hard : computed_hard;

  always_ff @(posedge i_clk) begin
    if (flagged) begin
      out_r.extrinsic <= flagged_hard ? EXT_W'(-EXT_MAX) : EXT_W'(EXT_MAX);
    end else begin
      out_r.extrinsic <= i_log_map ? sat_ext(PROD_W'(le_r)) : sat_ext(scaled);
    end
    out_r.hard    <= hard;
    out_r.decided <= flagged;
    out_r.changed <= i_first_job || (hard != stage_r[3].hard);
  end

  assign o_valid = valid_r[DEPTH-1];
  assign o_last  = last_r[DEPTH-1];
  assign o_out   = out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int signed LE_BOUND = 1605;  // 542 + 9 - (-1054)

  a_le_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[1] |-> (int'(le) >= -LE_BOUND) && (int'(le) <= LE_BOUND));

  a_out_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (int'(o_out.extrinsic) >= -EXT_MAX));

  a_decided_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && o_out.decided) |->
      (o_out.extrinsic == (o_out.hard ? EXT_W'(-EXT_MAX) : EXT_W'(EXT_MAX))));

  a_first_job_undecided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[2] && i_first_job) |-> !stage_r[3].decided);

  a_last_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_last |-> i_valid);
`endif

endmodule
