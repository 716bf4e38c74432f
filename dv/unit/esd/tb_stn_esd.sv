module tb_stn_esd;

  import stn_pkg::*;
  import stn_model_pkg::*;
  import stn_esd_tb_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam int RECORD_DEPTH = 2 * WIN_LEN;
  localparam int RECORD_WINDOW = RECORD_DEPTH;  // cycles a record entry stays readable
  localparam int CASES_SHOWN = 20;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // ENGINES
  logic flush;
  logic start;
  logic dec;
  logic [SEG_W-1:0] seg_len;
  logic [ESD_THRESH_W-1:0] thresh;
  logic decide;
  logic read_words;
  logic fwd_valid;
  metric_vec_t fwd_alpha[LANES];
  logic fwd_write[LANES];
  metric_vec_t fwd_alpha_out[LANES];
  logic fwd_decided[LANES];
  logic fwd_accept[LANES];
  logic [STATE_W-1:0] fwd_state[LANES];
  logic [5:0] bwd_addr[LANES];
  logic bwd_decided[LANES];
  logic [STATE_W-1:0] bwd_state[LANES];
  logic [5:0] bit_addr[LANES];
  logic bit_valid[LANES];
  logic bit_value[LANES];
  logic acc_rd[LANES];
  logic acc_wr[LANES];

  for (genvar t = 0; t < LANES; t++) begin : g_engine
    stn_esd u_esd (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_flush         (flush),
        .i_start         (start),
        .i_dec           (dec),
        .i_seg_len       (seg_len),
        .i_thresh        (thresh),
        .i_decide        (decide),
        .i_read          (read_words),
        .i_origin        (t == 0),
        .i_fwd_valid     (fwd_valid),
        .i_fwd_alpha     (fwd_alpha[t]),
        .o_fwd_write     (fwd_write[t]),
        .o_fwd_alpha     (fwd_alpha_out[t]),
        .o_fwd_decided   (fwd_decided[t]),
        .o_fwd_accept    (fwd_accept[t]),
        .o_fwd_state     (fwd_state[t]),
        .i_bwd_addr      (bwd_addr[t]),
        .o_bwd_decided   (bwd_decided[t]),
        .o_bwd_state     (bwd_state[t]),
        .i_bit_addr      (bit_addr[t]),
        .o_bit_valid     (bit_valid[t]),
        .o_bit           (bit_value[t]),
        .o_acc_decided_rd(acc_rd[t]),
        .o_acc_decided_wr(acc_wr[t])
    );
  end

  // RANDOM NUMBERS
  stn_rng rng;

  function automatic int range(int low, int high);
    return low + int'(rng.next32() % (high - low + 1));
  endfunction

  // CHECK BOOKKEEPING
  int checks = 0;
  int errors = 0;
  int job_errors = 0;
  int jobs_passed = 0;
  int jobs_failed = 0;
  int seed;
  string job_name;
  int job_index = 0;
  int half_index = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  int cover_count[string];

  function automatic void count_cover(string name, int n = 1);
    if (!cover_count.exists(name)) cover_count[name] = 0;
    cover_count[name] += n;
  endfunction

  function automatic void check(bit ok, int engine, string field, string expected, string seen);
    checks++;
    if (ok) return;
    errors++;
    job_errors++;
    if (errors <= CASES_SHOWN) begin
      $display("CASE seed %0d job %0d (%s) half %0d engine %0d cycle %0d: %s expected %s seen %s",
               seed, job_index, job_name, half_index, engine, cycle, field, expected, seen);
    end
  endfunction

  // STAGE RECORD AS THE TESTBENCH EXPECTS IT
  bit record_known[LANES][RECORD_DEPTH];
  longint record_cycle[LANES][RECORD_DEPTH];  // cycle f_j in which the entry was written
  int record_stage[LANES][RECORD_DEPTH];
  int record_state[LANES][RECORD_DEPTH];  // -1 undecided
  int record_bit[LANES][RECORD_DEPTH];  // -1 none

  function automatic void forget_records();
    foreach (record_known[t, a]) record_known[t][a] = 1'b0;
  endfunction

  // ONE PASS
  esd_segment_ref segment[LANES];
  int w;

  // Stage j of a segment in the order the backward unit reads it
  function automatic int backward_stage(int index);
    int window;
    int window_len;
    window = index / WIN_LEN;
    window_len = (WIN_LEN * (window + 1) <= w) ? WIN_LEN : w - WIN_LEN * window;
    return WIN_LEN * window + (window_len - 1 - (index - WIN_LEN * window));
  endfunction

  // Next cycle with reset and flush released and the pass-level inputs
  // driven with noise, because they are only sampled with i_start
  task automatic next_cycle();
    @(negedge clk);
    rst_n = 1'b1;
    flush = 1'b0;
    start = 1'b0;
    dec = 1'(range(0, 1));
    seg_len = SEG_W'(range(0, 2047));
    thresh = ESD_THRESH_W'(range(0, 255));
    decide = 1'(range(0, 1));
    read_words = 1'(range(0, 1));
    fwd_valid = 1'b0;
    for (int t = 0; t < LANES; t++) begin
      for (int s = 0; s < STATES; s++) fwd_alpha[t][s] = MET_W'(range(0, 1023));
      bwd_addr[t] = 6'(range(0, RECORD_DEPTH - 1));
      bit_addr[t] = 6'(range(0, RECORD_DEPTH - 1));
    end
  endtask

  // Cycles between passes, every output checked
  task automatic idle(int cycles);
    bit no_access[LANES];
    repeat (cycles) begin
      next_cycle();
      #1;
      check_cycle(-1, no_access, no_access);
    end
  endtask

  // Check the outputs of one cycle, after the inputs of the cycle are driven
  task automatic check_cycle(int stage, bit expect_rd[LANES], bit expect_wr[LANES]);
    string expected;
    string seen;
    int a;
    longint age;
    for (int t = 0; t < LANES; t++) begin
      // forward side
      if (stage >= 0) begin
        check(fwd_decided[t] == (segment[t].state_of(stage) >= 0), t,
              $sformatf("o_fwd_decided of stage %0d", stage),
              $sformatf("%0d", segment[t].state_of(stage) >= 0), $sformatf("%0d", fwd_decided[t]));
        check(fwd_accept[t] == (segment[t].accepted[stage] >= 0), t,
              $sformatf("o_fwd_accept of stage %0d", stage),
              $sformatf("%0d", segment[t].accepted[stage] >= 0), $sformatf("%0d", fwd_accept[t]));
        check(int'(fwd_state[t]) == ((segment[t].state_of(stage) >= 0) ? segment[t].state_of(stage) : 0),
              t, $sformatf("o_fwd_state of stage %0d", stage),
              $sformatf("%0d", segment[t].state_of(stage)), $sformatf("%0d", fwd_state[t]));
        check(fwd_write[t] == !segment[t].skip[stage], t, $sformatf("o_fwd_write of stage %0d", stage),
              $sformatf("%0d", !segment[t].skip[stage]), $sformatf("%0d", fwd_write[t]));
        if (!segment[t].skip[stage]) begin
          for (int s = 0; s < STATES; s++) begin
            check(int'(fwd_alpha_out[t][s]) == segment[t].vector[stage][s], t,
                  $sformatf("o_fwd_alpha[%0d] of stage %0d", s, stage),
                  $sformatf("%0d", segment[t].vector[stage][s]), $sformatf("%0d", fwd_alpha_out[t][s]));
          end
        end
      end else begin
        check(!fwd_write[t] && !fwd_accept[t], t, "o_fwd_write and o_fwd_accept without a stage",
              "0 0", $sformatf("%0d %0d", fwd_write[t], fwd_accept[t]));
      end

      // memory strobes
      check(acc_rd[t] == expect_rd[t], t, "o_acc_decided_rd", $sformatf("%0d", expect_rd[t]),
            $sformatf("%0d", acc_rd[t]));
      check(acc_wr[t] == expect_wr[t], t, "o_acc_decided_wr", $sformatf("%0d", expect_wr[t]),
            $sformatf("%0d", acc_wr[t]));

      // stage record, in the windows the port table gives
      a = bwd_addr[t];
      age = cycle - record_cycle[t][a];
      if (record_known[t][a] && age >= 1 && age <= RECORD_WINDOW) begin
        expected = $sformatf("%0d/%0d", record_state[t][a] >= 0, record_state[t][a]);
        seen = $sformatf("%0d/%0d", bwd_decided[t], bwd_decided[t] ? int'(bwd_state[t]) : -1);
        check(bwd_decided[t] == (record_state[t][a] >= 0) &&
              (!bwd_decided[t] || int'(bwd_state[t]) == record_state[t][a]), t,
              $sformatf("o_bwd_decided/state of stage %0d", record_stage[t][a]), expected, seen);
        count_cover("record_read");
      end
      a = bit_addr[t];
      age = cycle - record_cycle[t][a];
      if (record_known[t][a] && age >= 2 && age <= RECORD_WINDOW) begin
        expected = $sformatf("%0d/%0d", record_bit[t][a] >= 0, record_bit[t][a]);
        seen = $sformatf("%0d/%0d", bit_valid[t], bit_valid[t] ? int'(bit_value[t]) : -1);
        check(bit_valid[t] == (record_bit[t][a] >= 0) &&
              (!bit_valid[t] || int'(bit_value[t]) == record_bit[t][a]), t,
              $sformatf("o_bit_valid/o_bit of stage %0d", record_stage[t][a]), expected, seen);
        if (record_bit[t][a] >= 0) count_cover("decided_bit_read");
      end
    end
  endtask

  // Record entry of stage j written at the end of its cycle
  function automatic void write_record(int stage);
    int a;
    for (int t = 0; t < LANES; t++) begin
      a = stage % RECORD_DEPTH;
      record_known[t][a] = 1'b1;
      record_cycle[t][a] = cycle;
      record_stage[t][a] = stage;
      record_state[t][a] = segment[t].state_of(stage);
      record_bit[t][a] = segment[t].dbit[stage];
    end
  endfunction

  // One half-iteration on every engine. cut_at > 0 cuts it that many cycles
  // after the start, by a flush or by a reset of cut_length cycles, and the
  // cut pass is not checked from the cut cycle on. The cut is left asserted,
  // so the next start falls in the first cycle after it.
  task automatic run_pass(int dec_value, bit decide_value, bit read_value, int thresh_value,
                          int cut_at, bit cut_by_reset, int cut_length, bit tight);
    int first_offset;
    int l0;
    int last_offset;
    int stage_at[];
    int bwd_at[];
    bit rd_at[LANES][];
    bit wr_at[LANES][];
    bit rd_now[LANES];
    bit wr_now[LANES];
    int stage;
    int e;
    int index;

    // schedule relative to the start cycle
    first_offset = tight ? 3 : range(3, 8);
    l0 = (w < WIN_LEN) ? w : WIN_LEN;
    last_offset = first_offset + l0 + w + 1;
    stage_at = new[last_offset + 2];
    bwd_at = new[last_offset + 2];
    foreach (stage_at[i]) begin
      stage_at[i] = -1;
      bwd_at[i] = -1;
    end
    for (int j = 0; j < w; j++) stage_at[first_offset+j] = j;
    for (int b = 0; b < w; b++) bwd_at[first_offset+l0+b] = backward_stage(b);
    for (int t = 0; t < LANES; t++) begin
      rd_at[t] = new[last_offset + 2];
      foreach (segment[t].reads[n]) begin
        index = segment[t].reads[n] % DSTATE_WORDS;
        rd_at[t][(index < 2) ? index + 1 : first_offset + DSTATE_PER_WORD * index - 7] = 1'b1;
      end
      wr_at[t] = new[last_offset + 2];
      foreach (segment[t].writes[n]) begin
        index = segment[t].writes[n] % DSTATE_WORDS;
        e = DSTATE_PER_WORD * index + DSTATE_PER_WORD - 1;
        if (e > w - 1) e = w - 1;
        wr_at[t][first_offset+e+1] = 1'b1;
      end
    end

    for (int offset = 0; offset <= last_offset; offset++) begin
      next_cycle();
      if (offset == 0) begin
        start = 1'b1;
        dec = 1'(dec_value);
        seg_len = SEG_W'(w);
        thresh = ESD_THRESH_W'(thresh_value);
        decide = decide_value;
        read_words = read_value;
      end
      stage = stage_at[offset];
      if (stage >= 0) begin
        fwd_valid = 1'b1;
        for (int t = 0; t < LANES; t++) begin
          for (int s = 0; s < STATES; s++) fwd_alpha[t][s] = MET_W'(segment[t].alpha[stage][s]);
        end
      end
      for (int t = 0; t < LANES; t++) begin
        if (bwd_at[offset] >= 0) bwd_addr[t] = 6'(bwd_at[offset] % RECORD_DEPTH);
        if (offset > 0 && bwd_at[offset-1] >= 0) bit_addr[t] = 6'(bwd_at[offset-1] % RECORD_DEPTH);
        rd_now[t] = rd_at[t][offset];
        wr_now[t] = wr_at[t][offset];
      end

      // the cut leaves only the rule that no memory access happens in reset
      if (cut_at > 0 && offset == cut_at) begin
        if (cut_by_reset) begin
          rst_n = 1'b0;
          #1;
          for (int t = 0; t < LANES; t++) begin
            check(!acc_rd[t] && !acc_wr[t], t, "memory strobes in reset", "0 0",
                  $sformatf("%0d %0d", acc_rd[t], acc_wr[t]));
          end
          for (int n = 1; n < cut_length; n++) begin
            next_cycle();
            rst_n = 1'b0;
            #1;
            for (int t = 0; t < LANES; t++) begin
              check(!acc_rd[t] && !acc_wr[t], t, "memory strobes in reset", "0 0",
                    $sformatf("%0d %0d", acc_rd[t], acc_wr[t]));
            end
          end
          count_cover("reset_mid_pass");
        end else begin
          flush = 1'b1;
          count_cover("flush_mid_pass");
        end
        forget_records();
        return;
      end

      #1;
      check_cycle(stage, rd_now, wr_now);
      if (stage >= 0) write_record(stage);
    end
  endtask

  // JOBS
  typedef enum {
    SOURCE_RANDOM,
    SOURCE_SISO
  } source_e;

  typedef struct {
    string   name;
    int      k;
    source_e source;
    real     es_n0_db;
    bit      max_log;
    int      strong_percent;  // random source
    bit      esd;
    int      thresh;
    int      start_iter;
    int      halves;
    int      cut_half;  // half-iteration that is cut, 0 for none
    int      cut_at;
    bit      cut_by_reset;
    bit      tight;  // every start at the earliest cycle
    bit      off_start;  // engine 0's path leaves a state that state 0 cannot reach
  } job_t;

  esd_siso_source   siso;
  esd_random_source random_source[LANES];
  int               alpha_of[LANES][][8];
  int               last_w = 0;
  int               decided_in_memory = 0;  // stages the previous job left decided
  bit               cut_pending = 1'b0;

  function automatic void model_cross_check(int dec_value);
    int expected;
    for (int t = 0; t < LANES; t++) begin
      for (int j = 0; j < w; j++) begin
        expected = siso.probe.decided_state(dec_value, t * w + j);
        if (expected != segment[t].state[dec_value][j]) begin
          check(1'b0, t, $sformatf("model decided state of stage %0d", j), $sformatf("%0d", expected),
                $sformatf("%0d (testbench reference)", segment[t].state[dec_value][j]));
        end
      end
      check(siso.probe.dstate_reads[t] == segment[t].reads.size() &&
            siso.probe.dstate_writes[t] == segment[t].writes.size(), t,
            "model decided-state reads/writes", $sformatf("%0d/%0d", siso.probe.dstate_reads[t],
            siso.probe.dstate_writes[t]), $sformatf("%0d/%0d (testbench reference)",
            segment[t].reads.size(), segment[t].writes.size()));
    end
  endfunction

  function automatic void count_pass_covers(bit decide_value, bit read_value, int thresh_value);
    for (int t = 0; t < LANES; t++) begin
      for (int j = 0; j < w; j++) begin
        if (segment[t].accepted[j] >= 0) begin
          count_cover("accepted");
          if (j == 2) count_cover("accepted_at_stage_2");
          if (j == w - 1) count_cover("accepted_at_last_stage");
          if (segment[t].possible[j] != 8'hFF) count_cover("accepted_with_possible_set");
        end
        if (segment[t].cand[j] >= 0 && !segment[t].possible[j][segment[t].cand[j]])
          count_cover("candidate_rejected");
        if (segment[t].prev[j] >= 0) count_cover("decided_earlier");
        if (segment[t].dbit[j] >= 0) count_cover("decided_bit");
        if (!segment[t].skip[j] && segment[t].possible[j] != 8'hFF) count_cover("vector_masked");
        if (t == 0 && j == 2 && segment[t].cand[j] >= 0 && segment[t].cand[j] % 2 == 1 &&
            !segment[t].possible[j][segment[t].cand[j]])
          count_cover("stage_2_rejected_by_start_state");
        if (t == 0 && j == 1 && decide_value && !segment[t].skip[j]) begin
          foreach (segment[t].vector[j][s]) begin
            if (segment[t].vector[j][s] != (segment[t].alpha[j][s] & 1023)) begin
              count_cover("stage_1_masked_by_start_state");
              break;
            end
          end
        end
        if (j < 2 && decide_value && segment[t].prev[j] < 0 &&
            stn_esd_model::candidate(segment[t].alpha[j], thresh_value) >= 0)
          count_cover("candidate_at_stage_0_or_1");
      end
      if (read_value && segment[t].writes.size() > 0) count_cover("words_written_in_later_pass");
      if (read_value && segment[t].writes.size() == 0) count_cover("no_word_written_in_later_pass");
      if (read_value && segment[t].reads.size() < segment[t].words) count_cover("unused_word_not_read");
    end
    if (thresh_value == 0 && decide_value) count_cover("threshold_0");
    if (thresh_value == 255 && decide_value) count_cover("threshold_255");
  endfunction

  task automatic run_job(job_t job);
    int dec_value;
    bit decide_value;
    bit read_value;
    int decided_now;
    int vector[8];
    job_name = job.name;
    job_errors = 0;
    w = job.k / LANES;
    for (int t = 0; t < LANES; t++) segment[t] = new(w, t == 0);
    if (job.source == SOURCE_SISO) begin
      siso = new(job.k, job.es_n0_db, job.max_log, longint'(rng.next32()));
    end else begin
      // An off-start path begins in state 4 to 7, so stage 2 is odd and not in F_2(0)
      for (int t = 0; t < LANES; t++) begin
        random_source[t] = new(longint'(rng.next32()), w, (job.off_start && t == 0) ? range(4, 7) : -1);
      end
    end
    if (decided_in_memory > 0 && last_w == w && job.esd && job.start_iter == 1) begin
      count_cover("memory_left_by_previous_job");
    end
    if (job_index == 0 && job.esd) count_cover("memory_random_after_reset");

    for (int h = 1; h <= job.halves; h++) begin
      half_index = h;
      dec_value = (h - 1) % 2;
      decide_value = job.esd && h >= 2 * job.start_iter - 1;
      read_value = job.esd && h >= 2 * job.start_iter + 1;

      // forward metrics of every engine
      if (job.source == SOURCE_SISO) begin
        siso.run_half(h, decide_value, decide_value && !read_value, job.thresh);
      end
      for (int t = 0; t < LANES; t++) begin
        alpha_of[t] = new[w];
        for (int j = 0; j < w; j++) begin
          if (job.source == SOURCE_SISO) siso.probe.alpha_at(t * w + j, vector);
          else random_source[t].next_vector(j, job.thresh, job.strong_percent, vector);
          alpha_of[t][j] = vector;
        end
        segment[t].pass(dec_value, decide_value, read_value, job.thresh, alpha_of[t]);
      end

      if (h == job.cut_half) begin
        run_pass(dec_value, decide_value, read_value, job.thresh, job.cut_at, job.cut_by_reset,
                 range(1, 3), job.tight);
        cut_pending = 1'b1;
        break;
      end
      run_pass(dec_value, decide_value, read_value, job.thresh, 0, 1'b0, 0, job.tight || cut_pending);
      cut_pending = 1'b0;
      count_pass_covers(decide_value, read_value, job.thresh);
      if (job.source == SOURCE_SISO) model_cross_check(dec_value);
      if (!job.tight) idle(range(0, 3));
    end

    decided_now = 0;
    for (int t = 0; t < LANES; t++) begin
      for (int d = 0; d < 2; d++) foreach (segment[t].state[d][j]) if (segment[t].state[d][j] >= 0) decided_now++;
    end
    $display("job %0d %s K %0d T %0d S %0d halves %0d: %0d stages decided, %s", job_index, job.name,
             job.k, job.thresh, job.start_iter, job.halves, decided_now, job_errors == 0 ? "PASS" : "FAIL");
    if (job_errors == 0) jobs_passed++;
    else jobs_failed++;
    decided_in_memory = (job.cut_half == 0) ? decided_now : 0;
    last_w = w;
    job_index++;
  endtask

  // Random job of the named kind
  function automatic job_t make_job(string name);
    job_t job;
    int limit;
    job.name = name;
    job.k = 40;
    job.source = SOURCE_RANDOM;
    job.es_n0_db = 30.0;
    job.max_log = 1'(range(0, 1));
    job.strong_percent = range(30, 90);
    job.esd = 1'b1;
    job.thresh = range(0, 99) < 15 ? 0 : range(0, 99) < 15 ? 255 : range(0, 120);
    job.start_iter = range(1, 3);
    limit = range(job.start_iter + 1, 8);
    job.halves = range(2 * job.start_iter + 1, 2 * limit);
    job.cut_half = 0;
    job.cut_at = 0;
    job.cut_by_reset = 1'b0;
    job.tight = 1'(range(0, 3) == 0);
    job.off_start = 1'b0;
    return job;
  endfunction

  job_t jobs[$];

  initial begin
    job_t job;
    int k_list[];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(longint'(seed));
    flush = 1'b0;
    idle_inputs_at_time_zero();

    // K = 40: decisions next to the segment edges, random vectors
    repeat (12) jobs.push_back(make_job("k40_random"));

    // strong channel at K = 40 and beyond: saturated inputs, threshold 40
    k_list = '{40, 128, 1024, 6144};
    foreach (k_list[i]) begin
      job = make_job("siso_strong");
      job.k = k_list[i];
      job.source = SOURCE_SISO;
      job.es_n0_db = 30.0;
      job.thresh = 40;
      job.start_iter = 1;
      job.halves = 6;
      jobs.push_back(job);
    end

    // noisy blocks, decisions from later iterations
    k_list = '{40, 256, 1056, 6144};
    foreach (k_list[i]) begin
      job = make_job("siso_noisy");
      job.k = k_list[i];
      job.source = SOURCE_SISO;
      job.es_n0_db = -4.0 + 0.5 * range(0, 8);
      job.thresh = range(8, 60);
      job.start_iter = range(1, 3);
      job.halves = 2 * range(job.start_iter + 1, 8);
      jobs.push_back(job);
    end

    // back-to-back jobs of one K, the second starting on the first one's words
    repeat (2) begin
      job = make_job("pair_first");
      job.k = 40 + 8 * range(0, 20);
      job.source = SOURCE_SISO;
      job.es_n0_db = 30.0;
      job.thresh = range(10, 60);
      job.start_iter = 1;
      job.halves = 8;
      jobs.push_back(job);
      job.name = "pair_second";
      job.halves = range(1, 6);
      jobs.push_back(job);
    end

    // random W over the whole table
    repeat (6) begin
      job = make_job("random_k");
      job.k = stn_qpp_table::k_at(range(0, stn_qpp_table::count() - 1));
      jobs.push_back(job);
    end

    // strong vectors from the first stage on, engine 0 leaving an odd state at
    // stage 2 that the known start state rules out
    k_list = '{40, 40, 40, 6144};
    foreach (k_list[i]) begin
      job = make_job("start_state");
      job.k = k_list[i];
      job.strong_percent = 100;
      job.thresh = range(10, 60);
      job.start_iter = 1;
      job.halves = 4;
      job.off_start = 1'b1;
      jobs.push_back(job);
    end

    // early state decision off, and a start iteration beyond the limit
    job = make_job("esd_off");
    job.esd = 1'b0;
    jobs.push_back(job);
    job = make_job("start_beyond_limit");
    job.start_iter = 5;
    job.halves = 8;
    jobs.push_back(job);

    // reset and flush in mid-traffic, the next job in the first cycle after
    for (int n = 0; n < 6; n++) begin
      job = make_job(n % 2 ? "flush_mid" : "reset_mid");
      job.k = (n < 4) ? 40 : 6144;
      job.start_iter = 1;
      job.halves = 6;
      job.cut_half = range(3, 6);
      job.cut_at = (n % 3 == 0) ? range(3, 3 + job.k / 4) : range(1, job.k / 4 + 40);
      job.cut_by_reset = n % 2 == 0;
      jobs.push_back(job);
      job = make_job("after_cut");
      job.start_iter = 1;
      job.tight = 1'b1;
      jobs.push_back(job);
    end

    // the first job runs on the memory as it came out of power-up
    repeat (3) @(negedge clk);
    foreach (jobs[i]) run_job(jobs[i]);
    idle(70);

    foreach (cover_count[name]) $display("COVER %s %0d", name, cover_count[name]);
    check_required_covers();
    $display("checks %0d, errors %0d", checks, errors);
    $display("%0d passed, %0d failed", jobs_passed, jobs_failed);
    $finish;
  end

  task automatic idle_inputs_at_time_zero();
    rst_n = 1'b0;
    start = 1'b0;
    fwd_valid = 1'b0;
    dec = 1'b0;
    seg_len = '0;
    thresh = '0;
    decide = 1'b0;
    read_words = 1'b0;
    for (int t = 0; t < LANES; t++) begin
      fwd_alpha[t] = '0;
      bwd_addr[t] = '0;
      bit_addr[t] = '0;
    end
    forget_records();
  endtask

  // A required cover point that was not hit fails the run
  function automatic void check_required_covers();
    string required[] = '{"accepted", "accepted_at_stage_2", "accepted_with_possible_set",
                          "candidate_rejected", "decided_earlier", "decided_bit", "vector_masked",
                          "candidate_at_stage_0_or_1", "words_written_in_later_pass",
                          "no_word_written_in_later_pass", "unused_word_not_read",
                          "threshold_0", "threshold_255",
                          "memory_left_by_previous_job", "memory_random_after_reset",
                          "reset_mid_pass", "flush_mid_pass", "record_read", "decided_bit_read",
                          "stage_2_rejected_by_start_state", "stage_1_masked_by_start_state"};
    foreach (required[i]) begin
      if (!cover_count.exists(required[i]) || cover_count[required[i]] == 0) begin
        $display("CASE seed %0d: cover point %s not hit", seed, required[i]);
        jobs_failed++;
      end
    end
  endfunction

endmodule
