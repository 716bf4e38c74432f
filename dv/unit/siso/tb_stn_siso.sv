module tb_stn_siso;

  import stn_pkg::*;
  import stn_model_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam int MEASURE_K = 6144;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // ENGINES
  dec_mode_e mode;
  logic [SCALE_W-1:0] scale;
  logic [SEG_W-1:0] seg_len;
  logic [TAIL_VALUES-1:0][CH_W-1:0] tail;
  logic start;
  logic dec;
  logic first_job;
  logic first_dec;
  logic abort;
  logic [ESD_THRESH_W-1:0] esd_thresh;
  logic esd_decide;
  logic esd_read;
  logic in_valid;
  siso_in_t lane_in[LANES];
  logic out_valid[LANES];
  siso_out_t lane_out[LANES];
  logic done[LANES];
  logic seg_alpha_valid[LANES];
  metric_vec_t seg_alpha[LANES];
  logic seg_beta_valid[LANES];
  metric_vec_t seg_beta[LANES];
  logic [5:0] acc_strobe[LANES];  // metric rd, wr, decided rd, wr, boundary rd, wr

  for (genvar t = 0; t < LANES; t++) begin : g_engine
    localparam int PREV = (t == 0) ? 0 : t - 1;
    localparam int NEXT = (t == LANES - 1) ? LANES - 1 : t + 1;

    stn_siso #(
        .FIRST(t == 0),
        .LAST (t == LANES - 1)
    ) u_siso (
        .i_clk            (clk),
        .i_rst_n          (rst_n),
        .i_mode           (mode),
        .i_scale          (scale),
        .i_seg_len        (seg_len),
        .i_tail           (tail),
        .i_start          (start),
        .i_dec            (dec),
        .i_first_job      (first_job),
        .i_first_dec      (first_dec),
        .i_esd_thresh     (esd_thresh),
        .i_esd_decide     (esd_decide),
        .i_esd_read       (esd_read),
        .i_abort          (abort),
        .i_in_valid       (in_valid),
        .i_in             (lane_in[t]),
        .o_out_valid      (out_valid[t]),
        .o_out            (lane_out[t]),
        .o_done           (done[t]),
        .o_seg_alpha_valid(seg_alpha_valid[t]),
        .o_seg_alpha      (seg_alpha[t]),
        .o_seg_beta_valid (seg_beta_valid[t]),
        .o_seg_beta       (seg_beta[t]),
        .i_seg_alpha_valid((t == 0) ? 1'b0 : seg_alpha_valid[PREV]),
        .i_seg_alpha      (seg_alpha[PREV]),
        .i_seg_beta_valid ((t == LANES - 1) ? 1'b0 : seg_beta_valid[NEXT]),
        .i_seg_beta       (seg_beta[NEXT]),
        .o_acc_metric_rd  (acc_strobe[t][0]),
        .o_acc_metric_wr  (acc_strobe[t][1]),
        .o_acc_decided_rd (acc_strobe[t][2]),
        .o_acc_decided_wr (acc_strobe[t][3]),
        .o_acc_boundary_rd(acc_strobe[t][4]),
        .o_acc_boundary_wr(acc_strobe[t][5])
    );
  end

  // OUTPUT MONITOR
  siso_out_t out_q[LANES][$];
  int done_count[LANES];
  int acc_count[LANES][6];
  bit acc_clear = 1'b0;  // set between edges, taken by the next one
  longint unsigned cycle = 0;
  longint unsigned first_in_cycle;
  longint unsigned done_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    acc_clear <= 1'b0;
    for (int t = 0; t < LANES; t++) begin
      if (out_valid[t]) begin
        out_q[t].push_back(lane_out[t]);
      end
      // A strobe shows the access of the cycle before, so the one seen at the first edge after
      // a clear still belongs to the previous half-iteration
      for (int a = 0; a < 6; a++) begin
        if (acc_clear) begin
          acc_count[t][a] <= 0;
        end else if (acc_strobe[t][a]) begin
          acc_count[t][a] <= acc_count[t][a] + 1;
        end
      end
      if (done[t]) begin
        done_count[t] <= done_count[t] + 1;
        if (t == 0) begin
          done_cycle <= cycle;
        end
      end
    end
  end

  // STIMULUS SOURCES
  int unsigned rng_state;

  function automatic int unsigned next_random();
    // xorshift32, reproducible from the test seed
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'(next_random() % 1000000) + 1.0) / 1000001.0;
    u2 = real'(next_random() % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int clip(int x, int limit);
    return (x > limit) ? limit : (x < -limit) ? -limit : x;
  endfunction

  // LLR of a code bit (0 is positive) with mean amplitude and noise sigma
  function automatic int channel_llr(bit code_bit, real amplitude, real sigma);
    real value;
    value = (code_bit ? -amplitude : amplitude) + sigma * gaussian();
    return clip(int'(value), CH_MAX);
  endfunction

  // Recursive systematic encoder 13/15 with trellis termination
  function automatic void rsc_encode(input bit info[], output bit parity[],
                                     output bit tail_bits[6]);
    bit r1;
    bit r2;
    bit r3;
    bit a;
    bit u;
    r1 = 0;
    r2 = 0;
    r3 = 0;
    parity = new[info.size()];
    foreach (info[i]) begin
      a = info[i] ^ r2 ^ r3;
      parity[i] = a ^ r1 ^ r3;
      r3 = r2;
      r2 = r1;
      r1 = a;
    end
    for (int i = 0; i < 3; i++) begin
      u = r2 ^ r3;
      tail_bits[2*i] = u;
      tail_bits[2*i+1] = r1 ^ r3;
      r3 = r2;
      r2 = r1;
      r1 = 1'b0;
    end
  endfunction

  // TEST CASE
  // After the first half-iteration the model's extrinsics are fed back, or
  // replaced by +/-127, or by values drawn from [-127, 127].
  typedef enum {
    APR_MODEL,
    APR_SATURATED,
    APR_WIDE
  } apriori_e;

  typedef struct {
    string name;
    int k;
    bit max_log;
    int scale;
    real amplitude;
    real sigma;
    bit saturate;  // every channel value at +/-31
    apriori_e apriori;
    int half_iters;
    int abort_at;  // cycles into the second half-iteration, 0 for none
    int reset_at;  // cycles into the second half-iteration, 0 for none
    bit esd;  // early state decision
    int esd_thresh;
    int esd_start;  // first iteration with decisions
  } case_t;

  int passed = 0;
  int failed = 0;
  int decided_stages = 0;
  int decided_bits = 0;
  int flagged_kept = 0;
  int mismatches_shown = 0;

  // Job data in the natural order of the block
  int k;
  int w;
  int perm[];
  int d0[];
  int d1[];
  int d2[];
  int tail_dec[2][6];
  int x_ext[];
  bit x_hard[];
  bit x_flag[];

  task automatic make_job(case_t tc);
    bit info[];
    bit info_perm[];
    bit parity1[];
    bit parity2[];
    bit tail1[6];
    bit tail2[6];
    int j;
    int swap;

    k = tc.k;
    w = k / LANES;
    perm = new[k];
    info = new[k];
    info_perm = new[k];
    d0 = new[k];
    d1 = new[k];
    d2 = new[k];
    x_ext = new[k];
    x_hard = new[k];
    x_flag = new[k];

    foreach (perm[i]) begin
      perm[i] = i;
    end
    for (int i = k - 1; i > 0; i--) begin
      j = random_range(0, i);
      swap = perm[i];
      perm[i] = perm[j];
      perm[j] = swap;
    end

    foreach (info[i]) begin
      info[i] = next_random() % 2;
    end
    foreach (info_perm[i]) begin
      info_perm[i] = info[perm[i]];
    end
    rsc_encode(info, parity1, tail1);
    rsc_encode(info_perm, parity2, tail2);

    for (int i = 0; i < k; i++) begin
      if (tc.saturate) begin
        d0[i] = (next_random() % 2) ? CH_MAX : -CH_MAX;
        d1[i] = (next_random() % 2) ? CH_MAX : -CH_MAX;
        d2[i] = (next_random() % 2) ? CH_MAX : -CH_MAX;
      end else begin
        d0[i] = channel_llr(info[i], tc.amplitude, tc.sigma);
        d1[i] = channel_llr(parity1[i], tc.amplitude, tc.sigma);
        d2[i] = channel_llr(parity2[i], tc.amplitude, tc.sigma);
      end
    end
    for (int i = 0; i < 6; i++) begin
      tail_dec[0][i] = tc.saturate ? ((next_random() % 2) ? CH_MAX : -CH_MAX) :
          channel_llr(tail1[i], tc.amplitude, tc.sigma);
      tail_dec[1][i] = tc.saturate ? ((next_random() % 2) ? CH_MAX : -CH_MAX) :
          channel_llr(tail2[i], tc.amplitude, tc.sigma);
    end

    // Tail values by index 4 * stream + (n - K): decoder 1 uses positions K
    // and K + 1, decoder 2 positions K + 2 and K + 3, terms X Z X per position
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < 6; v++) begin
        tail[4*(v%3)+2*d+v/3] = CH_W'(tail_dec[d][v]);
      end
    end

    // The extrinsic memory holds another job's words before the first half-iteration
    foreach (x_ext[i]) begin
      x_ext[i]  = random_range(-128, 127);
      x_hard[i] = next_random() % 2;
      x_flag[i] = next_random() % 2;
    end
  endtask

  // Stage j of a segment in the order an engine emits it
  function automatic int backward_stage(int index);
    int window;
    int window_len;
    window = index / WIN_LEN;
    window_len = (WIN_LEN * (window + 1) <= w) ? WIN_LEN : w - WIN_LEN * window;
    return WIN_LEN * window + (window_len - 1 - (index - WIN_LEN * window));
  endfunction

  task automatic clear_monitor();
    for (int t = 0; t < LANES; t++) begin
      out_q[t].delete();
      done_count[t] = 0;
    end
    acc_clear = 1'b1;
  endtask

  // Set by a reset or abort so that the next start falls in the first cycle after it
  bit start_now = 1'b0;

  task automatic cut_half(bit by_reset);
    if (by_reset) begin
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end else begin
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
    end
    start_now = 1'b1;
  endtask

  // One half-iteration on the engines, cut by an abort or a reset cut_at
  // cycles after the first input when cut_at is not zero
  task automatic drive_half(bit dec_flag, bit first_job_flag, bit first_dec_flag, bit decide_flag,
                            bit read_flag, int thresh, int sys[], int par[], int apr[],
                            bit hard_prev[], bit flag_prev[], int cut_at, bit cut_by_reset,
                            output bit completed);
    int waited;
    completed = 1'b0;
    clear_monitor();

    if (!start_now) begin
      @(negedge clk);
    end
    start_now = 1'b0;
    start = 1'b1;
    dec = dec_flag;
    first_job = first_job_flag;
    first_dec = first_dec_flag;
    esd_decide = decide_flag;
    esd_read = read_flag;
    esd_thresh = ESD_THRESH_W'(thresh);
    @(negedge clk);

    // The flags are sampled with the start only
    start = 1'b0;
    dec = 1'(next_random() % 2);
    first_job = 1'(next_random() % 2);
    first_dec = 1'(next_random() % 2);
    esd_read = 1'(next_random() % 2);
    esd_decide = esd_read || 1'(next_random() % 2);
    esd_thresh = ESD_THRESH_W'(next_random());
    repeat (random_range(0, 3)) @(negedge clk);

    waited = 0;
    for (int j = 0; j < w; j++) begin
      // A negative run leaves a gap before stage 3
      if (j == 3 && violation == "gap") begin
        in_valid = 1'b0;
        @(negedge clk);
      end
      in_valid = 1'b1;
      for (int t = 0; t < LANES; t++) begin
        int stage;
        stage = t * w + j;
        lane_in[t].systematic = CH_W'(sys[stage]);
        lane_in[t].parity = CH_W'(par[stage]);
        lane_in[t].apriori = EXT_W'(apr[stage]);
        lane_in[t].hard = hard_prev[stage];
        lane_in[t].decided = first_job_flag ? 1'(next_random() % 2) : flag_prev[stage];
      end
      if (j == 0) begin
        first_in_cycle = cycle;
      end
      @(negedge clk);
      waited++;
      if (waited == cut_at) begin
        in_valid = 1'b0;
        cut_half(cut_by_reset);
        return;
      end
    end

    // A negative run sends one stage too many
    if (violation == "extra") begin
      @(negedge clk);
    end
    in_valid = 1'b0;
    lane_in  = '{default: '0};

    while (done_count[0] == 0 && waited < 4 * w + 400) begin
      @(negedge clk);
      waited++;
      if (waited == cut_at) begin
        cut_half(cut_by_reset);
        return;
      end
    end
    completed = (done_count[0] != 0);

    // Half of the next starts follow o_done without an idle cycle
    start_now = 1'(next_random() % 2);
  endtask

  task automatic run_case(case_t tc, int seed);
    stn_siso_model model;
    int sys[];
    int par[];
    int apr[];
    bit hard_prev[];
    int tail6[6];
    int ext_m[];
    bit hard_m[];
    bit changed_m[];
    bit flag_prev[];
    bit flag_m[];
    bit decide;
    bit read;
    bit first_decide;
    bit completed;
    bit ok;
    int bad;
    int job_h;
    int halves;
    int cut_at;
    bit cut_by_reset;
    int d;

    rng_state = seed;
    make_job(tc);
    model = new(k, tc.max_log, tc.scale);
    mode = tc.max_log ? MODE_MAX_LOG : MODE_LOG_MAP;
    scale = SCALE_W'(tc.scale);
    seg_len = SEG_W'(w);
    sys = new[k];
    par = new[k];
    apr = new[k];
    hard_prev = new[k];
    flag_prev = new[k];

    job_h = 1;
    halves = 0;
    cut_at = (tc.abort_at != 0) ? tc.abort_at : tc.reset_at;
    cut_by_reset = (tc.reset_at != 0);

    while (halves < tc.half_iters) begin
      d = (job_h - 1) % 2;
      for (int j = 0; j < k; j++) begin
        int n;
        n = (d == 0) ? j : perm[j];
        sys[j] = d0[n];
        par[j] = (d == 0) ? d1[j] : d2[j];
        apr[j] = x_ext[n];
        hard_prev[j] = x_hard[n];
        flag_prev[j] = x_flag[n];
      end
      tail6 = tail_dec[d];
      decide = tc.esd && (job_h >= 2 * tc.esd_start - 1);
      read = tc.esd && (job_h >= 2 * tc.esd_start + 1);
      first_decide = decide && !read;

      // A cut in the second half-iteration drops the job, which then starts
      // again from a new model in the first cycle after the cut.
      if (job_h == 2 && cut_at != 0) begin
        drive_half(d != 0, 1'b0, 1'b1, decide, read, tc.esd_thresh, sys, par, apr, hard_prev,
                   flag_prev, cut_at, cut_by_reset, completed);
        if (out_q[0].size() >= w || done_count[0] != 0) begin
          $display("FAIL %s seed %0d: the engines finished despite the cut", tc.name, seed);
          failed++;
        end
        model  = new(k, tc.max_log, tc.scale);
        job_h  = 1;
        cut_at = 0;
        continue;
      end

      drive_half(d != 0, job_h == 1, job_h <= 2, decide, read, tc.esd_thresh, sys, par, apr,
                 hard_prev, flag_prev, 0, 1'b0, completed);

      model.half_iteration_esd(d, job_h == 1, job_h <= 2, decide, first_decide, tc.esd_thresh,
                               sys, par, apr, hard_prev, flag_prev, tail6, ext_m, hard_m,
                               changed_m, flag_m);
      decided_stages += model.decided_new;
      decided_bits += model.decided_bits;
      flagged_kept += model.flagged_kept;

      ok  = completed;
      bad = 0;
      if (!completed) begin
        $display("FAIL %s seed %0d h %0d: no o_done", tc.name, seed, job_h);
      end
      for (int t = 0; t < LANES && completed; t++) begin
        if (out_q[t].size() != w) begin
          $display("FAIL %s seed %0d h %0d: engine %0d gave %0d outputs, expected %0d", tc.name,
                   seed, job_h, t, out_q[t].size(), w);
          ok = 1'b0;
          continue;
        end
        if (done_count[t] != 1) begin
          $display("FAIL %s seed %0d h %0d: engine %0d gave %0d done pulses", tc.name, seed, job_h,
                   t, done_count[t]);
          ok = 1'b0;
        end
        // A stage that is not decided writes and reads the alpha array once
        begin
          int windows;
          int expected[6];
          windows = (w + WIN_LEN - 1) / WIN_LEN;
          expected = '{model.metric_stages[t], model.metric_stages[t], model.dstate_reads[t],
                       model.dstate_writes[t], (job_h <= 2) ? 0 : windows - 1, windows - 1};
          for (int a = 0; a < 6; a++) begin
            if (acc_count[t][a] != expected[a]) begin
              $display("FAIL %s seed %0d h %0d: engine %0d access strobe %0d counted %0d, expected %0d",
                       tc.name, seed, job_h, t, a, acc_count[t][a], expected[a]);
              ok = 1'b0;
            end
          end
        end
        for (int i = 0; i < w; i++) begin
          int stage;
          siso_out_t seen;
          stage = t * w + backward_stage(i);
          seen  = out_q[t][i];
          if (int'(seen.extrinsic) != ext_m[stage] || seen.hard != hard_m[stage] ||
              seen.changed != changed_m[stage] || seen.decided != flag_m[stage]) begin
            ok = 1'b0;
            bad++;
            if (mismatches_shown < 20) begin
              mismatches_shown++;
              $display(
                  "MISMATCH %s seed %0d K %0d h %0d stage %0d: expected ext %0d hard %0d changed %0d decided %0d, seen ext %0d hard %0d changed %0d decided %0d",
                  tc.name, seed, k, job_h, stage, ext_m[stage], hard_m[stage], changed_m[stage],
                  flag_m[stage], seen.extrinsic, seen.hard, seen.changed, seen.decided);
            end
          end
        end
      end

      if (ok) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL %s seed %0d K %0d %s scale %0d h %0d: %0d stages differ", tc.name, seed, k,
                 tc.max_log ? "max-log" : "log-MAP", tc.scale, job_h, bad);
      end

      if (k == MEASURE_K && completed) begin
        $display("CYCLES K %0d h %0d: %0d cycles from the first input to o_done (W + %0d)", k,
                 job_h, done_cycle - first_in_cycle, int'(done_cycle - first_in_cycle) - w);
      end

      // The model's output is the next a-priori, in natural order
      for (int j = 0; j < k; j++) begin
        int n;
        n = (d == 0) ? j : perm[j];
        x_ext[n] = ext_m[j];
        x_hard[n] = hard_m[j];
        x_flag[n] = flag_m[j];
        if (job_h == 1 && tc.apriori == APR_SATURATED) begin
          x_ext[n]  = (next_random() % 2) ? EXT_MAX : -EXT_MAX;
          x_hard[n] = next_random() % 2;
          x_flag[n] = 1'b0;
        end else if (job_h == 1 && tc.apriori == APR_WIDE) begin
          x_ext[n]  = random_range(-EXT_MAX, EXT_MAX);
          x_hard[n] = next_random() % 2;
          x_flag[n] = 1'b0;
        end
      end

      job_h++;
      halves++;
    end
  endtask

  // CASES
  int seed;
  string violation = "";

  initial begin
    case_t cases[$];

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($value$plusargs("violate=%s", violation));

    cases.push_back('{"short log-map", 40, 0, 16, 6.0, 6.0, 0, APR_MODEL, 6, 0, 0, 0, 0, 0});
    cases.push_back('{"short max-log", 40, 1, 11, 6.0, 6.0, 0, APR_MODEL, 6, 0, 0, 0, 0, 0});
    cases.push_back('{"one window", 128, 0, 16, 4.0, 8.0, 0, APR_MODEL, 4, 0, 0, 0, 0, 0});
    cases.push_back('{"two windows", 136, 1, 8, 8.0, 6.0, 0, APR_MODEL, 4, 0, 0, 0, 0, 0});
    cases.push_back('{"partial window log-map", 1000, 0, 16, 5.0, 7.0, 0, APR_MODEL, 6, 0, 0, 0, 0, 0});
    cases.push_back('{"partial window max-log", 1000, 1, 12, 5.0, 7.0, 0, APR_MODEL, 6, 0, 0, 0, 0, 0});
    cases.push_back('{"low noise", 2048, 0, 16, 12.0, 3.0, 0, APR_MODEL, 4, 0, 0, 0, 0, 0});
    cases.push_back('{"high noise", 512, 1, 13, 2.0, 9.0, 0, APR_MODEL, 6, 0, 0, 0, 0, 0});
    cases.push_back('{"saturated log-map", 256, 0, 16, 0.0, 0.0, 1, APR_SATURATED, 4, 0, 0, 0, 0, 0});
    cases.push_back('{"saturated max-log", 256, 1, 16, 0.0, 0.0, 1, APR_SATURATED, 4, 0, 0, 0, 0, 0});
    cases.push_back('{"saturated scale 1", 96, 1, 1, 0.0, 0.0, 1, APR_SATURATED, 4, 0, 0, 0, 0, 0});
    cases.push_back('{"wide a-priori log-map", 512, 0, 16, 0.0, 20.0, 0, APR_WIDE, 3, 0, 0, 0, 0, 0});
    cases.push_back('{"wide a-priori max-log", 512, 1, 15, 0.0, 20.0, 0, APR_WIDE, 3, 0, 0, 0, 0, 0});
    for (int s = 1; s <= 16; s++) begin
      cases.push_back('{"scale sweep", 40 + 8 * s, 1, s, 5.0, 7.0, 0, APR_MODEL, 3, 0, 0, 0, 0, 0});
    end
    cases.push_back('{"abort in inputs", 1000, 0, 16, 6.0, 6.0, 0, APR_MODEL, 4, 120, 0, 0, 0, 0});
    cases.push_back('{"abort in outputs", 40, 1, 9, 6.0, 6.0, 0, APR_MODEL, 4, 25, 0, 0, 0, 0});
    cases.push_back('{"reset in outputs", 1000, 1, 14, 6.0, 6.0, 0, APR_MODEL, 4, 0, 270, 0, 0, 0});
    cases.push_back('{"reset in inputs", 136, 0, 16, 6.0, 6.0, 0, APR_MODEL, 4, 0, 5, 0, 0, 0});
    cases.push_back('{"longest log-map", 6144, 0, 16, 6.0, 6.0, 0, APR_MODEL, 4, 0, 0, 0, 0, 0});
    cases.push_back('{"longest max-log", 6144, 1, 11, 4.0, 8.0, 0, APR_MODEL, 4, 0, 0, 0, 0, 0});

    // Early state decision
    cases.push_back('{"esd short", 40, 0, 16, 10.0, 4.0, 0, APR_MODEL, 8, 0, 0, 1, 10, 1});
    cases.push_back('{"esd short max-log", 40, 1, 12, 12.0, 3.0, 0, APR_MODEL, 8, 0, 0, 1, 0, 1});
    cases.push_back('{"esd two windows", 136, 0, 16, 8.0, 5.0, 0, APR_MODEL, 8, 0, 0, 1, 20, 1});
    cases.push_back('{"esd partial window", 1000, 0, 16, 8.0, 5.0, 0, APR_MODEL, 8, 0, 0, 1, 30, 1});
    cases.push_back('{"esd from iteration 2", 1000, 1, 10, 6.0, 6.0, 0, APR_MODEL, 8, 0, 0, 1, 12, 2});
    cases.push_back('{"esd threshold 0", 512, 0, 16, 4.0, 8.0, 0, APR_MODEL, 6, 0, 0, 1, 0, 1});
    cases.push_back('{"esd threshold 255", 512, 0, 16, 12.0, 2.0, 0, APR_MODEL, 4, 0, 0, 1, 255, 1});
    cases.push_back('{"esd saturated", 256, 0, 16, 0.0, 0.0, 1, APR_MODEL, 6, 0, 0, 1, 40, 1});
    cases.push_back('{"esd noisy", 1000, 0, 16, 3.0, 9.0, 0, APR_MODEL, 8, 0, 0, 1, 8, 1});
    cases.push_back('{"esd abort", 1000, 0, 16, 8.0, 5.0, 0, APR_MODEL, 6, 200, 0, 1, 20, 1});
    cases.push_back('{"esd reset", 136, 1, 16, 8.0, 5.0, 0, APR_MODEL, 6, 0, 60, 1, 20, 1});
    cases.push_back('{"esd longest", 6144, 0, 16, 8.0, 5.0, 0, APR_MODEL, 6, 0, 0, 1, 20, 1});

    mode = MODE_LOG_MAP;
    scale = SCALE_W'(16);
    seg_len = SEG_W'(10);
    tail = '0;
    start = 1'b0;
    dec = 1'b0;
    first_job = 1'b0;
    first_dec = 1'b0;
    esd_thresh = '0;
    esd_decide = 1'b0;
    esd_read = 1'b0;
    abort = 1'b0;
    in_valid = 1'b0;
    lane_in = '{default: '0};

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    foreach (cases[i]) begin
      run_case(cases[i], seed * 1000 + i + 1);
    end

    $display("ESD %0d stages decided, %0d decided bits written, %0d flagged words kept",
             decided_stages, decided_bits, flagged_kept);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
