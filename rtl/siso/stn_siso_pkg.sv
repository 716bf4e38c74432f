// Metric arithmetic, stage records and trellis helpers of the SISO engines.
package stn_siso_pkg;

  import stn_pkg::*;

  // WIDTHS AND SIZES
  localparam int unsigned SYS_W = 8;  // systematic plus a-priori, limited to SYS_APR_MAX
  localparam int unsigned DIFF_W = LE_W + 1;  // exact difference of two extrinsic sums
  localparam int unsigned PROD_W = LE_W + SCALE_W + 1;  // scaled extrinsic before rounding
  localparam int unsigned POS_W = $clog2(WIN_LEN);
  localparam int unsigned BUF_DEPTH = 2 * WIN_LEN;  // two window halves
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned BOUNDARY_DEPTH = 2 * WIN_MAX;  // both decoders
  localparam int unsigned BOUNDARY_ADDR_W = $clog2(BOUNDARY_DEPTH);
  localparam int unsigned METRIC_VEC_W = STATES * MET_W;
  localparam int unsigned BRANCHES = 4;  // {u, p}
  localparam int signed METRIC_SPREAD_MAX = 511;

  typedef logic [MET_W-1:0] metric_t;
  typedef logic signed [LE_W-1:0] ext_sum_t;
  typedef logic signed [DIFF_W-1:0] ext_diff_t;

  // STAGE RECORD
  // Kept per stage from the forward pass to the backward pass
  typedef struct packed {
    logic                    decided;  // decided flag read with the a-priori
    logic                    hard;     // decision read with the a-priori
    logic signed [CH_W-1:0]  parity;
    logic signed [SYS_W-1:0] sys_apr;  // G = sat(Ls + La, 88)
  } stage_t;

  localparam int unsigned STAGE_W = $bits(stage_t);

  // BRANCH METRICS OF ONE STAGE
  // Both tables are indexed by {u, p}. A state is always entered, or left, by
  // one branch of each complementary pair, so diff[{u, p}] is the metric of
  // branch {u, p} minus that of branch {!u, !p}.
  typedef struct packed {
    logic [BRANCHES-1:0][MET_W-1:0] gamma;
    logic [BRANCHES-1:0][MET_W-1:0] diff;
  } branch_t;

  // MODULAR METRICS
  function automatic metric_t mod_max(input metric_t x, input metric_t y);
    metric_t difference;
    difference = x - y;
    return difference[MET_W-1] ? y : x;
  endfunction

  function automatic metric_t mod_max8(input metric_vec_t v);
    metric_t low;
    metric_t high;
    low  = mod_max(mod_max(v[0], v[1]), mod_max(v[2], v[3]));
    high = mod_max(mod_max(v[4], v[5]), mod_max(v[6], v[7]));
    return mod_max(low, high);
  endfunction

  // Every metric minus the modular maximum must lie in [-511, 0]
  function automatic logic metric_spread_ok(input metric_vec_t v);
    metric_t top;
    metric_t relative;
    logic ok;
    top = mod_max8(v);
    ok  = 1'b1;
    for (int s = 0; s < STATES; s++) begin
      relative = v[s] - top;
      if (relative != '0 && (!relative[MET_W-1] || relative == {1'b1, {(MET_W - 1) {1'b0}}})) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // A stored alpha read as signed 10 bits lies in [-511, 0] and has a zero
  function automatic logic alpha_normalized(input metric_vec_t v);
    logic has_zero;
    logic in_range;
    has_zero = 1'b0;
    in_range = 1'b1;
    for (int s = 0; s < STATES; s++) begin
      has_zero = has_zero || (v[s] == '0);
      in_range = in_range && (int'($signed(v[s])) >= -METRIC_SPREAD_MAX) &&
          (int'($signed(v[s])) <= 0);
    end
    return has_zero && in_range;
  endfunction

  // A vector the backward unit reads lies in [-511, 0]. Early state decision
  // may hold every state, the zero included, at the floor or below.
  function automatic logic alpha_in_range(input metric_vec_t v);
    logic in_range;
    in_range = 1'b1;
    for (int s = 0; s < STATES; s++) begin
      in_range = in_range && (int'($signed(v[s])) >= -METRIC_SPREAD_MAX) &&
          (int'($signed(v[s])) <= 0);
    end
    return in_range;
  endfunction

  // JACOBIAN CORRECTION
  // round(4 ln(1 + exp(-|d| / 4))) at 1/4 nat
  function automatic logic [1:0] correction(input ext_diff_t d);
    if (d == 0) begin
      return 2'd3;
    end else if (d >= -3 && d <= 3) begin
      return 2'd2;
    end else if (d >= -8 && d <= 8) begin
      return 2'd1;
    end else begin
      return 2'd0;
    end
  endfunction

  // TRELLIS
  // State s = 4*r1 + 2*r2 + r3, feedback a = u ^ r2 ^ r3, parity p = a ^ r1 ^ r3

  // {u, p} of the branch from state 2*(next & 3) into next
  function automatic logic [1:0] enter_branch(input logic [STATE_W-1:0] next);
    return {next[2] ^ next[0], next[2] ^ next[1]};
  endfunction

  // Parity of the u = 0 branch leaving a state, from its bits r1 and r2
  function automatic logic leave_parity(input logic [1:0] r1_r2);
    return r1_r2[1] ^ r1_r2[0];
  endfunction

  function automatic logic [STATE_W-1:0] next_state(input logic [STATE_W-1:0] s, input logic u);
    return {u ^ s[1] ^ s[0], s[2:1]};
  endfunction

endpackage
