// Unit test of stn_qpp (four lanes and one lane) and stn_qpp_check over the LTE table.
module tb_stn_qpp;

  import stn_pkg::K_W;
  import stn_pkg::QPP_F_W;
  import stn_pkg::WIN_LEN;

  localparam int unsigned LANES = 4;
  localparam int unsigned ROW_BITS = 11;
  localparam int unsigned ROW_BITS_1 = 13;
  localparam int unsigned TABLE_SIZE = 188;
  localparam int unsigned SETUP_TIMEOUT = 1000;

  logic clk;
  logic rst_n;

  int unsigned passed;
  int unsigned failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT WITH FOUR LANES
  logic                     setup4;
  logic [     K_W-1:0]      k4;
  logic [ QPP_F_W-1:0]      f1_4;
  logic [ QPP_F_W-1:0]      f2_4;
  logic                     setup_done4;
  logic                     interleave4;
  logic                     fwd_start4;
  logic                     fwd_step4;
  logic [ROW_BITS-1:0]      fwd_row4;
  logic [ROW_BITS-1:0]      fwd_row_nat4;
  logic [   LANES-1:0][1:0] fwd_bank4;
  logic                     bwd_start4;
  logic                     bwd_step4;
  logic [ROW_BITS-1:0]      bwd_row4;
  logic [   LANES-1:0][1:0] bwd_bank4;
  logic                     collision4;

  stn_qpp #(
      .LANES(LANES)
  ) u_qpp4 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_setup      (setup4),
      .i_k          (k4),
      .i_f1         (f1_4),
      .i_f2         (f2_4),
      .o_setup_done (setup_done4),
      .i_interleave (interleave4),
      .i_fwd_start  (fwd_start4),
      .i_fwd_step   (fwd_step4),
      .o_fwd_row    (fwd_row4),
      .o_fwd_row_nat(fwd_row_nat4),
      .o_fwd_bank   (fwd_bank4),
      .i_bwd_start  (bwd_start4),
      .i_bwd_step   (bwd_step4),
      .o_bwd_row    (bwd_row4),
      .o_bwd_bank   (bwd_bank4),
      .o_collision  (collision4)
  );

  // DUT WITH ONE LANE
  logic                  setup1;
  logic [       K_W-1:0] k1;
  logic [   QPP_F_W-1:0] f1_1;
  logic [   QPP_F_W-1:0] f2_1;
  logic                  setup_done1;
  logic                  interleave1;
  logic                  fwd_start1;
  logic                  fwd_step1;
  logic [ROW_BITS_1-1:0] fwd_row1;
  logic [ROW_BITS_1-1:0] fwd_row_nat1;
  logic [           0:0] fwd_bank1;
  logic                  bwd_start1;
  logic                  bwd_step1;
  logic [ROW_BITS_1-1:0] bwd_row1;
  logic [           0:0] bwd_bank1;
  logic                  collision1;

  stn_qpp #(
      .LANES(1)
  ) u_qpp1 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_setup      (setup1),
      .i_k          (k1),
      .i_f1         (f1_1),
      .i_f2         (f2_1),
      .o_setup_done (setup_done1),
      .i_interleave (interleave1),
      .i_fwd_start  (fwd_start1),
      .i_fwd_step   (fwd_step1),
      .o_fwd_row    (fwd_row1),
      .o_fwd_row_nat(fwd_row_nat1),
      .o_fwd_bank   (fwd_bank1),
      .i_bwd_start  (bwd_start1),
      .i_bwd_step   (bwd_step1),
      .o_bwd_row    (bwd_row1),
      .o_bwd_bank   (bwd_bank1),
      .o_collision  (collision1)
  );

  // PAIR CHECK
  logic               check_start;
  logic [    K_W-1:0] check_k;
  logic [QPP_F_W-1:0] check_f1;
  logic [QPP_F_W-1:0] check_f2;
  logic               check_done;
  logic               check_valid;

  stn_qpp_check u_check (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_start(check_start),
      .i_k    (check_k),
      .i_f1   (check_f1),
      .i_f2   (check_f2),
      .o_done (check_done),
      .o_valid(check_valid)
  );

  // REFERENCE
  int table_k [TABLE_SIZE];
  int table_f1[TABLE_SIZE];
  int table_f2[TABLE_SIZE];

  // Direct evaluation, independent of the recursion in the design
  function automatic int pi_of(int k, int f1, int f2, int i);
    longint unsigned value;
    value = (longint'(f1) * longint'(i) + longint'(f2) * longint'(i) * longint'(i)) % longint'(k);
    return int'(value);
  endfunction

  function automatic bit is_permutation(int k, int f1, int f2);
    bit seen[];
    seen = new[k];
    for (int i = 0; i < k; i++) begin
      int position;
      position = pi_of(k, f1, f2, i);
      if (seen[position]) begin
        return 1'b0;
      end
      seen[position] = 1'b1;
    end
    return 1'b1;
  endfunction

  // Segment stages in the order the backward lanes give them
  function automatic void backward_order(int seg_len, ref int order[$]);
    order.delete();
    for (int start = 0; start < seg_len; start += WIN_LEN) begin
      int last;
      last = start + WIN_LEN - 1 < seg_len - 1 ? start + WIN_LEN - 1 : seg_len - 1;
      for (int j = last; j >= start; j--) begin
        order.push_back(j);
      end
    end
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL at %0t: %s", $time, what);
      end
    end
  endfunction

  // The LTE table comes from the reference model's reader
  task automatic read_table();
    if (stn_model_pkg::stn_qpp_table::count() != TABLE_SIZE) begin
      $fatal(1, "the QPP table holds %0d pairs, expected %0d", stn_model_pkg::stn_qpp_table::count(),
             TABLE_SIZE);
    end
    for (int index = 0; index < TABLE_SIZE; index++) begin
      table_k[index]  = stn_model_pkg::stn_qpp_table::k_at(index);
      table_f1[index] = stn_model_pkg::stn_qpp_table::f1_for(table_k[index]);
      table_f2[index] = stn_model_pkg::stn_qpp_table::f2_for(table_k[index]);
    end
  endtask

  // FOUR-LANE SEQUENCES
  task automatic setup_qpp4(int k, int f1, int f2);
    int cycles;
    @(negedge clk);
    setup4 = 1'b1;
    k4 = K_W'(k);
    f1_4 = QPP_F_W'(f1);
    f2_4 = QPP_F_W'(f2);
    @(negedge clk);
    setup4 = 1'b0;
    k4 = 'x;
    f1_4 = 'x;
    f2_4 = 'x;
    cycles = 1;
    while (!setup_done4 && cycles < SETUP_TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    check(setup_done4 == 1'b1, $sformatf("setup of K = %0d finished", k));
    if (k == 6144) begin
      $display("stn_qpp: o_setup_done %0d cycles after i_setup", cycles);
    end
  endtask

  // Checks the stage of one cycle against the direct formula
  function automatic void check_stage4(int k, int f1, int f2, bit interleave, int stage,
                                       logic [ROW_BITS-1:0] row, logic [LANES-1:0][1:0] bank,
                                       string side, ref bit covered[]);
    int seg_len;
    seg_len = k / LANES;
    for (int t = 0; t < LANES; t++) begin
      int position;
      int expected_bank;
      int expected_row;
      position = interleave ? pi_of(k, f1, f2, t * seg_len + stage) : t * seg_len + stage;
      expected_bank = position / seg_len;
      expected_row = position % seg_len;
      check(int'(bank[t]) == expected_bank && int'(row) == expected_row, $sformatf(
            "%s K=%0d f1=%0d f2=%0d dec%0d stage %0d lane %0d: bank %0d row %0d, expected %0d %0d",
            side,
            k,
            f1,
            f2,
            interleave + 1,
            stage,
            t,
            bank[t],
            row,
            expected_bank,
            expected_row
            ));
      covered[position] = 1'b1;
      for (int u = t + 1; u < LANES; u++) begin
        check(bank[t] != bank[u], $sformatf(
              "%s K=%0d stage %0d: lanes %0d and %0d share bank %0d", side, k, stage, t, u, bank[t]
              ));
      end
    end
  endfunction

  task automatic run_forward4(int k, int f1, int f2, bit interleave, int stall_percent,
                              output bit permutation);
    int seg_len;
    bit covered [];
    seg_len = k / LANES;
    covered = new[k];
    fwd_start4 = 1'b1;
    for (int stage = 0; stage < seg_len; stage++) begin
      @(negedge clk);
      fwd_start4 = 1'b0;
      fwd_step4  = 1'b0;
      check_stage4(k, f1, f2, interleave, stage, fwd_row4, fwd_bank4, "fwd", covered);
      check(int'(fwd_row_nat4) == stage, $sformatf(
            "fwd K=%0d row_nat %0d, expected %0d", k, fwd_row_nat4, stage));
      check(!collision4, $sformatf("fwd K=%0d stage %0d: collision flagged", k, stage));
      while ($urandom_range(
          99
      ) < stall_percent) begin
        @(negedge clk);
      end
      fwd_step4 = 1'b1;
    end

    // One more step wraps to stage 0
    @(negedge clk);
    fwd_step4 = 1'b0;
    check_stage4(k, f1, f2, interleave, 0, fwd_row4, fwd_bank4, "fwd wrap", covered);
    check(fwd_row_nat4 == '0, $sformatf("fwd K=%0d wrap row_nat %0d", k, fwd_row_nat4));
    permutation = 1'b1;
    for (int n = 0; n < k; n++) begin
      permutation &= covered[n];
    end
  endtask

  task automatic run_backward4(int k, int f1, int f2, bit interleave, int stall_percent);
    int seg_len;
    int order[$];
    bit covered[];
    seg_len = k / LANES;
    covered = new[k];
    backward_order(seg_len, order);
    bwd_start4 = 1'b1;
    foreach (order[n]) begin
      @(negedge clk);
      bwd_start4 = 1'b0;
      bwd_step4  = 1'b0;
      check_stage4(k, f1, f2, interleave, order[n], bwd_row4, bwd_bank4, "bwd", covered);
      check(!collision4, $sformatf("bwd K=%0d stage %0d: collision flagged", k, order[n]));
      while ($urandom_range(
          99
      ) < stall_percent) begin
        @(negedge clk);
      end
      bwd_step4 = 1'b1;
    end
    @(negedge clk);
    bwd_step4 = 1'b0;
    check_stage4(k, f1, f2, interleave, order[0], bwd_row4, bwd_bank4, "bwd wrap", covered);
  endtask

  // Both decoders, forward and backward lanes running at once
  task automatic run_pair4(int k, int f1, int f2, bit expect_permutation);
    setup_qpp4(k, f1, f2);
    for (int decoder = 0; decoder < 2; decoder++) begin
      bit permutation;
      int stall_fwd;
      int stall_bwd;
      stall_fwd = $urandom_range(3) == 0 ? 0 : $urandom_range(30);
      stall_bwd = $urandom_range(3) == 0 ? 0 : $urandom_range(30);
      @(negedge clk);
      interleave4 = decoder[0];
      fork
        run_forward4(k, f1, f2, decoder[0], stall_fwd, permutation);
        run_backward4(k, f1, f2, decoder[0], stall_bwd);
      join
      if (decoder == 1) begin
        check(permutation == expect_permutation, $sformatf(
              "K=%0d f1=%0d f2=%0d: permutation %0d, expected %0d",
              k,
              f1,
              f2,
              permutation,
              expect_permutation
              ));
      end
    end
  endtask

  // ONE-LANE SEQUENCES
  task automatic run_pair1(int k, int f1, int f2);
    int cycles;
    int order  [$];
    @(negedge clk);
    setup1 = 1'b1;
    k1 = K_W'(k);
    f1_1 = QPP_F_W'(f1);
    f2_1 = QPP_F_W'(f2);
    @(negedge clk);
    setup1 = 1'b0;
    cycles = 1;
    while (!setup_done1 && cycles < SETUP_TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    check(setup_done1 == 1'b1, $sformatf("one lane: setup of K = %0d finished", k));

    interleave1 = 1'b1;
    fwd_start1  = 1'b1;
    for (int i = 0; i < k; i++) begin
      @(negedge clk);
      fwd_start1 = 1'b0;
      fwd_step1  = 1'b0;
      check(int'(fwd_row1) == pi_of(k, f1, f2, i) && fwd_bank1 == '0 && int'(fwd_row_nat1) == i,
            $sformatf(
            "one lane fwd K=%0d i=%0d: row %0d bank %0d, expected %0d",
            k,
            i,
            fwd_row1,
            fwd_bank1,
            pi_of(
                k, f1, f2, i
            )
            ));
      if ($urandom_range(9) == 0) begin
        @(negedge clk);
      end
      fwd_step1 = 1'b1;
    end
    @(negedge clk);
    fwd_step1 = 1'b0;

    backward_order(k, order);
    bwd_start1 = 1'b1;
    foreach (order[n]) begin
      @(negedge clk);
      bwd_start1 = 1'b0;
      bwd_step1  = 1'b0;
      check(int'(bwd_row1) == pi_of(k, f1, f2, order[n]) && bwd_bank1 == '0, $sformatf(
            "one lane bwd K=%0d i=%0d: row %0d, expected %0d",
            k,
            order[n],
            bwd_row1,
            pi_of(
                k, f1, f2, order[n]
            )
            ));
      check(!collision1, "one lane: collision flagged");
      bwd_step1 = 1'b1;
    end
    @(negedge clk);
    bwd_step1 = 1'b0;
  endtask

  // PAIR CHECK
  task automatic check_pair(int k, int f1, int f2, ref int valid_count, ref int invalid_count);
    bit expected;
    int cycles;
    expected = is_permutation(k, f1, f2);
    @(negedge clk);
    check_start = 1'b1;
    check_k = K_W'(k);
    check_f1 = QPP_F_W'(f1);
    check_f2 = QPP_F_W'(f2);
    @(negedge clk);
    check_start = 1'b0;
    check_k = 'x;
    check_f1 = 'x;
    check_f2 = 'x;
    cycles = 1;
    while (!check_done && cycles < 100) begin
      @(negedge clk);
      cycles++;
    end
    if (k == 6144 && f1 == 263 && f2 == 480) begin
      $display("stn_qpp_check: o_done %0d cycles after i_start", cycles);
    end
    check(check_done && check_valid == expected, $sformatf(
          "check K=%0d f1=%0d f2=%0d: done %0d valid %0d, expected %0d",
          k,
          f1,
          f2,
          check_done,
          check_valid,
          expected
          ));
    if (expected) begin
      valid_count++;
    end else begin
      invalid_count++;
    end
  endtask

  function automatic int smallest_odd_prime(int k);
    for (int p = 3; p <= k; p += 2) begin
      if (k % p == 0) begin
        return p;
      end
    end
    return 0;
  endfunction

  task automatic run_checks();
    int valid_count;
    int invalid_count;
    valid_count   = 0;
    invalid_count = 0;
    for (int i = 0; i < TABLE_SIZE; i++) begin
      int k;
      int f1;
      int f2;
      int prime;
      k = table_k[i];
      f1 = table_f1[i];
      f2 = table_f2[i];
      prime = smallest_odd_prime(k);
      check_pair(k, f1, f2, valid_count, invalid_count);
      check_pair(k, f1 ^ 1, f2, valid_count, invalid_count);
      check_pair(k, f1, f2 ^ 1, valid_count, invalid_count);
      if (prime != 0) begin
        check_pair(k, f1, (f2 + 2) % 1024, valid_count, invalid_count);
        check_pair(k, prime * (2 * $urandom_range((1023 / prime - 1) / 2) + 1), f2, valid_count,
                   invalid_count);
        check_pair(k, f1, (2 * prime * $urandom_range(1023 / (2 * prime))) % 1024, valid_count,
                   invalid_count);
      end
      for (int n = 0; n < 3; n++) begin
        check_pair(k, $urandom_range(1023), $urandom_range(1023), valid_count, invalid_count);
      end
    end
    check_pair(40, 3, 2, valid_count, invalid_count);
    check(valid_count >= TABLE_SIZE && invalid_count >= 3 * TABLE_SIZE, $sformatf(
          "pair check saw %0d valid and %0d invalid pairs", valid_count, invalid_count));
    $display("stn_qpp_check: %0d valid and %0d invalid pairs", valid_count, invalid_count);
  endtask

  // RESET IN MID-TRAFFIC
  task automatic reset_during_sequence();
    int done_pulses;
    int k;
    int f1;
    int f2;
    k  = 1024;
    f1 = 31;
    f2 = 64;
    setup_qpp4(k, f1, f2);
    @(negedge clk);
    interleave4 = 1'b1;
    fwd_start4  = 1'b1;
    bwd_start4  = 1'b1;
    @(negedge clk);
    fwd_start4 = 1'b0;
    bwd_start4 = 1'b0;
    fwd_step4  = 1'b1;
    bwd_step4  = 1'b1;
    repeat (33) @(negedge clk);

    // A pair check is in flight as well, with an invalid pair
    check_start = 1'b1;
    check_k = K_W'(k);
    check_f1 = QPP_F_W'(f1);
    check_f2 = QPP_F_W'(f2 + 1);
    @(negedge clk);
    check_start = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!collision4 && !setup_done4 && fwd_row_nat4 == '0 && !check_done && !check_valid,
          "outputs are cleared while reset is asserted");
    fwd_step4 = 1'b0;
    bwd_step4 = 1'b0;

    // Setup and a valid check in the first cycle after reset
    rst_n = 1'b1;
    setup4 = 1'b1;
    k4 = K_W'(k);
    f1_4 = QPP_F_W'(f1);
    f2_4 = QPP_F_W'(f2);
    check_start = 1'b1;
    check_f2 = QPP_F_W'(f2);
    @(negedge clk);
    setup4 = 1'b0;
    check_start = 1'b0;
    done_pulses = 0;
    while (!setup_done4) begin
      check(!check_done || check_valid, "check after reset accepts the pair");
      done_pulses += check_done;
      @(negedge clk);
    end
    check(done_pulses == 1, $sformatf("check after reset answered %0d times", done_pulses));
    for (int decoder = 1; decoder >= 0; decoder--) begin
      bit permutation;
      @(negedge clk);
      interleave4 = decoder[0];
      fork
        run_forward4(k, f1, f2, decoder[0], 10, permutation);
        run_backward4(k, f1, f2, decoder[0], 10);
      join
    end
  endtask

  // A step moves the forward lanes to the next stage of o_fwd_row_nat, also
  // the first step after a reset, when no start has been given
  task automatic step_after_reset();
    logic [ROW_BITS-1:0] shown;
    setup_qpp4(1024, 31, 64);
    @(negedge clk);
    fwd_start4 = 1'b1;
    @(negedge clk);
    fwd_start4 = 1'b0;
    fwd_step4  = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    fwd_step4 = 1'b0;
    rst_n = 1'b1;
    setup_qpp4(1024, 31, 64);
    shown = fwd_row_nat4;
    fwd_step4 = 1'b1;
    @(negedge clk);
    fwd_step4 = 1'b0;
    check(fwd_row_nat4 == shown + 1'b1, $sformatf(
          "first step after reset: row_nat %0d after %0d", fwd_row_nat4, shown));
  endtask

  // SEQUENCE
  initial begin
    int seed;
    rst_n = 1'b0;
    setup4 = 1'b0;
    interleave4 = 1'b0;
    fwd_start4 = 1'b0;
    fwd_step4 = 1'b0;
    bwd_start4 = 1'b0;
    bwd_step4 = 1'b0;
    setup1 = 1'b0;
    interleave1 = 1'b0;
    fwd_start1 = 1'b0;
    fwd_step1 = 1'b0;
    bwd_start1 = 1'b0;
    bwd_step1 = 1'b0;
    check_start = 1'b0;
    passed = 0;
    failed = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
    end
    read_table();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int i = 0; i < TABLE_SIZE; i++) begin
      run_pair4(table_k[i], table_f1[i], table_f2[i], 1'b1);
    end
    $display("stn_qpp: %0d table pairs done, %0d passed, %0d failed", TABLE_SIZE, passed, failed);

    // Not a permutation, yet four distinct banks every cycle
    run_pair4(40, 3, 2, 1'b0);

    run_pair1(40, 3, 10);
    run_pair1(48, 7, 12);
    run_pair1(1008, 55, 84);
    run_pair1(6144, 263, 480);
    for (int n = 0; n < 3; n++) begin
      int i;
      i = $urandom_range(TABLE_SIZE - 1);
      run_pair1(table_k[i], table_f1[i], table_f2[i]);
    end

    run_checks();
    reset_during_sequence();
    step_after_reset();

    $display("tb_stn_qpp: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "tb_stn_qpp failed");
    end
    $finish;
  end

endmodule
