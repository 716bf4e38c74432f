// TESTS OF THE DATA PATH AT THE LIMITS OF THE SPECIFICATION
class stn_tb_limit_tests extends stn_tb_spec_tests;
  localparam int E_FIELD_MAX = 32767;
  localparam int RULE_NONE = 0;
  localparam int RULE_CRC = 1;
  localparam int RULE_SIGN = 2;
  localparam int RULE_BOTH = 3;
  localparam int HARQ_FIRST = 0;  // first transmission
  localparam int HARQ_SEPARATE = 1;  // SB_IN apart from SB_OUT
  localparam int HARQ_SHARED = 2;  // SB_IN equal to SB_OUT

  // Cover points are counted only for jobs that were checked
  stn_tb_job marked_job[$];
  string     marked_point[$];

  // SOFT-BUFFER WRITES AT THE PORTS, by job number
  stn_tb_job order_jobs[$];
  int        order_beats[int];  // ID 2 beats issued
  int        order_acked[int];  // of them, acknowledged
  bit        order_failed[int];
  bit        order_read_back[int];  // SB_OUT read back for a later walk
  int        open_job[$];  // ID 2 bursts awaiting B, -1 for a job not watched
  int        open_beats[$];

  function new(stn_tb_env env, int jobs, string latency_file);
    super.new(env, jobs, latency_file);
  endfunction

  // The walk-order watch runs beside the limit tests only
  virtual task run(string name);
    case (name)
      "lim_walks", "lim_walks_max", "lim_short", "lim_geometry", "lim_harq_retry", "lim_iter_stop",
      "lim_esd_edges", "lim_enc_mix", "lim_perm_switch", "lim_corners": begin
        fork
          watch_walks();
        join_none
        run_limit(name);
        check_walk_order();
        tally();
      end
      default: super.run(name);
    endcase
  endtask

  task run_limit(string name);
    case (name)
      "lim_walks": lim_walks();
      "lim_walks_max": lim_walks_max();
      "lim_short": lim_short();
      "lim_geometry": lim_geometry();
      "lim_harq_retry": lim_harq_retry();
      "lim_iter_stop": lim_iter_stop();
      "lim_esd_edges": lim_esd_edges();
      "lim_enc_mix": lim_enc_mix();
      "lim_perm_switch": lim_perm_switch();
      "lim_corners": lim_corners();
    endcase
  endtask

  // HELPERS
  function void mark(stn_tb_job j, string point);
    marked_job.push_back(j);
    marked_point.push_back(point);
  endfunction

  function void tally();
    foreach (marked_job[i]) if (marked_job[i].consumed) stn_tb_cover::hit(marked_point[i]);
  endfunction

  function int kpi(int k);
    return stn_rm_model::kpi(k);
  endfunction

  function int kw(int k);
    return stn_rm_model::kw(k);
  endfunction

  function int max_e(int k, int f, int ncb);
    return stn_rm_model::max_e(k, f, ncb);
  endfunction

  function int non_null(int k, int f, int ncb);
    return stn_tb_jobgen::non_null(k, f, ncb, env.perm);
  endfunction

  function int k0_of(stn_tb_job j);
    return stn_rm_model::k0(int'(j.d.k), int'(j.d.ncb), int'(j.d.rv));
  endfunction

  function real es_n0_for(stn_tb_job j, real eb_n0);
    return eb_n0 + 10.0 * $log10(real'(int'(j.d.k) - int'(j.d.f)) / real'(j.d.e));
  endfunction

  // The drawn CRC when it fits the bits after the filler, else a shorter one or none
  function void fit_crc(stn_tb_job j);
    int bits = int'(j.d.k) - int'(j.d.f);
    if (int'(j.d.crc_len) <= bits) return;
    if (bits >= 16) begin
      j.d.crc_len = CRC_LEN_W'(16);
      j.d.crc_poly = CRC_MAX'('h1021);
    end else if (bits >= 8) begin
      j.d.crc_len = CRC_LEN_W'(8);
      j.d.crc_poly = CRC_MAX'('h9B);
    end else begin
      j.d.crc_len = '0;
      j.d.crc_poly = '0;
    end
  endfunction

  // Filler, circular buffer, E and rv, on the loaded columns
  function void set_geometry(stn_tb_job j, int f, int ncb, int e, int rv);
    j.perm = env.perm;
    j.d.f = K_W'(f);
    j.d.ncb = CB_W'(ncb);
    j.d.e = CB_W'(e);
    j.d.rv = 2'(rv);
  endfunction

  // A decode job of the given geometry, other fields as drawn. E beyond one walk takes
  // SB_WRITE, because later walks read the soft-buffer output back.
  function stn_tb_job shaped(int k, int f, int ncb, int e, int rv);
    stn_tb_job j = env.gen.make(k);
    set_geometry(j, f, ncb, e, rv);
    if (e > max_e(k, f, ncb)) j.d.sb_write = 1'b1;
    fit_crc(j);
    j.es_n0 = es_n0_for(j, env.range(0, 40) / 10.0);
    return j;
  endfunction

  // SB_IN equal to SB_OUT, holding random bytes (-128 and values beyond 31 among them)
  function void share_soft_buffer(stn_tb_job j);
    int sb_span = (int'(j.d.ncb) + 7) / 8 * 8 + 8;
    j.sb_placed = 1'b1;
    j.sb_shared = 1'b1;
    j.d.harq = 1'b1;
    j.d.sb_write = 1'b1;
    j.d.sb_out_addr = env.alloc(sb_span);
    j.d.sb_in_addr = j.d.sb_out_addr;
    env.random_bytes(j.sb_init, sb_span);
    j.sb_old = new[int'(j.d.ncb)];
    foreach (j.sb_old[i]) j.sb_old[i] = j.sb_init[i];
  endfunction

  function void set_harq(stn_tb_job j, int harq);
    case (harq)
      HARQ_FIRST: j.d.harq = 1'b0;
      HARQ_SEPARATE: j.d.harq = 1'b1;
      default: share_soft_buffer(j);
    endcase
  endfunction

  function string harq_name(int harq);
    return harq == HARQ_FIRST ? "first" : harq == HARQ_SEPARATE ? "separate" : "shared";
  endfunction

  function bit same_bytes(input byte a[], input byte b[]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  // SOFT-BUFFER WALK ORDER
  // Each walk writes bytes k0 to Ncb - 1 and then 0 to k0 - 1, one command per run, so
  // the ID 2 beats of a job visit this pattern of words once per walk. A walk after the
  // first reads SB_OUT back only once every write response of the walk before is in, which
  // is checked at the first read-back of a job whose SB_IN is not SB_OUT.
  function int pattern_words(stn_tb_job j);
    int k0 = k0_of(j);
    int ncb = int'(j.d.ncb);
    return (ncb - 1) / 8 - k0 / 8 + 1 + (k0 > 0 ? (k0 - 1) / 8 + 1 : 0);
  endfunction

  // Word offset of the job's n-th soft-buffer beat
  function int pattern_word(stn_tb_job j, int n);
    int k0 = k0_of(j);
    int first_run = (int'(j.d.ncb) - 1) / 8 - k0 / 8 + 1;
    int position = n % pattern_words(j);
    return position < first_run ? k0 / 8 + position : position - first_run;
  endfunction

  function bit in_sb_out(stn_tb_job j, bit [31:0] addr);
    return addr >= j.d.sb_out_addr && addr < j.d.sb_out_addr + 32'(j.d.ncb);
  endfunction

  // The earliest watched job that still has soft-buffer beats to write at this address
  function stn_tb_job order_owner(bit [31:0] addr);
    foreach (order_jobs[i]) begin
      stn_tb_job j = order_jobs[i];
      if (in_sb_out(j, addr) && order_beats[j.num] < pattern_words(j) * j.walks) return j;
    end
    return null;
  endfunction

  function void watch_order(stn_tb_job j);
    if (!j.d.sb_write || j.exp.status != STATUS_OK) return;
    order_jobs.push_back(j);
    order_beats[j.num] = 0;
    order_acked[j.num] = 0;
    order_failed[j.num] = 1'b0;
    order_read_back[j.num] = 1'b0;
  endfunction

  task watch_walks();
    virtual stn_tb_axi_if axi = env.mem.vif;
    forever begin
      stn_tb_job j;
      @(posedge axi.i_clk);
      if (!axi.rst_n) continue;

      // write beats against the walk pattern
      if (axi.awvalid && axi.awready && int'(axi.awid) == STREAM_SB_WR) begin
        j = order_owner(axi.awaddr);
        for (int i = 0; j != null && i <= int'(axi.awlen); i++) begin
          int expected = pattern_word(j, order_beats[j.num]);
          int seen = int'((axi.awaddr - j.d.sb_out_addr) / 8) + i;
          if (seen != expected && !order_failed[j.num]) begin
            stn_tb_report::fail(j.num, $sformatf("soft-buffer beat %0d of walk %0d",
                                order_beats[j.num] % pattern_words(j),
                                order_beats[j.num] / pattern_words(j) + 1),
                                $sformatf("word %0d (k0=%0d)", expected, k0_of(j)),
                                $sformatf("word %0d", seen));
            order_failed[j.num] = 1'b1;
          end
          order_beats[j.num]++;
        end
        open_job.push_back(j == null ? -1 : j.num);
        open_beats.push_back(int'(axi.awlen) + 1);
      end

      // responses of one ID come in address order
      if (axi.bvalid && axi.bready && int'(axi.bid) == STREAM_SB_WR && open_job.size() != 0) begin
        int number = open_job.pop_front();
        int beats = open_beats.pop_front();
        if (number >= 0) order_acked[number] += beats;
      end

      // first read-back of a job
      if (axi.arvalid && axi.arready && int'(axi.arid) == STREAM_SB_RD) begin
        foreach (order_jobs[i]) begin
          j = order_jobs[i];
          if (j.d.sb_in_addr == j.d.sb_out_addr && j.d.harq) continue;
          if (!in_sb_out(j, axi.araddr) || order_read_back[j.num]) continue;
          order_read_back[j.num] = 1'b1;
          if (order_acked[j.num] < pattern_words(j)) begin
            stn_tb_report::fail(j.num, "soft-buffer read-back for walk 2",
                                $sformatf("after %0d beats acknowledged", pattern_words(j)),
                                $sformatf("after %0d", order_acked[j.num]));
          end
        end
      end
    end
  endtask

  // Every walk written and acknowledged, and read back when there is a later walk
  function void check_walk_order();
    foreach (order_jobs[i]) begin
      stn_tb_job j = order_jobs[i];
      int        beats = pattern_words(j) * j.walks;
      if (!j.consumed || j.exp.status != STATUS_OK) continue;
      stn_tb_report::check_int(j.num, "soft-buffer beats in walk order", beats, order_beats[j.num]);
      stn_tb_report::check_int(j.num, "soft-buffer beats acknowledged", beats, order_acked[j.num]);
      if (j.walks > 1 && !(j.d.harq && j.d.sb_in_addr == j.d.sb_out_addr)
          && !order_read_back[j.num]) begin
        stn_tb_report::fail(j.num, "soft-buffer read-back", "for walk 2", "none seen");
      end
      mark(j, "lim_walk_order");
    end
  endfunction

  // Geometry marks shared by the rate-recovery tests, and the watch of the walk order
  function void mark_geometry(stn_tb_job j);
    int k = int'(j.d.k);
    int f = int'(j.d.f);
    int ncb = int'(j.d.ncb);
    int n = non_null(k, f, ncb);
    if (j.d.e == CB_W'(E_FIELD_MAX)) mark(j, "lim_e_field_max");
    if (k0_of(j) == ncb - 1) mark(j, "lim_k0_last_position");
    if (j.walks >= 100) mark(j, "lim_walks_100");
    if (int'(j.d.e) < k - f) mark(j, "lim_e_below_systematic");
    if (j.d.e == 1) mark(j, "lim_e_one");
    if (stn_rm_model::nd(k) + f >= 32) mark(j, "lim_filler_whole_row");
    if (f >= k / 4) mark(j, "lim_filler_past_segment");
    if (f == k - 1) mark(j, "lim_filler_one_bit");
    if (int'(j.d.e) > max_e(k, f, ncb) && j.walks == 1) mark(j, "lim_e_one_walk_sb_write");
    if (int'(j.d.e) == n + 1) mark(j, "lim_e_n_plus_one");
    if (int'(j.d.e) == n && j.walks == 1) mark(j, "lim_e_n_exact");
    watch_order(j);
  endfunction

  // RATE RECOVERY: E AT THE FIELD MAXIMUM
  // A walk job: E at its largest by default, harq from the HARQ_ constants
  function stn_tb_job walk_job(int k, int f, int ncb, int rv, int harq, int e = E_FIELD_MAX);
    stn_tb_job j = shaped(k, f, ncb, e, rv);
    j.d.sb_write = 1'b1;
    j.d.iter_limit = ITER_W'(env.range(1, 2));
    set_harq(j, harq);
    j.what = $sformatf("%0d LLRs, %s soft buffer, k0=%0d", e, harq_name(harq), k0_of(j));
    env.prepare(j);
    require(j, j.walks >= 2, "two walks or more");
    mark_geometry(j);
    return j;
  endfunction

  // Hundreds of walks at K = 40, several at K = 6,144, and the walk that starts on the last
  // circular-buffer position (Ncb = KPI + 1, rv 3)
  task lim_walks();
    stn_tb_job list[$];
    env.mem.cfg.rd_lat_max = 12;
    env.mem.cfg.wr_lat_max = 8;
    list.push_back(walk_job(K_MIN, 0, kpi(K_MIN) + 1, 3, HARQ_SHARED));
    list.push_back(walk_job(K_MIN, 16, kw(K_MIN), 0, HARQ_SEPARATE));
    list.push_back(walk_job(K_MIN, 39, kpi(K_MIN), 2, HARQ_FIRST, 4000));
    list.push_back(walk_job(K_MAX, 0, kpi(K_MAX), 3, HARQ_SEPARATE));
    list.push_back(walk_job(K_MAX, 40, kpi(K_MAX) + 1, 3, HARQ_FIRST));
    list.push_back(walk_job(K_MAX, 0, kw(K_MAX), 2, HARQ_SHARED));

    // The largest K, E and iteration limit in one job, combining in place, with early
    // state decision from iteration 1 at T = 0, with no stop rule and with both
    for (int rules = 0; rules < 2; rules++) begin
      stn_tb_job j = shaped(K_MAX, 0, kpi(K_MAX), E_FIELD_MAX, 3);
      set_harq(j, HARQ_SHARED);
      j.d.iter_limit = ITER_W'(ITER_MAX);
      j.d.crc_stop = rules == 1;
      j.d.crc_len = CRC_LEN_W'(24);
      j.d.crc_poly = CRC_MAX'('h864CFB);
      j.d.sign_count = SIGN_W'(rules);
      j.d.esd_en = 1'b1;
      j.d.esd_threshold = '0;
      j.d.esd_start = ITER_W'(1);
      j.es_n0 = es_n0_for(j, env.range(-20, 0) / 10.0);
      j.what = "K=6144, E=32767, eight iterations, ESD at T=0";
      env.prepare(j);
      require(j, stn_tb_expect::decided_stages(j) > 0, "stages decided");
      mark_geometry(j);
      mark(j, "lim_all_limits");
      list.push_back(j);
    end
    for (int i = 0; i < jobs; i++) begin
      int k = env.gen.pick_k(20);
      int f = env.range(0, k > 64 ? 40 : 15);
      int ncb = env.gen.chance(30) ? kpi(k) + 1 : env.range(kpi(k), kw(k));
      int e = 2 * ncb >= E_FIELD_MAX || env.gen.chance(50) ? E_FIELD_MAX
              : env.range(2 * ncb, E_FIELD_MAX);
      list.push_back(walk_job(k, f, ncb, env.range(0, 3), env.range(0, 2), e));
    end
    submit_all(list);
    finish_jobs(3000000);
  endtask

  // The most walks the fields allow: E = 32,767 at K = 40 with filler and Ncb near KPI,
  // so N is 5 to 44 and the load makes 745 to 6,554 walks. One job at a time.
  task lim_walks_max();
    int fills[3] = '{0, 20, 39};
    int sizes[3] = '{1, 1, 0};  // Ncb = KPI + sizes[i]
    if (env.gen.chance(50)) env.mem.cfg.set_fast();
    foreach (fills[i]) begin
      stn_tb_job j = walk_job(K_MIN, fills[i], kpi(K_MIN) + sizes[i], i == 2 ? 0 : 3,
                              i == 1 ? HARQ_SHARED : HARQ_FIRST);
      env.submit(j, 1'b1);
      env.drain(4000000);
      $display("WALKS job %0d N=%0d walks %0d CYCLES %0d", j.num, non_null(K_MIN, fills[i],
               kpi(K_MIN) + sizes[i]), j.walks, j.cmpl[CMPL_CYCLES]);
    end
    finish_jobs(100000);
  endtask

  // RATE RECOVERY: FEW LLRS
  // E from one LLR up to less than the systematic part, in every rv
  function stn_tb_job short_job(int k, int e, int rv);
    int        f = env.gen.chance(30) ? env.range(0, k > 64 ? 40 : 15) : 0;
    int        ncb = env.gen.chance(50) ? kw(k) : env.range(kpi(k), kw(k));
    stn_tb_job j = shaped(k, f, ncb, e, rv);
    set_harq(j, env.range(0, 2));
    if (env.gen.chance(40)) j.d.sb_write = 1'b1;
    j.what = $sformatf("E=%0d below the systematic part", e);
    env.prepare(j);
    mark_geometry(j);
    return j;
  endfunction

  task lim_short();
    stn_tb_job list[$];
    int        few[6] = '{1, 2, 3, 7, 8, 9};
    foreach (few[i]) list.push_back(short_job(K_MIN, few[i], i % 4));
    for (int rv = 0; rv < 4; rv++) list.push_back(short_job(K_MAX, rv == 0 ? 1 : env.range(2, 64), rv));
    list.push_back(short_job(K_MAX, K_MAX / 2, env.range(0, 3)));
    list.push_back(short_job(K_MAX, K_MAX - 1, env.range(0, 3)));
    for (int i = 0; i < jobs; i++) begin
      int k = env.gen.pick_k(10);
      list.push_back(short_job(k, env.range(1, k - 41 > 1 ? k - 41 : 1), env.range(0, 3)));
    end
    submit_all(list);
    finish_jobs(2000000);
  endtask

  // RATE RECOVERY: FILLER, NULLS AND THE ONE-WALK BOUND
  function stn_tb_job geometry_job(int k, int f, int ncb, int e, int rv, string what,
                                   bit plain = 1'b0);
    stn_tb_job j = shaped(k, f, ncb, e, rv);
    if (plain) begin
      j.d.sb_write = 1'b0;
      j.d.harq = 1'b0;
    end else if (env.gen.chance(30)) begin
      set_harq(j, env.range(1, 2));
    end
    j.what = what;
    env.prepare(j);
    mark_geometry(j);
    return j;
  endfunction

  task lim_geometry();
    stn_tb_job list[$];
    int        w = K_MAX / 4;
    int        fills[6] = '{w - 1, w, 2 * w + 31, 3 * w + 32, K_MAX - 24, K_MAX - 1};
    int        n;

    // ND = 4 at K = 56, so a filler of 28 or more nulls the whole first row of d0 and d1
    for (int f = 28; f <= 40; f += 6) begin
      list.push_back(geometry_job(56, f, kw(56), max_e(56, f, kw(56)), env.range(0, 3),
                                  $sformatf("K=56 F=%0d, first row null", f)));
    end

    // One information bit, with N at its smallest of 5 when Ncb = KPI
    list.push_back(geometry_job(K_MIN, 39, kpi(K_MIN), 5, 0, "F=K-1, N=5"));
    list.push_back(geometry_job(K_MIN, 39, kw(K_MIN), max_e(K_MIN, 39, kw(K_MIN)), 3, "F=K-1"));

    // Filler reaching into each later segment, so the CRC sweep starts in that segment
    foreach (fills[i]) begin
      int ncb = env.range(kpi(K_MAX), kw(K_MAX));
      n = non_null(K_MAX, fills[i], ncb);
      list.push_back(geometry_job(K_MAX, fills[i], ncb, env.range((n + 1) / 2, n), env.range(0, 3),
                                  $sformatf("F=%0d", fills[i])));
    end

    // Ncb = KPI + 1 in every rv, rv 3 starting on the last position
    for (int rv = 0; rv < 4; rv++) begin
      int k = rv < 2 ? K_MIN : env.gen.pick_k(10);
      list.push_back(geometry_job(k, 0, kpi(k) + 1, max_e(k, 0, kpi(k) + 1), rv,
                                  "Ncb = KPI + 1"));
    end

    // E at the one-walk bound, just above it (one walk, but SB_WRITE needed), at N and
    // at N + 1, with Ncb below KW so that N exceeds the bound
    for (int i = 0; i < 2 + jobs; i++) begin
      int k = i == 0 ? K_MIN : i == 1 ? K_MAX : env.gen.pick_k(10);
      int f = env.gen.chance(50) ? 0 : env.range(1, k > 64 ? 40 : 15);
      int ncb = env.range(kpi(k) + 1, kw(k) - 1);
      int bound;
      if (max_e(k, f, ncb) < 1) f = 0;
      bound = max_e(k, f, ncb);
      n = non_null(k, f, ncb);
      list.push_back(geometry_job(k, f, ncb, bound, env.range(0, 3), "E at the one-walk bound",
                                  1'b1));
      if (n > bound) begin
        list.push_back(geometry_job(k, f, ncb, bound + 1, env.range(0, 3), "E above the bound, one walk"));
        require(list[$], list[$].walks == 1, "one walk");
      end
      list.push_back(geometry_job(k, f, ncb, n, env.range(0, 3), "E = N"));
      list.push_back(geometry_job(k, f, ncb, n + 1, env.range(0, 3), "E = N + 1"));
      require(list[$], list[$].walks == 2, "two walks");
    end
    submit_all(list);
    finish_jobs(3000000);
  endtask

  // HARQ: A SOFT BUFFER FLAGGED INVALID, THEN A RETRY
  // A chain on two buffers, whose rv order wraps round. An error in the second
  // transmission's write-back (or its soft-buffer read) flags SB_OUT invalid and halts
  // dispatch, with an encode and a decode job queued behind. SB_IN is intact, so the host
  // retries the same transmission from it and the retry must give exactly what the failed
  // job would have given. The chain then goes on. In the shared case the host restarts the
  // buffer with a first transmission instead.
  function stn_tb_job retry_of(stn_tb_job failed);
    int        sb_span = (int'(failed.d.ncb) + 7) / 8 * 8 + 8;
    stn_tb_job j = env.gen.copy(failed);
    j.sb_placed = 1'b1;
    j.d.harq = failed.d.harq;
    j.sb_old = failed.sb_old;
    j.llr = failed.llr;
    j.es_n0 = failed.es_n0;
    j.sb_init = new[sb_span];
    foreach (j.sb_init[i]) j.sb_init[i] = env.mem.read_byte(failed.d.sb_out_addr + 32'(i));
    j.what = $sformatf("retry of job %0d", failed.num);
    env.prepare_sent(j);
    return j;
  endfunction

  task lim_harq_retry();
    int rvs[$] = '{0, 2, 3, 1, 0, 2};
    env.auto_resume = 1'b0;
    for (int round = 0; round < 3; round++) begin
      stn_tb_job list[$];
      stn_tb_job failed;
      stn_tb_job again;
      bit        shared = round == 2;
      bit        read_error = round == 1;
      bit [31:0] fault_addr;
      stn_tb_job first = env.gen.make(round == 0 ? K_MAX : env.gen.pick_k(10));
      first.d.iter_limit = ITER_W'(env.range(1, 2));
      first.d.esd_en = 1'b0;
      harq_chain(list, first, rvs, shared, env.gen.chance(50), env.range(90, 140));
      mark(list[$], "lim_harq_rv_wrap");

      env.submit(list[0], 1'b1);
      env.drain(2000000);
      failed = list[1];
      fault_addr = (read_error ? failed.d.sb_in_addr : failed.d.sb_out_addr)
                   + 32'((int'(failed.d.ncb) * env.range(20, 80) / 100) / 8 * 8);
      env.inject(failed, read_error ? STREAM_SB_RD : STREAM_SB_WR, fault_addr, env.gen.chance(50));
      failed.what = {failed.what, read_error ? ", soft-buffer read error" : ", write-back error"};
      require(failed, failed.exp.halt && failed.exp.sb_invalid, "halt and soft buffer invalid");
      env.submit(failed, 1'b0);

      // an encode and a decode job behind the halting job may not start before RESUME
      begin
        int        k = env.gen.pick_k(5);
        stn_tb_job held = enc_job(k, 0, kw(k), env.range(1, 3 * k), env.range(0, 3));
        held.what = {held.what, ", held by the halt"};
        env.submit(held, 1'b0);
        mark(held, "lim_enc_held_by_halt");
        env.submit(valid_job(env.gen.pick_k(5)), 1'b0);
      end
      env.advance_pi();
      wait_halt(failed, 1000);
      check_fault_fired(failed);

      if (!shared) begin
        again = retry_of(failed);
        require(again, same_bytes(again.exp.sb_out, list[2].sb_old),
                "retry gives the soft buffer the failed job would have");
        mark(again, "lim_harq_retry");
      end else begin
        // the first transmission again, then the chain combines with its buffer
        again = env.gen.copy(list[0]);
        again.sb_placed = 1'b1;
        again.llr = list[0].llr;
        again.sb_init = new[list[0].sb_init.size()];
        foreach (again.sb_init[i]) again.sb_init[i] = env.mem.read_byte(again.d.sb_out_addr + 32'(i));
        again.what = "first transmission again on an invalid buffer";
        env.prepare_sent(again);
        list[2].sb_old = again.exp.sb_out;
        list[2].what = {list[2].what, ", after the restart"};
        mark(again, "lim_harq_restart");
      end
      env.resume();
      env.submit(again, 1'b0);
      for (int i = 2; i < list.size(); i++) begin
        if (i > 2) list[i].sb_old = list[i-1].exp.sb_out;
        env.expect_result(list[i]);
        env.submit(list[i], env.gen.chance(50));
      end
      env.advance_pi();
      env.drain(3000000);
    end
    env.auto_resume = 1'b1;
    finish_jobs(100000);
  endtask

  // ITERATION LIMITS AND STOP RULES
  function stn_tb_job stop_job(int k, int limit, int rule, dec_mode_e mode);
    stn_tb_job j = env.gen.make(k);
    j.d.iter_limit = ITER_W'(limit);
    j.d.mode = mode;
    j.d.crc_stop = rule == RULE_CRC || rule == RULE_BOTH;
    j.d.sign_count = (rule == RULE_SIGN || rule == RULE_BOTH) ? SIGN_W'(env.range(1, limit)) : '0;
    if (j.d.crc_stop && j.d.crc_len == 0) begin
      j.d.crc_len = CRC_LEN_W'(k - int'(j.d.f) >= 24 ? 24 : 8);
      j.d.crc_poly = CRC_MAX'(k - int'(j.d.f) >= 24 ? 'h864CFB : 'h9B);
    end
    fit_crc(j);
    if (mode == MODE_MAX_LOG) j.d.ext_scale = SCALE_W'(env.gen.chance(50) ? (env.gen.chance(50) ? 1 : 16)
                                                       : env.range(1, 16));
    j.d.esd_en = env.gen.chance(20);
    j.es_n0 = es_n0_for(j, env.range(-10, 30) / 10.0);
    j.what = $sformatf("limit %0d, rule %0d", limit, rule);
    return j;
  endfunction

  task lim_iter_stop();
    stn_tb_job list[$];
    int        stops[2][4];
    for (int limit = 1; limit <= ITER_MAX; limit++) begin
      for (int rule = 0; rule < 4; rule++) begin
        for (int m = 0; m < 2; m++) begin
          dec_mode_e mode = m == 0 ? MODE_LOG_MAP : MODE_MAX_LOG;
          stn_tb_job j = stop_job(env.gen.chance(25) ? K_MIN : env.gen.pick_k(0), limit, rule, mode);
          env.prepare(j);
          stops[m][int'(j.exp.stop)]++;
          if (rule == RULE_NONE) require(j, j.exp.half_iters == 2 * limit, "runs to its limit");
          if (mode == MODE_MAX_LOG && j.d.ext_scale == 1) mark(j, "lim_scale_1");
          if (mode == MODE_MAX_LOG && j.d.ext_scale == 16) mark(j, "lim_scale_16");
          mark(j, $sformatf("lim_limit_%0d", limit));
          list.push_back(j);
        end
      end
    end
    // The sign rule met at the limit: stable from iteration 2, sign count L - 1, so the rule
    // and the limit hold at the same half-iteration and the sign rule wins
    for (int limit = 2; limit <= ITER_MAX; limit++) begin
      stn_tb_job j = stop_job(env.gen.pick_k(5), limit, RULE_SIGN, limit % 2 ? MODE_MAX_LOG : MODE_LOG_MAP);
      j.d.sign_count = SIGN_W'(limit - 1);
      j.d.esd_en = 1'b0;
      j.d.f = '0;
      j.d.ncb = CB_W'(kw(int'(j.d.k)));
      j.d.e = CB_W'(3 * (int'(j.d.k) + 4));
      j.d.ext_scale = SCALE_W'(env.range(8, 16));
      j.noiseless = 1'b1;
      j.what = "sign rule at the limit";
      env.prepare(j);
      require(j, j.exp.stop == STOP_SIGN && j.exp.half_iters == 2 * limit, "sign stop at 2L");
      stops[limit % 2][int'(j.exp.stop)]++;
      mark(j, "lim_sign_at_limit");
      list.push_back(j);
    end

    // Sign counts the limit can never reach, with and without the CRC stop
    for (int i = 0; i < 4; i++) begin
      int        limit = env.range(1, ITER_MAX);
      stn_tb_job j = stop_job(env.gen.pick_k(5), limit, i % 2 ? RULE_BOTH : RULE_SIGN,
                              i < 2 ? MODE_LOG_MAP : MODE_MAX_LOG);
      j.d.sign_count = SIGN_W'(i == 0 ? 15 : env.range(limit, 15));
      j.noiseless = 1'b1;
      j.d.crc_stop = 1'b0;
      j.what = "sign count beyond reach";
      env.prepare(j);
      require(j, j.exp.stop == STOP_LIMIT, "stop at the limit");
      mark(j, "lim_sign_unreachable");
      list.push_back(j);
    end
    for (int m = 0; m < 2; m++) begin
      for (int s = STOP_CRC; s <= STOP_LIMIT; s++) begin
        if (stops[m][s] == 0) begin
          stn_tb_report::fail(-1, $sformatf("test precondition: stop reason %0d in mode %0d", s, m),
                              "in some job", "in none");
        end
      end
    end
    submit_all(list);
    finish_jobs(4000000);
  endtask

  // EARLY STATE DECISION AT EXTREME SETTINGS
  // The interface note states that T of 122 or more decides no stage, and the decoder note
  // that a start beyond the limit decides nothing. Both are checked on the model.
  function stn_tb_job esd_job(int k, int threshold, int start, int limit, bit clean);
    stn_tb_job j = env.gen.make(k);
    j.d.f = '0;
    j.d.ncb = CB_W'(kw(k));
    j.d.e = CB_W'(3 * (k + 4));
    fit_crc(j);
    j.d.iter_limit = ITER_W'(limit);
    j.d.esd_en = 1'b1;
    j.d.esd_threshold = 8'(threshold);
    j.d.esd_start = ITER_W'(start);
    j.d.crc_stop = env.gen.chance(30);
    j.noiseless = clean;
    j.es_n0 = es_n0_for(j, env.range(-5, 25) / 10.0);
    j.what = $sformatf("ESD T=%0d S=%0d L=%0d %s", threshold, start, limit, clean ? "noiseless" : "noisy");
    env.prepare(j);
    return j;
  endfunction

  // Stages newly decided in half-iterations below h
  function int decided_before(stn_tb_job j, int h);
    int count = 0;
    if (j.trace == null) return 0;
    for (int i = 1; i < h && i <= j.trace.half.size(); i++) count += j.trace.half[i-1].decided_new;
    return count;
  endfunction

  task lim_esd_edges();
    stn_tb_job list[$];
    int        thresholds[5] = '{0, 1, 121, 122, 255};
    int        limits[4] = '{1, 2, 5, 8};
    int        decided_t0 = 0;
    foreach (thresholds[t]) begin
      for (int s = 0; s < 4; s++) begin
        int        limit = limits[(t + s) % 4];
        int        start = s == 0 ? 1 : s == 1 ? limit : s == 2 ? limit + 1 : 15;
        int        k = (t + s) % 3 == 0 ? K_MIN : env.gen.pick_k(5);
        stn_tb_job j = esd_job(k, thresholds[t], start, limit, s % 2 == 0);
        int        decided = stn_tb_expect::decided_stages(j);
        if (thresholds[t] >= 122) begin
          require(j, decided == 0, "no stage decided at T of 122 or more");
          mark(j, "lim_esd_threshold_high");
        end
        if (start > limit) begin
          require(j, decided == 0, "no stage decided with the start beyond the limit");
          mark(j, "lim_esd_start_beyond");
        end
        if (start == limit && start > 1) begin
          require(j, decided_before(j, 2 * start - 1) == 0, "no decision before 2S - 1");
          if (decided > 0) mark(j, "lim_esd_start_at_limit");
        end
        if (thresholds[t] == 0 && decided > 0) begin
          decided_t0++;
          mark(j, "lim_esd_threshold_0");
        end
        list.push_back(j);
      end
    end
    if (decided_t0 == 0) stn_tb_report::fail(-1, "test precondition: stages decided at T = 0",
                                             "in some job", "in none");

    // K = 6,144 at both ends of the threshold, from iteration 1 to the largest limit
    list.push_back(esd_job(K_MAX, 0, 1, ITER_MAX, 1'b0));
    require(list[$], stn_tb_expect::decided_stages(list[$]) > 0, "stages decided at T = 0");
    mark(list[$], "lim_esd_k6144_threshold_0");
    list.push_back(esd_job(K_MAX, 255, 1, 2, 1'b1));
    require(list[$], stn_tb_expect::decided_stages(list[$]) == 0, "no stage decided at T = 255");
    mark(list[$], "lim_esd_threshold_high");
    list.push_back(esd_job(K_MAX, 121, 1, 2, 1'b1));
    list.push_back(esd_job(K_MIN, 0, 1, 1, 1'b1));
    require(list[$], decided_before(list[$], 2) > 0, "stages decided in half-iteration 1");
    list.shuffle();
    submit_all(list);
    finish_jobs(4000000);
  endtask

  // ENCODE AND DECODE JOBS INTERLEAVED IN THE RING
  function stn_tb_job enc_job(int k, int f, int ncb, int e, int rv);
    stn_tb_job j = encode_job(k);
    set_geometry(j, f, ncb, e, rv);
    j.what = $sformatf("encode E=%0d", e);
    env.prepare_encode(j);
    if (e == 1) mark(j, "lim_enc_e_one");
    if (e == E_FIELD_MAX && k == K_MAX) mark(j, "lim_enc_e_max_6144");
    if (f == k - 1) mark(j, "lim_enc_filler_one_bit");
    if (stn_rm_model::k0(k, ncb, rv) == ncb - 1) mark(j, "lim_enc_k0_last_position");
    return j;
  endfunction

  // An encode job and the decode of what it wrote, sent back as +-31 LLRs. The decode
  // must give the information bits whatever the model says.
  task encode_loop(int k, int f, int ncb, int e, int rv);
    stn_tb_job enc = enc_job(k, f, ncb, e, rv);
    stn_tb_job dec;
    enc.keep = 1'b1;
    enc.what = {enc.what, " for the loop"};
    env.submit(enc, 1'b1);
    env.drain(2000000);
    dec = env.gen.copy(enc);
    dec.d.job_type = JOB_DECODE;
    dec.d.harq = 1'b0;
    dec.d.sb_write = e > max_e(k, f, ncb);
    dec.d.esd_en = 1'b0;
    dec.d.crc_len = CRC_LEN_W'(k - f > 24 ? 24 : 0);
    dec.d.crc_poly = CRC_MAX'('h864CFB);
    dec.d.crc_stop = 1'b1;
    dec.d.iter_limit = ITER_W'(ITER_MAX);
    dec.d.sign_count = '0;
    dec.d.ext_scale = SCALE_W'(16);
    dec.d.mode = MODE_LOG_MAP;
    dec.sb_placed = 1'b0;
    dec.noiseless = 1'b1;
    dec.check_info = 1'b1;
    dec.llr = new[e];
    foreach (dec.llr[n]) begin
      bit value = env.mem.read_byte(enc.d.out_addr + 32'(n / 8)) >> (n % 8);
      dec.llr[n] = byte'(value ? -CH_MAX : CH_MAX);
    end
    dec.what = $sformatf("decode of job %0d's output", enc.num);
    env.prepare_sent(dec);
    env.submit(dec, 1'b1);
    env.drain(2000000);
    mark(dec, dec.walks > 1 ? "lim_enc_loop_repeat" : "lim_enc_loop");
  endtask

  task lim_enc_mix();
    stn_tb_job encodes[$];
    stn_tb_job decodes[$];
    int        n40 = non_null(K_MIN, 0, kw(K_MIN));
    int        n6144 = non_null(K_MAX, 0, kpi(K_MAX));
    int        k = env.gen.pick_k(5);

    // Encode jobs at the smallest and largest K, E and filler
    encodes.push_back(enc_job(K_MIN, 0, kpi(K_MIN), 1, 0));
    encodes.push_back(enc_job(K_MIN, 39, kpi(K_MIN) + 1, E_FIELD_MAX, 3));
    encodes.push_back(enc_job(K_MIN, 0, kw(K_MIN), n40, 2));
    encodes.push_back(enc_job(K_MIN, 0, kw(K_MIN), n40 + 1, 1));
    encodes.push_back(enc_job(K_MAX, 0, kw(K_MAX), 1, 3));
    encodes.push_back(enc_job(K_MAX, 0, kpi(K_MAX), E_FIELD_MAX, 1));
    encodes.push_back(enc_job(K_MAX, K_MAX - 1, kpi(K_MAX) + 1, env.range(1, 64), 3));
    encodes.push_back(enc_job(K_MAX, 0, kpi(K_MAX), n6144 - 1, 0));

    // Decode jobs of the rate-recovery limits between them
    decodes.push_back(short_job(K_MIN, 1, 0));
    decodes.push_back(walk_job(K_MIN, 0, kpi(K_MIN) + 1, 3, HARQ_SHARED, 3000));
    decodes.push_back(short_job(env.gen.pick_k(5), 9, 3));
    decodes.push_back(geometry_job(K_MIN, 39, kpi(K_MIN), 5, 0, "F=K-1, N=5"));
    decodes.push_back(short_job(K_MAX, env.range(1, 64), 2));
    decodes.push_back(walk_job(k, 0, kw(k), 1, HARQ_SEPARATE, 2 * max_e(k, 0, kw(k)) + 5 > E_FIELD_MAX
                               ? E_FIELD_MAX : 2 * max_e(k, 0, kw(k)) + 5));
    decodes.push_back(short_job(env.gen.pick_k(5), 3, 1));
    decodes.push_back(geometry_job(56, 40, kw(56), max_e(56, 40, kw(56)), 2, "K=56 F=40"));

    // Sixteen jobs queued with one RING_PI write, alternating types
    foreach (encodes[i]) begin
      env.submit(encodes[i], 1'b0);
      env.submit(decodes[i], 1'b0);
      mark(encodes[i], "lim_enc_ring_alternating");
    end
    env.advance_pi();
    env.drain(3000000);

    encode_loop(K_MAX, 40, kw(K_MAX), E_FIELD_MAX, 0);
    encode_loop(K_MIN, 0, kw(K_MIN), E_FIELD_MAX, 3);
    k = env.gen.pick_k(10);
    encode_loop(k, 0, kpi(k), 3 * non_null(k, 0, kpi(k)) + 1, env.range(0, 3));
    finish_jobs(100000);
  endtask

  // CORNERS
  // Each field drawn from the ends of its range, so that limits meet in one job. Loads are
  // kept to 300 walks and about 120,000 soft-buffer bytes, because longer ones are the
  // case of lim_walks_max.
  function stn_tb_job corner_job();
    int        sizes[4] = '{K_MIN, 56, K_MAX, 0};
    int        signs[3] = '{0, 1, 15};
    int        k = sizes[env.range(0, 3)];
    int        f;
    int        ncb;
    int        n;
    int        e;
    int        walks_max;
    int        limit;
    stn_tb_job j;
    if (k == 0) k = env.gen.pick_k(10);
    case (env.range(0, 3))
      0: f = 0;
      1: f = k - 1;
      2: f = k / 4;
      default: f = env.range(1, k > 64 ? 40 : 15);
    endcase
    case (env.range(0, 3))
      0: ncb = kpi(k);
      1: ncb = kpi(k) + 1;
      2: ncb = kw(k) - 1;
      default: ncb = kw(k);
    endcase
    n = non_null(k, f, ncb);
    case (env.range(0, 4))
      0: e = 1;
      1: e = max_e(k, f, ncb) >= 1 ? max_e(k, f, ncb) : n;
      2: e = n;
      3: e = n + 1;
      default: e = E_FIELD_MAX;
    endcase
    walks_max = 120000 / ncb < 300 ? 120000 / ncb : 300;
    if (e > walks_max * n) e = walks_max * n;
    j = shaped(k, f, ncb, e, env.range(0, 3));
    limit = env.gen.chance(50) ? 1 : env.gen.chance(50) ? ITER_MAX : env.range(2, ITER_MAX - 1);
    j.d.iter_limit = ITER_W'(limit);
    j.d.sign_count = SIGN_W'(signs[env.range(0, 2)]);
    j.d.crc_stop = env.gen.chance(50);
    j.d.mode = env.gen.chance(50) ? MODE_MAX_LOG : MODE_LOG_MAP;
    j.d.ext_scale = SCALE_W'(env.gen.chance(50) ? 1 : 16);
    j.d.esd_en = env.gen.chance(40);
    j.d.esd_threshold = 8'(env.gen.chance(50) ? 0 : 255);
    j.d.esd_start = ITER_W'(env.gen.chance(50) ? 1 : env.gen.chance(50) ? limit : 15);
    set_harq(j, env.range(0, 2));
    j.noiseless = env.gen.chance(30);
    j.what = "corner";
    env.prepare(j);
    mark_geometry(j);
    return j;
  endfunction

  task lim_corners();
    stn_tb_job list[$];
    env.mem.cfg.aw_ready_pct = env.range(40, 100);
    env.mem.cfg.w_ready_pct = env.range(40, 100);
    env.mem.cfg.r_valid_pct = env.range(50, 100);
    for (int i = 0; i < jobs; i++) list.push_back(corner_job());
    submit_all(list);
    finish_jobs(4000000);
  endtask

  // COLUMN PERMUTATION LOADED BETWEEN JOBS
  // Each round loads a new table while idle: identity, reversed, shuffled, the standard
  // table with two entries swapped. Jobs that differ run on it, among them a combining job
  // whose soft buffer a job wrote under the table before, and an encode job decoded back.
  task write_perm(int columns[32]);
    env.perm = columns;
    for (int p = 0; p < 32; p++) env.host.write_ok(REG_PERM_BASE + 12'(4 * p), 32'(columns[p]));
    env.host.read_expect(REG_PERM_BASE + 12'(4 * 31), 32'(columns[31]), 32'h1F, "PERM[31]");
  endtask

  task lim_perm_switch();
    stn_tb_job previous;
    for (int round = 0; round < 5; round++) begin
      int        columns[32];
      stn_tb_job list[$];
      stn_tb_job writer;
      int        k = round == 0 ? K_MIN : round == 4 ? K_MAX : env.gen.pick_k(5);
      int        f;
      int        a;
      int        b;
      columns = stn_tb_jobgen::STANDARD_PERM;
      case (round)
        0: foreach (columns[i]) columns[i] = i;
        1: foreach (columns[i]) columns[i] = 31 - i;
        2: columns.shuffle();
        3: begin
          a = env.range(0, 31);
          b = (a + env.range(1, 31)) % 32;
          columns[a] = stn_tb_jobgen::STANDARD_PERM[b];
          columns[b] = stn_tb_jobgen::STANDARD_PERM[a];
        end
        default: columns.shuffle();
      endcase
      write_perm(columns);

      // a combining job on the soft buffer written under the previous table
      if (previous != null) begin
        stn_tb_job j = env.gen.copy(previous);
        j.perm = env.perm;
        j.d.harq = 1'b1;
        j.d.sb_write = 1'b1;
        j.sb_placed = 1'b1;
        j.d.sb_in_addr = previous.d.sb_out_addr;
        j.d.sb_out_addr = env.alloc(int'(j.d.ncb) + 16);
        env.random_bytes(j.sb_init, (int'(j.d.ncb) + 7) / 8 * 8 + 8);
        j.sb_old = previous.exp.sb_out;
        j.d.rv = 2'(env.range(0, 3));
        env.gen.send(j);
        j.what = "combining with a soft buffer of the table before";
        env.prepare_sent(j);
        mark(j, "lim_perm_harq_across");
        list.push_back(j);
      end

      // jobs that differ in size, filler, Ncb and rv
      for (int i = 0; i < 3; i++) begin
        int        kj = i == 0 ? k : env.gen.pick_k(8);
        int        fj = env.gen.chance(50) ? env.range(1, kj > 64 ? 40 : 15) : 0;
        int        ncb = env.range(kpi(kj), kw(kj));
        stn_tb_job j = shaped(kj, fj, ncb, env.range(kj / 3, max_e(kj, fj, ncb)), env.range(0, 3));
        j.what = "on a loaded columns";
        env.prepare(j);
        mark(j, "lim_perm_switch");
        list.push_back(j);
      end
      f = env.gen.chance(50) ? env.range(1, k > 64 ? 40 : 15) : 0;
      list.push_back(enc_job(k, f, env.range(kpi(k), kw(k)), env.range(1, 3 * k), env.range(0, 3)));

      // rv 3 at Ncb = KPI + 1 starts on position KPI, the first parity-1 value, which
      // holds a value only when the table's first column is not all null (P[0] >= ND)
      begin
        int        n = non_null(k, 0, kpi(k) + 1);
        stn_tb_job j = shaped(k, 0, kpi(k) + 1, n, 3);
        j.d.sb_write = 1'b1;
        j.what = "walk from position KPI";
        env.prepare(j);
        if (columns[0] >= stn_rm_model::nd(k)) mark(j, "lim_k0_last_non_null");
        list.push_back(j);
        list.push_back(enc_job(k, 0, kpi(k) + 1, n + 1, 3));
      end

      // the writer of the next round's soft buffer
      writer = shaped(k, f, kw(k), max_e(k, f, kw(k)), env.range(0, 3));
      writer.d.sb_write = 1'b1;
      writer.d.harq = 1'b0;
      writer.keep = 1'b1;
      writer.sb_placed = 1'b0;
      writer.what = "soft buffer for the next columns";
      env.prepare(writer);
      list.push_back(writer);
      submit_all(list);
      env.drain(3000000);
      previous = writer;

      encode_loop(k, f, kw(k), max_e(k, f, kw(k)), env.range(0, 3));
    end
    finish_jobs(100000);
  endtask
endclass
