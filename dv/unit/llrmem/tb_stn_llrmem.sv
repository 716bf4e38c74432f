// Unit test of stn_llrmem driven through stn_qpp, with directed hold-register and reset cases.
module tb_stn_llrmem;

  import stn_pkg::*;

  localparam int unsigned RD_LATENCY = 2;
  localparam int unsigned SETS = 2;
  localparam int unsigned TABLE_SIZE = 188;
  localparam int unsigned HALF_ITERATIONS = 4;

  logic clk;
  logic rst_n;

  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT PORTS
  logic                                     load_set;
  logic       [      LANES-1:0]             ld1_valid;
  llr_field_e [      LANES-1:0]             ld1_field;
  logic       [      LANES-1:0][ ROW_W-1:0] ld1_row;
  logic       [      LANES-1:0][  CH_W-1:0] ld1_value;
  logic       [      LANES-1:0]             ld2_valid;
  logic       [      LANES-1:0][ ROW_W-1:0] ld2_row;
  logic       [      LANES-1:0][  CH_W-1:0] ld2_value;
  logic                                     tail_valid;
  logic       [            3:0]             tail_index;
  logic       [       CH_W-1:0]             tail_value;
  logic                                     dec_set;
  logic                                     rd_valid;
  logic                                     rd_interleave;
  logic       [      ROW_W-1:0]             rd_row;
  logic       [      ROW_W-1:0]             rd_row_nat;
  logic       [      LANES-1:0][BANK_W-1:0] rd_bank;
  logic                                     out_valid;
  siso_in_t   [      LANES-1:0]             out_data;
  logic                                     wr_valid;
  logic       [      ROW_W-1:0]             wr_row;
  logic       [      LANES-1:0][BANK_W-1:0] wr_bank;
  extr_word_t [      LANES-1:0]             wr_data;
  logic                                     wr_idle;
  logic                                     hold_overflow;
  logic       [TAIL_VALUES-1:0][  CH_W-1:0] tail;
  logic                                     rd_extrinsic;
  logic       [    2*LANES-1:0]             acc_llr_rd;
  logic       [    2*LANES-1:0]             acc_llr_wr;
  logic       [    2*LANES-1:0]             acc_extr_rd;
  logic       [    2*LANES-1:0]             acc_extr_wr;

  stn_llrmem u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_load_set     (load_set),
      .i_ld1_valid    (ld1_valid),
      .i_ld1_field    (ld1_field),
      .i_ld1_row      (ld1_row),
      .i_ld1_value    (ld1_value),
      .i_ld2_valid    (ld2_valid),
      .i_ld2_row      (ld2_row),
      .i_ld2_value    (ld2_value),
      .i_tail_valid   (tail_valid),
      .i_tail_index   (tail_index),
      .i_tail_value   (tail_value),
      .i_dec_set      (dec_set),
      .i_rd_valid     (rd_valid),
      .i_rd_interleave(rd_interleave),
      .i_rd_row       (rd_row),
      .i_rd_row_nat   (rd_row_nat),
      .i_rd_bank      (rd_bank),
      .i_rd_extrinsic (rd_extrinsic),
      .o_rd_valid     (out_valid),
      .o_rd_data      (out_data),
      .i_wr_valid     (wr_valid),
      .i_wr_row       (wr_row),
      .i_wr_bank      (wr_bank),
      .i_wr_data      (wr_data),
      .o_wr_idle      (wr_idle),
      .o_hold_overflow(hold_overflow),
      .o_tail         (tail),
      .o_acc_llr_rd   (acc_llr_rd),
      .o_acc_llr_wr   (acc_llr_wr),
      .o_acc_extr_rd  (acc_extr_rd),
      .o_acc_extr_wr  (acc_extr_wr)
  );

  // QPP ADDRESS SOURCE
  logic                           qpp_setup;
  logic [    K_W-1:0]             qpp_k;
  logic [QPP_F_W-1:0]             qpp_f1;
  logic [QPP_F_W-1:0]             qpp_f2;
  logic                           qpp_setup_done;
  logic                           interleave;
  logic                           fwd_start;
  logic                           fwd_step;
  logic [  ROW_W-1:0]             fwd_row;
  logic [  ROW_W-1:0]             fwd_row_nat;
  logic [  LANES-1:0][BANK_W-1:0] fwd_bank;
  logic                           bwd_start;
  logic                           bwd_step;
  logic [  ROW_W-1:0]             bwd_row;
  logic [  LANES-1:0][BANK_W-1:0] bwd_bank;
  logic                           collision;

  stn_qpp #(
      .LANES(LANES)
  ) u_qpp (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_setup      (qpp_setup),
      .i_k          (qpp_k),
      .i_f1         (qpp_f1),
      .i_f2         (qpp_f2),
      .o_setup_done (qpp_setup_done),
      .i_interleave (interleave),
      .i_fwd_start  (fwd_start),
      .i_fwd_step   (fwd_step),
      .o_fwd_row    (fwd_row),
      .o_fwd_row_nat(fwd_row_nat),
      .o_fwd_bank   (fwd_bank),
      .i_bwd_start  (bwd_start),
      .i_bwd_step   (bwd_step),
      .o_bwd_row    (bwd_row),
      .o_bwd_bank   (bwd_bank),
      .o_collision  (collision)
  );

  // The lanes present a stage in the cycle after each start or step
  logic                   qpp_mode;
  logic                   fwd_shown_r;
  logic                   bwd_shown_r;
  extr_word_t [LANES-1:0] bwd_data_next;
  extr_word_t [LANES-1:0] bwd_data_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_shown_r <= 1'b0;
      bwd_shown_r <= 1'b0;
    end else begin
      fwd_shown_r <= fwd_start || fwd_step;
      bwd_shown_r <= bwd_start || bwd_step;
    end
    if (bwd_start || bwd_step) begin
      bwd_data_r <= bwd_data_next;
    end
  end

  // Directed accesses bypass the lanes
  logic                               direct_rd_valid;
  logic                               direct_rd_interleave;
  logic       [ROW_W-1:0]             direct_rd_row;
  logic       [ROW_W-1:0]             direct_rd_row_nat;
  logic       [LANES-1:0][BANK_W-1:0] direct_rd_bank;
  logic                               direct_wr_valid;
  logic       [ROW_W-1:0]             direct_wr_row;
  logic       [LANES-1:0][BANK_W-1:0] direct_wr_bank;
  extr_word_t [LANES-1:0]             direct_wr_data;

  assign rd_valid = qpp_mode ? fwd_shown_r : direct_rd_valid;
  assign rd_interleave = qpp_mode ? interleave : direct_rd_interleave;
  assign rd_row = qpp_mode ? fwd_row : direct_rd_row;
  assign rd_row_nat = qpp_mode ? fwd_row_nat : direct_rd_row_nat;
  assign rd_bank = qpp_mode ? fwd_bank : direct_rd_bank;
  assign wr_valid = qpp_mode ? bwd_shown_r : direct_wr_valid;
  assign wr_row = qpp_mode ? bwd_row : direct_wr_row;
  assign wr_bank = qpp_mode ? bwd_bank : direct_wr_bank;
  assign wr_data = qpp_mode ? bwd_data_r : direct_wr_data;

  // CHIP SELECT PROBES
  logic [SETS-1:0][LANES-1:0] word1_rd_cs;
  logic [SETS-1:0][LANES-1:0] word1_wr_cs;
  logic [SETS-1:0][LANES-1:0] word2_rd_cs;
  logic [SETS-1:0][LANES-1:0] word2_wr_cs;
  logic [LANES-1:0][1:0] extr_rd_cs;
  logic [LANES-1:0][1:0] extr_wr_cs;

  for (genvar s = 0; s < SETS; s++) begin : g_probe_set
    for (genvar b = 0; b < LANES; b++) begin : g_probe_bank
      assign word1_rd_cs[s][b] = u_dut.g_set[s].g_bank[b].u_word1.i_rd;
      assign word1_wr_cs[s][b] = u_dut.g_set[s].g_bank[b].u_word1.i_wr;
      assign word2_rd_cs[s][b] = u_dut.g_set[s].g_bank[b].u_word2.i_rd;
      assign word2_wr_cs[s][b] = u_dut.g_set[s].g_bank[b].u_word2.i_wr;
    end
  end

  for (genvar b = 0; b < LANES; b++) begin : g_probe_extr
    for (genvar h = 0; h < 2; h++) begin : g_probe_half
      assign extr_rd_cs[b][h] = u_dut.g_extr[b].g_half[h].u_half.i_rd;
      assign extr_wr_cs[b][h] = u_dut.g_extr[b].g_half[h].u_half.i_wr;
    end
  end

  // REFERENCE STATE
  int table_k[TABLE_SIZE];
  int table_f1[TABLE_SIZE];
  int table_f2[TABLE_SIZE];

  logic [CH_W-1:0] model_sys[SETS][LANES][SEG_MAX];
  logic [CH_W-1:0] model_par1[SETS][LANES][SEG_MAX];
  logic [CH_W-1:0] model_par2[SETS][LANES][SEG_MAX];
  logic [CH_W-1:0] model_tail[SETS][TAIL_VALUES];
  bit set_loaded[SETS];
  extr_word_t model_extr[LANES][SEG_MAX];
  bit model_extr_known[LANES][SEG_MAX];

  typedef struct {
    longint unsigned cycle;
    siso_in_t [LANES-1:0] data;
    bit [LANES-1:0] extr_known;
  } expected_read_t;

  expected_read_t expected_reads[$];

  // Stage bookkeeping of the lane sequences, for the address check
  int job_k;
  int job_f1;
  int job_f2;
  int fwd_stage;
  int bwd_index;
  int bwd_order[$];

  // Coverage of the cases the test is meant to reach
  int unsigned hold_cycles;
  int unsigned overflow_pulses;
  int unsigned word2_reads_dec1;
  int unsigned word2_reads_dec2;
  int unsigned extr_writes;
  int unsigned first_pass_reads;
  int unsigned write_cycles;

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

  function automatic int pi_of(int k, int f1, int f2, int i);
    longint unsigned value;
    value = (longint'(f1) * longint'(i) + longint'(f2) * longint'(i) * longint'(i)) % longint'(k);
    return int'(value);
  endfunction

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

  function automatic int ones(logic [7:0] bits);
    return $countones(bits);
  endfunction

  // MONITOR
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      check(
          word1_rd_cs == '0 && word1_wr_cs == '0 && word2_rd_cs == '0 &&
            word2_wr_cs == '0 && extr_rd_cs == '0 && extr_wr_cs == '0,
          "no chip select while reset is asserted");
      expected_reads.delete();
    end else begin
      // Outputs of earlier reads
      if (out_valid) begin
        if (expected_reads.size() == 0) begin
          check(1'b0, "read data without a read");
        end else begin
          expected_read_t expected;
          expected = expected_reads.pop_front();
          check(cycle - expected.cycle == RD_LATENCY, $sformatf(
                "read latency %0d", cycle - expected.cycle));
          for (int t = 0; t < LANES; t++) begin
            check(
                out_data[t].systematic == expected.data[t].systematic &&
                  out_data[t].parity == expected.data[t].parity,
                $sformatf(
                "lane %0d LLRs %0d %0d, expected %0d %0d",
                t,
                out_data[t].systematic,
                out_data[t].parity,
                expected.data[t].systematic,
                expected.data[t].parity
                ));
            if (expected.extr_known[t]) begin
              check(
                  out_data[t].apriori == expected.data[t].apriori &&
                    out_data[t].hard == expected.data[t].hard &&
                    out_data[t].decided == expected.data[t].decided,
                  $sformatf(
                  "lane %0d extrinsic word %h, expected %h",
                  t,
                  {
                    out_data[t].decided, out_data[t].hard, out_data[t].apriori
                  },
                  {
                    expected.data[t].decided, expected.data[t].hard, expected.data[t].apriori
                  }
                  ));
            end
          end
        end
      end else begin
        check(expected_reads.size() == 0 || cycle - expected_reads[0].cycle < RD_LATENCY,
              "read data missing");
      end

      if (set_loaded[dec_set]) begin
        for (int i = 0; i < TAIL_VALUES; i++) begin
          check(tail[i] == model_tail[dec_set][i], $sformatf("tail %0d", i));
        end
      end

      // Chip selects of this cycle
      check(word1_rd_cs[dec_set] == (rd_valid ? '1 : '0) && word1_rd_cs[!dec_set] == '0,
            "word-1 reads on the four banks of the decode set only");
      check(
          word2_rd_cs[dec_set] == (rd_valid && rd_interleave ? '1 : '0) &&
            word2_rd_cs[!dec_set] == '0,
          "parity-2 reads in the second decoder only");
      for (int b = 0; b < LANES; b++) begin
        check(extr_rd_cs[b] == (rd_valid && rd_extrinsic ? (rd_row[0] ? 2'b10 : 2'b01) : 2'b00),
              $sformatf("extrinsic read on one half of bank %0d", b));
        check((extr_rd_cs[b] & extr_wr_cs[b]) == '0, "read and write on one half-bank");
      end
      check(word1_wr_cs[!load_set] == '0 && word2_wr_cs[!load_set] == '0,
            "load writes the load set only");
      check(word1_wr_cs[load_set] == ld1_valid && word2_wr_cs[load_set] == ld2_valid,
            "load chip selects follow the load ports");
      check(
          acc_llr_rd == {word2_rd_cs[0] | word2_rd_cs[1], word1_rd_cs[0] | word1_rd_cs[1]} &&
            acc_llr_wr == {word2_wr_cs[0] | word2_wr_cs[1], word1_wr_cs[0] | word1_wr_cs[1]} &&
            acc_extr_rd == extr_rd_cs && acc_extr_wr == extr_wr_cs,
          "access strobes follow the chip selects");
      if (rd_valid && !rd_extrinsic) begin
        first_pass_reads++;
      end
      if (rd_valid) begin
        if (rd_interleave) begin
          word2_reads_dec2 += ones(8'(word2_rd_cs));
        end else begin
          word2_reads_dec1 += ones(8'(word2_rd_cs));
        end
      end
      extr_writes += ones(8'(extr_wr_cs));
      hold_cycles += !wr_idle;
      overflow_pulses += hold_overflow;

      // New reads, against the state before this cycle's writes
      if (rd_valid) begin
        expected_read_t expected;
        expected.cycle = cycle;
        for (int t = 0; t < LANES; t++) begin
          int bank;
          bank = rd_interleave ? int'(rd_bank[t]) : t;
          expected.data[t].systematic = model_sys[dec_set][bank][rd_row];
          expected.data[t].parity = rd_interleave ? model_par2[dec_set][t][rd_row_nat] :
              model_par1[dec_set][bank][rd_row];
          expected.data[t].apriori = model_extr[bank][rd_row].extrinsic;
          expected.data[t].hard = model_extr[bank][rd_row].hard;
          expected.data[t].decided = model_extr[bank][rd_row].decided;
          expected.extr_known[t] = model_extr_known[bank][rd_row] && rd_extrinsic;
        end
        expected_reads.push_back(expected);

        // The lanes must name the positions of the decoder's stage
        if (qpp_mode) begin
          int seg_len;
          seg_len = job_k / LANES;
          for (int t = 0; t < LANES; t++) begin
            int position;
            position = rd_interleave ? pi_of(job_k, job_f1, job_f2, t * seg_len + fwd_stage) :
                t * seg_len + fwd_stage;
            check(
                int'(rd_row) == position % seg_len && int'(rd_row_nat) == fwd_stage &&
                  (!rd_interleave || int'(rd_bank[t]) == position / seg_len),
                $sformatf("read address of lane %0d at stage %0d", t, fwd_stage));
          end
          fwd_stage++;
        end
      end

      if (wr_valid) begin
        write_cycles++;
        if (qpp_mode) begin
          int seg_len;
          int stage;
          seg_len = job_k / LANES;
          stage   = bwd_order[bwd_index];
          for (int t = 0; t < LANES; t++) begin
            int position;
            position = interleave ? pi_of(job_k, job_f1, job_f2, t * seg_len + stage) :
                t * seg_len + stage;
            check(int'(wr_row) == position % seg_len && int'(wr_bank[t]) == position / seg_len,
                  $sformatf("write address of lane %0d at stage %0d", t, stage));
          end
          bwd_index++;
        end
        for (int t = 0; t < LANES; t++) begin
          model_extr[wr_bank[t]][wr_row] = wr_data[t];
          model_extr_known[wr_bank[t]][wr_row] = 1'b1;
        end
      end

      for (int b = 0; b < LANES; b++) begin
        if (ld1_valid[b]) begin
          if (ld1_field[b] == LLR_FIELD_SYS) begin
            model_sys[load_set][b][ld1_row[b]] = ld1_value[b];
          end else begin
            model_par1[load_set][b][ld1_row[b]] = ld1_value[b];
          end
        end
        if (ld2_valid[b]) begin
          model_par2[load_set][b][ld2_row[b]] = ld2_value[b];
        end
      end
      if (tail_valid) begin
        model_tail[load_set][tail_index] = tail_value;
      end
    end
  end

  // LOAD
  bit abort;

  task automatic load_llr_set(int set, int k);
    int seg_len;
    int ld1_queue[LANES][$];
    int ld2_queue[LANES][$];
    int tail_queue[$];
    bit busy;
    seg_len = k / LANES;
    set_loaded[set] = 1'b0;
    for (int b = 0; b < LANES; b++) begin
      ld1_queue[b].delete();
      ld2_queue[b].delete();
      for (int row = 0; row < seg_len; row++) begin
        ld1_queue[b].push_back(2 * row);
        ld1_queue[b].push_back(2 * row + 1);
        ld2_queue[b].push_back(row);
      end
      ld1_queue[b].shuffle();
      ld2_queue[b].shuffle();
    end
    for (int i = 0; i < TAIL_VALUES; i++) begin
      tail_queue.push_back(i);
    end
    tail_queue.shuffle();

    @(negedge clk);
    load_set = set[0];
    busy = 1'b1;
    while (busy && !abort) begin
      busy = tail_queue.size() != 0;
      for (int b = 0; b < LANES; b++) begin
        ld1_valid[b] = 1'b0;
        ld2_valid[b] = 1'b0;
        if (ld1_queue[b].size() != 0 && $urandom_range(99) < 80) begin
          int item;
          item = ld1_queue[b].pop_front();
          ld1_valid[b] = 1'b1;
          ld1_field[b] = item[0] ? LLR_FIELD_PAR1 : LLR_FIELD_SYS;
          ld1_row[b] = ROW_W'(item >> 1);
          ld1_value[b] = CH_W'($urandom);
        end
        if (ld2_queue[b].size() != 0 && $urandom_range(99) < 80) begin
          ld2_valid[b] = 1'b1;
          ld2_row[b]   = ROW_W'(ld2_queue[b].pop_front());
          ld2_value[b] = CH_W'($urandom);
        end
        busy |= ld1_queue[b].size() != 0 || ld2_queue[b].size() != 0 || ld1_valid[b] ||
            ld2_valid[b];
      end
      tail_valid = 1'b0;
      if (tail_queue.size() != 0 && $urandom_range(99) < 50) begin
        tail_valid = 1'b1;
        tail_index = 4'(tail_queue.pop_front());
        tail_value = CH_W'($urandom);
      end
      busy |= tail_valid;
      @(negedge clk);
    end
    ld1_valid = '0;
    ld2_valid = '0;
    tail_valid = 1'b0;
    set_loaded[set] = !abort;
  endtask

  // DECODE
  task automatic setup_qpp(int k, int f1, int f2);
    @(negedge clk);
    qpp_setup = 1'b1;
    qpp_k = K_W'(k);
    qpp_f1 = QPP_F_W'(f1);
    qpp_f2 = QPP_F_W'(f2);
    @(negedge clk);
    qpp_setup = 1'b0;
    while (!qpp_setup_done && !abort) begin
      @(negedge clk);
    end
    job_k  = k;
    job_f1 = f1;
    job_f2 = f2;
  endtask

  task automatic forward_pass(int seg_len);
    fwd_stage = 0;
    fwd_start = 1'b1;
    for (int n = 1; n < seg_len && !abort; n++) begin
      @(negedge clk);
      fwd_start = 1'b0;
      fwd_step  = 1'b1;
    end
    @(negedge clk);
    fwd_start = 1'b0;
    fwd_step  = 1'b0;
  endtask

  // Writes trail the reads by at least one window, as in the engines
  task automatic backward_pass(int seg_len, int delay, int stall_percent);
    repeat (delay) @(negedge clk);
    backward_order(seg_len, bwd_order);
    bwd_index = 0;
    for (int n = 0; n < seg_len && !abort; n++) begin
      for (int t = 0; t < LANES; t++) begin
        bwd_data_next[t] = extr_word_t'($urandom);
      end
      if (n == 0) begin
        bwd_start = 1'b1;
      end else begin
        bwd_step = 1'b1;
      end
      @(negedge clk);
      bwd_start = 1'b0;
      bwd_step  = 1'b0;
      while ($urandom_range(
          99
      ) < stall_percent) begin
        @(negedge clk);
      end
    end
  endtask

  task automatic half_iteration(int k, bit second, int delay, int stall_percent);
    int seg_len;
    seg_len = k / LANES;
    @(negedge clk);
    interleave = second;
    fork
      forward_pass(seg_len);
      backward_pass(seg_len, delay, stall_percent);
    join
    while ((!wr_idle || expected_reads.size() != 0) && !abort) begin
      @(negedge clk);
    end
  endtask

  task automatic decode_job(int set, int k, int f1, int f2);
    int seg_len;
    seg_len = k / LANES;
    @(negedge clk);
    dec_set  = set[0];
    qpp_mode = 1'b1;
    setup_qpp(k, f1, f2);
    for (int h = 1; h <= HALF_ITERATIONS && !abort; h++) begin
      int window;
      window = seg_len < WIN_LEN ? seg_len : WIN_LEN;
      rd_extrinsic = (h != 1);
      half_iteration(k, h % 2 == 0, window + 1 + $urandom_range(6), $urandom_range(1) ? 0 : 20);
    end
  endtask

  // DIRECTED CASES
  task automatic direct_idle();
    direct_rd_valid = 1'b0;
    direct_wr_valid = 1'b0;
  endtask

  task automatic direct_read(int row, bit second);
    direct_rd_valid = 1'b1;
    direct_rd_interleave = second;
    direct_rd_row = ROW_W'(row);
    direct_rd_row_nat = ROW_W'(row);
    direct_rd_bank = {2'd0, 2'd1, 2'd2, 2'd3};
  endtask

  task automatic direct_write(int row);
    direct_wr_valid = 1'b1;
    direct_wr_row   = ROW_W'(row);
    direct_wr_bank  = {2'd1, 2'd3, 2'd0, 2'd2};
    for (int t = 0; t < LANES; t++) begin
      direct_wr_data[t] = extr_word_t'($urandom);
    end
  endtask

  // A write that meets a read on its half waits one cycle and is then read back
  task automatic single_collision();
    bit idle_seen;
    qpp_mode = 1'b0;
    @(negedge clk);
    direct_read(10, 1'b1);
    direct_write(12);
    @(negedge clk);
    check(!wr_idle, "held write makes the memory busy");
    direct_read(13, 1'b0);
    direct_wr_valid = 1'b0;
    @(negedge clk);
    check(wr_idle, "held write drains in the next cycle");
    direct_idle();
    @(negedge clk);
    direct_read(12, 1'b1);
    @(negedge clk);
    direct_idle();
    repeat (RD_LATENCY + 1) @(negedge clk);

    // Back-to-back collisions on alternating halves drain one a cycle
    for (int n = 0; n < 8; n++) begin
      direct_read(100 + n, n % 2);
      direct_write(200 + n);
      @(negedge clk);
    end
    direct_idle();
    idle_seen = 1'b0;
    repeat (2) begin
      @(negedge clk);
      idle_seen |= wr_idle;
    end
    check(idle_seen, "alternating collisions leave the holding registers empty");
    for (int n = 0; n < 8; n++) begin
      direct_read(200 + n, 1'b1);
      @(negedge clk);
    end
    direct_idle();
    repeat (RD_LATENCY + 1) @(negedge clk);
  endtask

  // A write meeting no read on its half goes at once, also beside a held write to the other half
  task automatic free_writes();
    qpp_mode = 1'b0;
    @(negedge clk);
    direct_read(30, 1'b0);
    direct_write(32);
    @(negedge clk);
    check(!wr_idle, "write to the half being read is held");
    direct_rd_valid = 1'b0;
    direct_write(35);
    @(negedge clk);
    check(wr_idle, "held write and a write to the other half go together");
    direct_write(34);
    @(negedge clk);
    check(wr_idle, "write to the half of the last held row goes at once");
    direct_idle();
    @(negedge clk);
    for (int row = 32; row < 36; row++) begin
      direct_read(row, 1'b1);
      @(negedge clk);
    end
    direct_idle();
    repeat (RD_LATENCY + 1) @(negedge clk);
  endtask

  // Two collisions in a row on one half overflow the holding register
  task automatic overflow_case();
    int pulses;
    qpp_mode = 1'b0;
    @(negedge clk);
    direct_read(20, 1'b0);
    direct_write(22);
    @(negedge clk);
    direct_read(24, 1'b0);
    direct_write(26);
    @(negedge clk);
    direct_idle();
    pulses = 0;
    repeat (3) begin
      pulses += hold_overflow;
      @(negedge clk);
    end
    check(pulses == 1, $sformatf("o_hold_overflow pulsed %0d times", pulses));
  endtask

  // Reset in the middle of a decode that overlaps a load
  task automatic reset_in_traffic(int k, int f1, int f2);
    load_llr_set(0, k);
    fork
      decode_job(0, k, f1, f2);
      load_llr_set(1, k);
      begin
        repeat (k / LANES + 40) @(negedge clk);
        abort = 1'b1;
        rst_n = 1'b0;
      end
    join
    fwd_start = 1'b0;
    fwd_step  = 1'b0;
    bwd_start = 1'b0;
    bwd_step  = 1'b0;
    qpp_mode  = 1'b0;
    direct_idle();
    repeat (2) @(negedge clk);
    check(!out_valid && wr_idle && !hold_overflow, "outputs are idle while reset is asserted");
    for (int b = 0; b < LANES; b++) begin
      for (int row = 0; row < SEG_MAX; row++) begin
        model_extr_known[b][row] = 1'b0;
      end
    end

    // Read and write in the first cycle after the reset
    rst_n = 1'b1;
    abort = 1'b0;
    direct_read(3, 1'b1);
    direct_write(4);
    @(negedge clk);
    direct_idle();
    repeat (RD_LATENCY + 1) @(negedge clk);
    check(expected_reads.size() == 0, "read in the first cycle after reset answered");
  endtask

  // SEQUENCE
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

  function automatic int table_index(int k);
    for (int i = 0; i < TABLE_SIZE; i++) begin
      if (table_k[i] == k) begin
        return i;
      end
    end
    return 0;
  endfunction

  initial begin
    int seed;
    int jobs [$];
    rst_n = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    abort = 1'b0;
    qpp_mode = 1'b1;
    qpp_setup = 1'b0;
    interleave = 1'b0;
    fwd_start = 1'b0;
    fwd_step = 1'b0;
    bwd_start = 1'b0;
    bwd_step = 1'b0;
    load_set = 1'b1;
    dec_set = 1'b0;
    ld1_valid = '0;
    ld2_valid = '0;
    tail_valid = 1'b0;
    rd_extrinsic = 1'b1;
    direct_idle();
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
    end
    read_table();
    check(u_dut.LLRMEM_RD_LATENCY == RD_LATENCY, "read latency constant");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if ($test$plusargs("overflow")) begin
      load_llr_set(0, 512);
      dec_set = 1'b0;
      overflow_case();
      $display("overflow test: %0d passed, %0d failed", passed, failed);
      $finish;
    end

    // Jobs in order, each load overlapping the previous decode
    jobs = '{40, 48, 1008, 6144, 104, 4160};
    for (int n = 0; n < 3; n++) begin
      jobs.push_back(table_k[$urandom_range(TABLE_SIZE-1)]);
    end
    load_llr_set(0, jobs[0]);
    foreach (jobs[n]) begin
      int i;
      i = table_index(jobs[n]);
      fork
        decode_job(n % 2, table_k[i], table_f1[i], table_f2[i]);
        if (n + 1 < jobs.size()) begin
          load_llr_set((n + 1) % 2, jobs[n+1]);
        end
      join
      $display("K = %0d decoded from set %0d: %0d passed, %0d failed", jobs[n], n % 2, passed,
               failed);
    end

    check(first_pass_reads != 0, "first half-iterations read no extrinsic word");
    rd_extrinsic = 1'b1;

    // Directed reads stay inside a fully loaded set
    load_llr_set(0, 6144);
    dec_set = 1'b0;
    single_collision();
    free_writes();
    $display("hold cycles %0d, parity-2 reads in decoder 1 %0d and decoder 2 %0d", hold_cycles,
             word2_reads_dec1, word2_reads_dec2);
    check(word2_reads_dec1 == 0 && word2_reads_dec2 != 0, "parity-2 sleeps in decoder 1");
    check(hold_cycles != 0 && overflow_pulses == 0, "collisions absorbed without overflow");
    check(extr_writes == LANES * write_cycles, "every extrinsic write lands once");

    reset_in_traffic(2048, 31, 64);
    load_llr_set(1, 512);
    decode_job(1, 512, 31, 64);
    check(overflow_pulses == 0, "no overflow after the reset");
    $display("tb_stn_llrmem: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "tb_stn_llrmem failed");
    end
    $finish;
  end

endmodule
