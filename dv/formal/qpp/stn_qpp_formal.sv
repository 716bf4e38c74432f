// Formal harness that runs stn_qpp from reset through one sequence of each lane set at a small K.
module stn_qpp_formal
  import stn_pkg::K_W;
  import stn_pkg::QPP_F_W;
  import stn_pkg::WIN_LEN;
#(
    parameter int unsigned K = 40,
    parameter int unsigned F1 = 3,
    parameter int unsigned F2 = 10,
    parameter bit ANY_PAIR = 1'b0,  // f1 and f2 free, limited to pairs that pass stn_qpp_check
    parameter int unsigned DEPTH = 140  // steps of the bounded run, as in the task
) (
    input logic               i_clk,
    input logic [QPP_F_W-1:0] i_f1,
    input logic [QPP_F_W-1:0] i_f2
);

  localparam int unsigned LANES = 4;
  localparam int unsigned SEG_LEN = K / LANES;
  localparam int unsigned ROW_BITS = 11;
  localparam int unsigned COUNT_W = 8;

  // Reference interleaver of the fixed pair, evaluated directly at elaboration
  typedef int unsigned position_table_t[K];

  function automatic position_table_t qpp_table();
    position_table_t positions;
    for (int unsigned i = 0; i < K; i++) begin
      positions[i] = (F1 * i + F2 * i * i) % K;
    end
    return positions;
  endfunction

  localparam position_table_t PI = qpp_table();

  // The backward check assumes one window per segment
  if (SEG_LEN > WIN_LEN || DEPTH >= (1 << COUNT_W)) begin : g_harness_limits
    $error("harness needs K <= 128 and a depth below 256");
  end

  // Initial values are allowed here because the harness is never synthesized
  logic [COUNT_W-1:0] cycle_r = '0;
  logic [QPP_F_W-1:0] f1_r;
  logic [QPP_F_W-1:0] f2_r;
  logic rst_n;
  logic setup;
  logic running_r = 1'b0;
  logic start;
  logic step;
  logic shown_r = 1'b0;
  logic [COUNT_W-1:0] stage_r = '0;
  logic [K-1:0] fwd_seen_r = '0;
  logic [K-1:0] bwd_seen_r = '0;

  logic setup_done;
  logic [ROW_BITS-1:0] fwd_row;
  logic [ROW_BITS-1:0] fwd_row_nat;
  logic [LANES-1:0][1:0] fwd_bank;
  logic [ROW_BITS-1:0] bwd_row;
  logic [LANES-1:0][1:0] bwd_bank;
  logic collision;
  logic check_done;
  logic check_valid;

  // SEQUENCE
  assign rst_n = cycle_r != '0;
  assign setup = cycle_r == COUNT_W'(1);
  assign start = rst_n && setup_done;
  assign step  = running_r && stage_r < COUNT_W'(SEG_LEN - 1);

  always_ff @(posedge i_clk) begin
    if (cycle_r != '1) begin
      cycle_r <= cycle_r + 1'b1;
    end
    if (cycle_r == '0) begin
      f1_r <= ANY_PAIR ? i_f1 : QPP_F_W'(F1);
      f2_r <= ANY_PAIR ? i_f2 : QPP_F_W'(F2);
    end
    if (start) begin
      running_r <= 1'b1;
    end
    shown_r <= start || step;
    if (shown_r) begin
      stage_r <= stage_r + 1'b1;
    end
  end

  stn_qpp #(
      .LANES(LANES)
  ) u_qpp (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_setup      (setup),
      .i_k          (K_W'(K)),
      .i_f1         (f1_r),
      .i_f2         (f2_r),
      .o_setup_done (setup_done),
      .i_interleave (1'b1),
      .i_fwd_start  (start),
      .i_fwd_step   (step),
      .o_fwd_row    (fwd_row),
      .o_fwd_row_nat(fwd_row_nat),
      .o_fwd_bank   (fwd_bank),
      .i_bwd_start  (start),
      .i_bwd_step   (step),
      .o_bwd_row    (bwd_row),
      .o_bwd_bank   (bwd_bank),
      .o_collision  (collision)
  );

  stn_qpp_check u_check (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_start(setup),
      .i_k    (K_W'(K)),
      .i_f1   (f1_r),
      .i_f2   (f2_r),
      .o_done (check_done),
      .o_valid(check_valid)
  );

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (ANY_PAIR && cycle_r != '0) begin
      assume (f1_r != '0 && 32'(f1_r) < K && 32'(f2_r) < K);
    end
    if (ANY_PAIR && rst_n && check_done) begin
      assume (check_valid);
    end
    if (!ANY_PAIR && rst_n && check_done) begin
      assert (check_valid);
    end

    if (shown_r) begin
      assert (!collision);
      assert (32'(fwd_row_nat) == 32'(stage_r));
      for (int unsigned t = 0; t < LANES; t++) begin
        for (int unsigned u = t + 1; u < LANES; u++) begin
          assert (fwd_bank[t] != fwd_bank[u]);
          assert (bwd_bank[t] != bwd_bank[u]);
        end
        assert (32'(fwd_row) < SEG_LEN && 32'(bwd_row) < SEG_LEN);
        if (!ANY_PAIR) begin
          assert (32'(fwd_bank[t]) * SEG_LEN + 32'(fwd_row) == PI[t*SEG_LEN+32'(stage_r)]);
          assert (32'(bwd_bank[t]) * SEG_LEN + 32'(bwd_row) ==
                  PI[t*SEG_LEN+SEG_LEN-1-32'(stage_r)]);
        end
        assert (!fwd_seen_r[32'(fwd_bank[t])*SEG_LEN+32'(fwd_row)]);
        assert (!bwd_seen_r[32'(bwd_bank[t])*SEG_LEN+32'(bwd_row)]);
        fwd_seen_r[32'(fwd_bank[t])*SEG_LEN+32'(fwd_row)] <= 1'b1;
        bwd_seen_r[32'(bwd_bank[t])*SEG_LEN+32'(bwd_row)] <= 1'b1;
      end
    end

    // Every position once after W stages, and the run is long enough to get there
    if (stage_r == COUNT_W'(SEG_LEN)) begin
      assert (&fwd_seen_r);
      assert (&bwd_seen_r);
    end
    if (cycle_r == COUNT_W'(DEPTH - 1)) begin
      assert (stage_r == COUNT_W'(SEG_LEN));
    end
  end

endmodule
