// QPP interleaver addresses for the segment lanes, by recursive additions.
module stn_qpp
  import stn_pkg::K_MAX;
  import stn_pkg::K_W;
  import stn_pkg::QPP_F_W;
  import stn_pkg::WIN_LEN;
  import stn_qpp_pkg::add_mod;
  import stn_qpp_pkg::sub_mod;
#(
    parameter int unsigned LANES = 4,
    localparam int unsigned ROW_BITS = $clog2(K_MAX / LANES),
    localparam int unsigned BANK_BITS = LANES > 1 ? $clog2(LANES) : 1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // SETUP
    input  logic                               i_setup,
    input  logic [     K_W-1:0]                i_k,
    input  logic [ QPP_F_W-1:0]                i_f1,
    input  logic [ QPP_F_W-1:0]                i_f2,
    output logic                               o_setup_done,
    // FORWARD LANES
    input  logic                               i_interleave,
    input  logic                               i_fwd_start,
    input  logic                               i_fwd_step,
    output logic [ROW_BITS-1:0]                o_fwd_row,
    output logic [ROW_BITS-1:0]                o_fwd_row_nat,
    output logic [   LANES-1:0][BANK_BITS-1:0] o_fwd_bank,
    // BACKWARD LANES
    input  logic                               i_bwd_start,
    input  logic                               i_bwd_step,
    output logic [ROW_BITS-1:0]                o_bwd_row,
    output logic [   LANES-1:0][BANK_BITS-1:0] o_bwd_bank,
    output logic                               o_collision
);

  localparam int unsigned WINDOW_BITS = $clog2(K_MAX / LANES / WIN_LEN);
  localparam int unsigned WIN_SHIFT = $clog2(WIN_LEN);
  localparam logic [ROW_BITS-1:0] WINDOW_LAST = ROW_BITS'(WIN_LEN - 1);
  localparam logic [ROW_BITS-1:0] NEXT_WINDOW_LAST = ROW_BITS'(2 * WIN_LEN - 1);

  // Where the next backward stage comes from
  typedef enum logic [1:0] {
    BWD_DOWN,     // one stage down inside the window
    BWD_ANCHOR,   // last stage of window 0
    BWD_RUNNING,  // last stage of a later full window
    BWD_END       // last stage of the segment
  } bwd_source_e;

  // Bank of an interleaved position, by comparison with the segment starts
  function automatic logic [BANK_BITS-1:0] bank_of(input logic [K_W-1:0] position,
                                                   input logic [LANES-1:0][K_W-1:0] base);
    logic [BANK_BITS-1:0] bank;
    bank = '0;
    for (int unsigned m = 1; m < LANES; m++) begin
      if (position >= base[m]) begin
        bank = BANK_BITS'(m);
      end
    end
    return bank;
  endfunction

  function automatic logic banks_collide(input logic [LANES-1:0][BANK_BITS-1:0] bank);
    logic collide;
    collide = 1'b0;
    for (int unsigned a = 0; a < LANES; a++) begin
      for (int unsigned b = a + 1; b < LANES; b++) begin
        collide |= bank[a] == bank[b];
      end
    end
    return collide;
  endfunction

  // SETUP
  logic                            setup_busy;
  logic [        K_W-1:0]          k;
  logic [        K_W-1:0]          seg_len;
  logic [WINDOW_BITS-1:0]          last_window;
  logic [      LANES-1:0][K_W-1:0] bank_base;
  logic [        K_W-1:0]          step2;
  logic [        K_W-1:0]          step64;
  logic [        K_W-1:0]          step2048;
  logic [      LANES-1:0][K_W-1:0] start_pi;
  logic [      LANES-1:0][K_W-1:0] start_g;
  logic [      LANES-1:0][K_W-1:0] anchor_pi;
  logic [      LANES-1:0][K_W-1:0] anchor_gdn;
  logic [      LANES-1:0][K_W-1:0] anchor_d;
  logic [      LANES-1:0][K_W-1:0] end_pi;
  logic [      LANES-1:0][K_W-1:0] end_gdn;
  logic [   ROW_BITS-1:0]          seg_last;

  stn_qpp_setup #(
      .LANES(LANES)
  ) u_setup (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_setup      (i_setup),
      .i_k          (i_k),
      .i_f1         (i_f1),
      .i_f2         (i_f2),
      .o_busy       (setup_busy),
      .o_done       (o_setup_done),
      .o_k          (k),
      .o_seg_len    (seg_len),
      .o_last_window(last_window),
      .o_bank_base  (bank_base),
      .o_step2      (step2),
      .o_step64     (step64),
      .o_step2048   (step2048),
      .o_fwd_pi     (start_pi),
      .o_fwd_g      (start_g),
      .o_anchor_pi  (anchor_pi),
      .o_anchor_gdn (anchor_gdn),
      .o_anchor_d   (anchor_d),
      .o_end_pi     (end_pi),
      .o_end_gdn    (end_gdn)
  );

  assign seg_last = ROW_BITS'(seg_len - 1'b1);

  // FORWARD LANES
  logic                               fwd_load;
  logic                               fwd_restart;
  logic                               fwd_interleave_r;
  logic                               fwd_interleave_nxt;
  logic [ROW_BITS-1:0]                fwd_stage_r;
  logic [ROW_BITS-1:0]                fwd_stage_nxt;
  logic [   LANES-1:0][      K_W-1:0] fwd_pi_r;
  logic [   LANES-1:0][      K_W-1:0] fwd_g_r;
  logic [   LANES-1:0][      K_W-1:0] fwd_pi_nxt;
  logic [   LANES-1:0][      K_W-1:0] fwd_g_nxt;
  logic [   LANES-1:0][BANK_BITS-1:0] fwd_bank_nxt;
  logic [   LANES-1:0][ ROW_BITS-1:0] fwd_lane_row;
  logic [ROW_BITS-1:0]                fwd_row_nxt;
  logic [ROW_BITS-1:0]                fwd_row_r;
  logic [ROW_BITS-1:0]                fwd_row_nat_r;
  logic [   LANES-1:0][BANK_BITS-1:0] fwd_bank_r;

  // A step from the last stage wraps around to stage 0
  assign fwd_load = i_fwd_start || i_fwd_step;
  assign fwd_restart = i_fwd_start || fwd_stage_r == seg_last;
  assign fwd_stage_nxt = fwd_restart ? '0 : fwd_stage_r + 1'b1;
  assign fwd_interleave_nxt = i_fwd_start ? i_interleave : fwd_interleave_r;

  for (genvar t = 0; t < LANES; t++) begin : g_fwd_lane
    logic [BANK_BITS-1:0] pi_bank;

    assign fwd_pi_nxt[t] = fwd_restart ? start_pi[t] : add_mod(fwd_pi_r[t], fwd_g_r[t], k);
    assign fwd_g_nxt[t] = fwd_restart ? start_g[t] : add_mod(fwd_g_r[t], step2, k);
    assign pi_bank = bank_of(fwd_pi_nxt[t], bank_base);
    assign fwd_bank_nxt[t] = fwd_interleave_nxt ? pi_bank : BANK_BITS'(t);
    assign fwd_lane_row[t] = ROW_BITS'(fwd_pi_nxt[t] - bank_base[pi_bank]);

    // The recursion sleeps in the first decoder
    always_ff @(posedge i_clk) begin
      if (fwd_load && fwd_interleave_nxt) begin
        fwd_pi_r[t] <= fwd_pi_nxt[t];
        fwd_g_r[t]  <= fwd_g_nxt[t];
      end
    end
  end

  assign fwd_row_nxt = fwd_interleave_nxt ? fwd_lane_row[0] : fwd_stage_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_interleave_r <= 1'b0;
      fwd_stage_r <= '0;
      fwd_row_r <= '0;
      fwd_row_nat_r <= '0;
      fwd_bank_r <= '0;
    end else if (fwd_load) begin
      fwd_interleave_r <= fwd_interleave_nxt;
      fwd_stage_r <= fwd_stage_nxt;
      fwd_row_r <= fwd_row_nxt;
      fwd_row_nat_r <= fwd_stage_nxt;
      fwd_bank_r <= fwd_bank_nxt;
    end
  end

  assign o_fwd_row = fwd_row_r;
  assign o_fwd_row_nat = fwd_row_nat_r;
  assign o_fwd_bank = fwd_bank_r;

  // BACKWARD LANES
  logic                                         bwd_load;
  logic                                         bwd_interleave_r;
  logic                                         bwd_interleave_nxt;
  logic        [   ROW_BITS-1:0]                bwd_stage_r;
  logic        [   ROW_BITS-1:0]                bwd_stage_nxt;
  logic        [WINDOW_BITS-1:0]                bwd_window;
  logic                                         bwd_window_first;
  bwd_source_e                                  bwd_source;
  logic        [      LANES-1:0][      K_W-1:0] bwd_pi_r;
  logic        [      LANES-1:0][      K_W-1:0] bwd_gdn_r;
  logic        [      LANES-1:0][      K_W-1:0] bwd_pi_nxt;
  logic        [      LANES-1:0][      K_W-1:0] bwd_gdn_nxt;
  logic        [      LANES-1:0][BANK_BITS-1:0] bwd_bank_nxt;
  logic        [      LANES-1:0][ ROW_BITS-1:0] bwd_lane_row;
  logic        [   ROW_BITS-1:0]                bwd_row_nxt;
  logic        [   ROW_BITS-1:0]                bwd_row_r;
  logic        [      LANES-1:0][BANK_BITS-1:0] bwd_bank_r;

  assign bwd_load = i_bwd_start || i_bwd_step;
  assign bwd_window = WINDOW_BITS'(bwd_stage_r >> WIN_SHIFT);
  assign bwd_window_first = bwd_stage_r[WIN_SHIFT-1:0] == '0;
  assign bwd_interleave_nxt = i_bwd_start ? i_interleave : bwd_interleave_r;

  // Window order, each window from its last stage down to its first
  always_comb begin
    if (i_bwd_start || (bwd_window_first && bwd_window == last_window)) begin
      bwd_source = last_window == '0 ? BWD_END : BWD_ANCHOR;
    end else if (bwd_window_first) begin
      bwd_source = bwd_window + 1'b1 == last_window ? BWD_END : BWD_RUNNING;
    end else begin
      bwd_source = BWD_DOWN;
    end
  end

  always_comb begin
    unique case (bwd_source)
      BWD_ANCHOR: bwd_stage_nxt = WINDOW_LAST;
      BWD_RUNNING: bwd_stage_nxt = bwd_stage_r + NEXT_WINDOW_LAST;
      BWD_END: bwd_stage_nxt = seg_last;
      default: bwd_stage_nxt = bwd_stage_r - 1'b1;
    endcase
  end

  for (genvar t = 0; t < LANES; t++) begin : g_bwd_lane
    logic [      K_W-1:0] running_pi_r;  // pi at the end of the next full window
    logic [      K_W-1:0] running_gdn_r;
    logic [      K_W-1:0] running_d_r;  // pi advance over 32 stages
    logic [BANK_BITS-1:0] pi_bank;

    always_comb begin
      unique case (bwd_source)
        BWD_ANCHOR: begin
          bwd_pi_nxt[t]  = anchor_pi[t];
          bwd_gdn_nxt[t] = anchor_gdn[t];
        end
        BWD_RUNNING: begin
          bwd_pi_nxt[t]  = running_pi_r;
          bwd_gdn_nxt[t] = running_gdn_r;
        end
        BWD_END: begin
          bwd_pi_nxt[t]  = end_pi[t];
          bwd_gdn_nxt[t] = end_gdn[t];
        end
        default: begin
          bwd_pi_nxt[t]  = sub_mod(bwd_pi_r[t], bwd_gdn_r[t], k);
          bwd_gdn_nxt[t] = sub_mod(bwd_gdn_r[t], step2, k);
        end
      endcase
    end

    assign pi_bank = bank_of(bwd_pi_nxt[t], bank_base);
    assign bwd_bank_nxt[t] = bwd_interleave_nxt ? pi_bank : BANK_BITS'(t);
    assign bwd_lane_row[t] = ROW_BITS'(bwd_pi_nxt[t] - bank_base[pi_bank]);

    always_ff @(posedge i_clk) begin
      if (bwd_load && bwd_interleave_nxt) begin
        bwd_pi_r[t]  <= bwd_pi_nxt[t];
        bwd_gdn_r[t] <= bwd_gdn_nxt[t];
        if (bwd_source == BWD_ANCHOR) begin
          running_pi_r  <= add_mod(anchor_pi[t], anchor_d[t], k);
          running_gdn_r <= add_mod(anchor_gdn[t], step64, k);
          running_d_r   <= add_mod(anchor_d[t], step2048, k);
        end else if (bwd_source == BWD_RUNNING) begin
          running_pi_r  <= add_mod(running_pi_r, running_d_r, k);
          running_gdn_r <= add_mod(running_gdn_r, step64, k);
          running_d_r   <= add_mod(running_d_r, step2048, k);
        end
      end
    end
  end

  assign bwd_row_nxt = bwd_interleave_nxt ? bwd_lane_row[0] : bwd_stage_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bwd_interleave_r <= 1'b0;
      bwd_stage_r <= '0;
      bwd_row_r <= '0;
      bwd_bank_r <= '0;
    end else if (bwd_load) begin
      bwd_interleave_r <= bwd_interleave_nxt;
      bwd_stage_r <= bwd_stage_nxt;
      bwd_row_r <= bwd_row_nxt;
      bwd_bank_r <= bwd_bank_nxt;
    end
  end

  assign o_bwd_row  = bwd_row_r;
  assign o_bwd_bank = bwd_bank_r;

  // COLLISION FLAG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_collision <= 1'b0;
    end else begin
      o_collision <= (fwd_load && banks_collide(fwd_bank_nxt)) ||
          (bwd_load && banks_collide(bwd_bank_nxt));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_lane_step_during_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(setup_busy && (fwd_load || bwd_load)));

  a_no_bank_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_collision);

  // No lane names a position twice within one sequence, so the LANES x W positions of a
  // sequence are all K of them. Tracking starts with a start in decoder 2, and only for a pair
  // that the dispatch rule accepts, because an unchecked pair need not be a permutation.
  function automatic logic pair_is_permutation(
      input logic [K_W-1:0] block_size, input logic [QPP_F_W-1:0] f1, input logic [QPP_F_W-1:0] f2);
    stn_qpp_prime_pkg::prime_set_t primes;
    logic accepted;
    accepted = stn_pkg::k_is_valid(block_size) && f1[0] && !f2[0];
    primes   = stn_qpp_prime_pkg::odd_primes(stn_pkg::k_index(block_size));
    for (int unsigned s = 0; s < stn_qpp_prime_pkg::PRIME_SLOTS; s++) begin
      if (primes[s] != '0) begin
        accepted = accepted && (32'(f2) % 32'(primes[s]) == 0) && (32'(f1) % 32'(primes[s]) != 0);
      end
    end
    return accepted;
  endfunction

  logic             pair_accepted_r;
  logic [K_MAX-1:0] fwd_named_r;
  logic [K_MAX-1:0] fwd_named_nxt;
  logic [K_MAX-1:0] bwd_named_r;
  logic [K_MAX-1:0] bwd_named_nxt;
  logic             fwd_tracked_r;
  logic             bwd_tracked_r;
  logic             fwd_repeat;
  logic             bwd_repeat;
  logic             bwd_restart;

  assign bwd_restart = i_bwd_start || (bwd_window_first && bwd_window == last_window);

  always_comb begin
    fwd_named_nxt = fwd_restart ? '0 : fwd_named_r;
    bwd_named_nxt = bwd_restart ? '0 : bwd_named_r;
    fwd_repeat = 1'b0;
    bwd_repeat = 1'b0;
    for (int unsigned t = 0; t < LANES; t++) begin
      fwd_repeat = fwd_repeat || fwd_named_nxt[fwd_pi_nxt[t]];
      fwd_named_nxt[fwd_pi_nxt[t]] = 1'b1;
      bwd_repeat = bwd_repeat || bwd_named_nxt[bwd_pi_nxt[t]];
      bwd_named_nxt[bwd_pi_nxt[t]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_accepted_r <= 1'b0;
    end else if (i_setup && !setup_busy) begin
      pair_accepted_r <= pair_is_permutation(i_k, i_f1, i_f2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_setup) begin
      fwd_tracked_r <= 1'b0;
      bwd_tracked_r <= 1'b0;
    end else begin
      if (fwd_load) begin
        fwd_tracked_r <= fwd_interleave_nxt && (fwd_tracked_r || i_fwd_start);
      end
      if (bwd_load) begin
        bwd_tracked_r <= bwd_interleave_nxt && (bwd_tracked_r || i_bwd_start);
      end
    end
    if (fwd_load && fwd_interleave_nxt) begin
      fwd_named_r <= fwd_named_nxt;
    end
    if (bwd_load && bwd_interleave_nxt) begin
      bwd_named_r <= bwd_named_nxt;
    end
  end

  a_fwd_permutation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(pair_accepted_r && fwd_load && fwd_interleave_nxt && (fwd_tracked_r || i_fwd_start)) ||
      !fwd_repeat);

  a_bwd_permutation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(pair_accepted_r && bwd_load && bwd_interleave_nxt && (bwd_tracked_r || i_bwd_start)) ||
      !bwd_repeat);

  // Every lane of a valid pair lands on the row of lane 0
  for (genvar t = 1; t < LANES; t++) begin : g_common_row
    a_fwd_common_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(fwd_load && fwd_interleave_nxt) || fwd_lane_row[t] == fwd_lane_row[0]);

    a_bwd_common_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(bwd_load && bwd_interleave_nxt) || bwd_lane_row[t] == bwd_lane_row[0]);
  end
`endif

endmodule
