// TESTS OF EARLY STATE DECISION, HARQ, REPETITION AND ENCODE JOBS
class stn_tb_feature_tests extends stn_tb_tests;
  localparam int CRC24A = 'h864CFB;

  function new(stn_tb_env env, int jobs, string latency_file);
    super.new(env, jobs, latency_file);
  endfunction

  virtual task run(string name);
    case (name)
      "esd_random": esd_random();
      "esd_crc_fail": esd_crc_fail();
      "esd_high_snr": esd_high_snr();
      "esd_k40": esd_k40();
      "esd_conflict": esd_conflict();
      "esd_back_to_back": esd_back_to_back();
      "esd_after_reset": esd_after_reset();
      "energy": energy();
      "harq_saturate": harq_saturate();
      "harq_repeat": harq_repeat();
      "harq_err_sbwr": harq_error(1'b0);
      "harq_err_sbrd": harq_error(1'b1);
      "harq_reset": harq_reset();
      "random_harq": random_harq();
      "latency_harq": latency_harq();
      "enc_random": enc_random();
      "enc_k40": enc_k40();
      "enc_err": enc_err();
      "enc_reset": enc_reset();
      "enc_loop": enc_loop();
      "latency_enc": latency_enc();
      default: super.run(name);
    endcase
  endtask

  // HELPERS
  function void set_esd(stn_tb_job j, int threshold, int start);
    j.d.esd_en = 1'b1;
    j.d.esd_threshold = 8'(threshold);
    j.d.esd_start = ITER_W'(start);
  endfunction

  // Rate 1/3, Ncb = KW, no filler
  function void full_rate(stn_tb_job j);
    int k = int'(j.d.k);
    j.d.f = '0;
    j.d.ncb = CB_W'(stn_rm_model::kw(k));
    j.d.e = CB_W'(3 * (k + 4));
  endfunction

  // A model fact the test relies on. A case that misses it fails, because the test would
  // otherwise pass without reaching its point.
  function void require(stn_tb_job j, bit holds, string what);
    if (!holds) stn_tb_report::fail(j.num, {"test precondition: ", what}, "holds in the model",
                                    "does not");
  endfunction

  // First decided stage of decoder dec in [lo, hi), -1 if none
  function int decided_in(stn_tb_job j, int dec, int lo, int hi);
    if (j.trace == null) return -1;
    for (int s = lo; s < hi; s++) if (j.trace.decided[dec][s] >= 0) return s;
    return -1;
  endfunction

  // Some read burst of the stream covers the byte
  function bit read_covers(int id, bit [31:0] addr);
    foreach (env.mem.ar_log[i]) begin
      if (env.mem.ar_log[i].id == id && addr >= env.mem.ar_log[i].addr
          && addr < env.mem.ar_log[i].addr + 32'(8 * env.mem.ar_log[i].beats))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // EARLY STATE DECISION
  task esd_random();
    int decided_jobs = 0;
    env.gen.esd_pct = 50;
    env.gen.random_pair_pct = 20;
    env.mem.cfg.aw_ready_pct = env.range(40, 100);
    env.mem.cfg.w_ready_pct = env.range(40, 100);
    env.mem.cfg.r_valid_pct = env.range(50, 100);
    for (int i = 0; i < jobs; i++) begin
      stn_tb_job j = env.gen.draw(0, 8);
      // thresholds near the useful range as well as the extremes
      if (j.d.esd_en && env.gen.chance(60)) j.d.esd_threshold = 8'(env.range(10, 80));
      if (j.d.esd_en && env.gen.chance(50)) j.d.esd_start = ITER_W'(env.range(1, 3));
      env.prepare(j);
      if (stn_tb_expect::decided_stages(j) > 0) decided_jobs++;
      env.submit(j, env.gen.chance(50));
    end
    $display("ESD %0d of %0d jobs with decided stages", decided_jobs, jobs);
    if (decided_jobs == 0) stn_tb_report::fail(-1, "test precondition: decided stages", "in some job",
                                               "in none");
    finish_jobs(3000000);
  endtask

  // States decided in the first half-iteration, then a CRC failure at the limit. The
  // block carries a CRC24A, but the descriptor checks a CRC16, which the block fails.
  task esd_crc_fail();
    stn_tb_job list[$];
    int        sizes[3] = '{40, 528, 6144};
    for (int i = 0; i < 3 + jobs; i++) begin
      int        k = i < 3 ? sizes[i] : env.gen.pick_k(10);
      stn_tb_job j = env.gen.make(k);
      bit        found = 1'b0;
      full_rate(j);
      j.d.crc_stop = 1'b1;
      j.d.sign_count = '0;
      j.d.iter_limit = ITER_W'(env.range(1, 3));
      set_esd(j, env.range(10, 60), 1);
      j.noiseless = 1'b1;
      j.what = "decided in h = 1, CRC fails to the limit";
      // a payload whose CRC16 fails, drawn again on the rare pass
      for (int t = 0; t < 8 && !found; t++) begin
        j.d.crc_len = CRC_LEN_W'(24);
        j.d.crc_poly = CRC_MAX'(CRC24A);
        env.gen.make_llr(j);
        j.d.crc_len = CRC_LEN_W'(16);
        j.d.crc_poly = CRC_MAX'('h1021);
        found = !stn_crc::passes(16, 'h1021, j.info, 0);
        if (!found) j.seed = j.seed + 1;
      end
      env.prepare_sent(j);
      require(j, j.exp.stop == STOP_LIMIT && j.exp.crc == CRC_FAIL, "stop at the limit, CRC fail");
      require(j, j.trace != null && j.trace.half.size() != 0 && j.trace.half[0].decided_new > 0,
              "stages decided in half-iteration 1");
      list.push_back(j);
    end
    submit_all(list);
    finish_jobs(2000000);
  endtask

  // High SNR: decisions chain over window edges and up to segment boundaries (DR3)
  task esd_high_snr();
    stn_tb_job list[$];
    int        sizes[4] = '{6144, 1056, 200, 40};
    foreach (sizes[i]) begin
      for (int m = 0; m < 2; m++) begin
        stn_tb_job j = env.gen.make(sizes[i]);
        int        k = sizes[i];
        int        w = k / 4;
        full_rate(j);
        j.d.crc_stop = 1'b0;
        j.d.sign_count = '0;
        j.d.iter_limit = ITER_W'(env.range(2, 4));
        j.d.mode = m == 0 ? MODE_LOG_MAP : MODE_MAX_LOG;
        set_esd(j, m == 0 ? 40 : env.range(20, 60), 1);
        j.noiseless = 1'b1;
        j.check_info = 1'b1;
        j.what = "high SNR, decisions chained";
        env.gen.make_llr(j);
        env.prepare_sent(j);
        // decided stages on both sides of a window edge and next to each segment start
        if (w > 32) require(j, decided_in(j, 0, 31, 32) >= 0 && decided_in(j, 0, 32, 33) >= 0,
                            "stages 31 and 32 decided");
        for (int t = 1; t < 4; t++) begin
          require(j, decided_in(j, 0, t * w - 1, t * w) >= 0, "last stage of a segment decided");
          require(j, decided_in(j, 0, t * w + 2, t * w + 3) >= 0, "stage 2 of a segment decided");
          require(j, decided_in(j, 0, t * w, t * w + 2) < 0, "stages 0 and 1 of a segment undecided");
        end
        list.push_back(j);
      end
    end
    for (int i = 0; i < jobs; i++) begin
      stn_tb_job j = env.gen.make(env.gen.pick_k(15));
      j.d.sign_count = '0;
      set_esd(j, env.range(20, 120), env.range(1, 2));
      j.es_n0 = j.es_n0 + 3.0;
      j.what = "strong channel";
      env.prepare(j);
      list.push_back(j);
    end
    list.shuffle();
    submit_all(list);
    finish_jobs(3000000);
  endtask

  // K = 40: ten-stage segments, decisions next to every segment boundary (DR4)
  task esd_k40();
    stn_tb_job list[$];
    int        boundary_jobs = 0;
    for (int i = 0; i < jobs; i++) begin
      stn_tb_job j = env.gen.make(K_MIN);
      bit        clean = i % 3 != 2;
      if (clean) full_rate(j);
      j.d.sign_count = SIGN_W'(i % 4 == 0 ? 1 : 0);
      j.d.crc_stop = i % 2 == 0;
      set_esd(j, env.range(0, 90), 1 + i % 3);
      j.noiseless = clean;
      j.what = clean ? "K=40 ESD, noiseless" : "K=40 ESD, noisy";
      env.prepare(j);
      // a decided stage on either side of a segment boundary
      for (int t = 1; t < 4; t++) begin
        if (decided_in(j, 0, 10 * t - 1, 10 * t) >= 0 && decided_in(j, 0, 10 * t + 2, 10 * t + 3) >= 0)
        begin
          boundary_jobs++;
          stn_tb_cover::hit("esd_k40_boundary");
          break;
        end
      end
      list.push_back(j);
    end
    if (boundary_jobs == 0) stn_tb_report::fail(-1, "test precondition: stages 9 and 12, 19 and 22 or 29 and 32 decided",
                                                "in some job", "in none");
    submit_all(list);
    finish_jobs(600000);
  endtask

  // The two decoders decide a bit differently (DR11). Systematic and parity 1 come from
  // block a, parity 2 from block b, which differs from a in a burst of bits, so each decoder
  // sees a consistent but different block.
  function stn_tb_job conflict_job(int k);
    stn_tb_job j = env.gen.make(k);
    int        d0[];
    int        d1[];
    int        d2[];
    int        b0[];
    int        b1[];
    int        b2[];
    bit        other[];
    bit        e_bits[];
    int        first;
    full_rate(j);
    j.d.crc_stop = 1'b0;
    j.d.sign_count = '0;
    j.d.iter_limit = ITER_W'(env.range(2, 4));
    set_esd(j, env.range(0, 30), 1);
    env.gen.make_llr(j);
    other = j.info;
    first = env.range(2, k - 12);
    for (int n = first; n < first + 8; n++) other[n] = !other[n];
    stn_channel::encode(k, 0, int'(j.d.f1), int'(j.d.f2), j.info, d0, d1, d2);
    stn_channel::encode(k, 0, int'(j.d.f1), int'(j.d.f2), other, b0, b1, b2);
    for (int n = 0; n < k; n++) d2[n] = b2[n];
    stn_channel::rate_match(k, 0, int'(j.d.e), int'(j.d.ncb), int'(j.d.rv), j.perm, d0, d1, d2,
                            e_bits);
    env.gen.noiseless(e_bits, j.seed, j.llr);
    j.noiseless = 1'b1;
    j.what = $sformatf("parity 2 of another block from bit %0d", first);
    return j;
  endfunction

  task esd_conflict();
    stn_tb_job list[$];
    int        found = 0;
    for (int t = 0; t < 40 && found < 2 + jobs / 2; t++) begin
      stn_tb_job j = conflict_job(t % 3 == 0 ? K_MIN : env.gen.pick_k(5));
      int        both;
      int        differ;
      env.prepare_sent(j);
      stn_tb_expect::conflicts(j, both, differ);
      $display("CONFLICT job %0d K=%0d bits decided by both %0d, differently %0d", j.num, j.d.k,
               both, differ);
      if (differ == 0) continue;
      found++;
      stn_tb_cover::hit("esd_conflict");
      list.push_back(j);
    end
    if (found == 0) stn_tb_report::fail(-1, "test precondition: conflicting decided bits",
                                        "in some job", "none in 40 draws");
    for (int i = 0; i < jobs / 2; i++) list.push_back(valid_job(env.gen.pick_k(5)));
    submit_all(list);
    finish_jobs(2000000);
  endtask

  // The second job of a pair reads decided-state words, flags and hard bits left by the
  // first, which decided many states, and must start clean (DR2)
  function void esd_pair(ref stn_tb_job list[$], input int k);
    stn_tb_job first = env.gen.make(k);
    stn_tb_job second;
    full_rate(first);
    first.d.crc_stop = 1'b0;
    first.d.sign_count = '0;
    first.d.iter_limit = ITER_W'(ITER_MAX);
    set_esd(first, env.range(10, 50), 1);
    first.noiseless = 1'b1;
    first.what = "first of an ESD pair";
    env.prepare(first);
    require(first, stn_tb_expect::decided_stages(first) > k / 2, "many states decided");
    second = env.gen.copy(first);
    second.noiseless = 1'b0;
    second.d.iter_limit = ITER_W'(env.range(1, 3));
    second.d.crc_stop = env.gen.chance(50);
    second.d.sign_count = SIGN_W'(env.range(0, 1));
    second.d.esd_threshold = 8'(env.range(10, 120));
    second.d.rv = 2'(env.range(0, 3));
    second.es_n0 = env.range(-10, 20) / 10.0 + 10.0 * $log10(real'(k) / real'(second.d.e));
    second.what = $sformatf("block of job %0d, new noise, after its decisions", first.num);
    env.gen.send(second);
    env.prepare_sent(second);
    list.push_back(first);
    list.push_back(second);
  endfunction

  task esd_back_to_back();
    stn_tb_job list[$];
    for (int i = 0; i < jobs; i++) begin
      list.delete();
      esd_pair(list, i == 0 ? K_MAX : i == 1 ? K_MIN : env.gen.pick_k(10));
      foreach (list[n]) env.submit(list[n], n == list.size() - 1);
      stn_tb_cover::hit("esd_pair");
    end
    finish_jobs(3000000);
  endtask

  // ESD from iteration 1 on random memory after power-up, then again after a reset in
  // the middle of an ESD decode
  task esd_after_reset();
    stn_tb_job list[$];
    stn_tb_job j;
    bit [31:0] last_llr;
    longint    deadline;
    bit        read_in;
    bit        written;

    // A job that decides stages, drawn again on the rare one that decides none
    for (int t = 0; t < 8; t++) begin
      j = env.gen.make(env.gen.pick_k(20));
      set_esd(j, env.range(10, 60), 1);
      j.d.sign_count = SIGN_W'(1);
      j.what = "ESD job on power-up memory";
      env.prepare(j);
      if (stn_tb_expect::decided_stages(j) > 0) break;
    end
    require(j, stn_tb_expect::decided_stages(j) > 0, "stages decided on power-up memory");
    env.submit(j, 1'b1);
    env.drain(1000000);

    // Reset once the first job of a pair is read in and decoding
    list.delete();
    esd_pair(list, K_MAX);
    env.consumer_paused = 1'b1;
    env.submit(list[0], 1'b1);
    last_llr = list[0].d.llr_addr + 32'(int'(list[0].d.e) - 1);
    deadline = env.vif.cycle + 2000000;
    while (!(read_covers(STREAM_LLR_RD, last_llr) && env.mem.reads_open == 0)
           && env.vif.cycle < deadline) begin
      env.cycles(16);
    end
    env.cycles(env.range(2000, 12000));
    env.mem.reset_reads_open = 0;
    env.reset_dut(env.range(1, 4));
    read_in = read_covers(STREAM_LLR_RD, last_llr) && env.mem.reset_reads_open == 0;
    written = env.mem.count_bursts(1'b0, STREAM_DEC_WR, list[0].d.out_addr,
                                   list[0].d.out_addr + 32'(list[0].out_bytes()), 0) != 0;
    require(list[0], read_in, "last LLR word read before the reset");
    require(list[0], !written, "no decoded-bit write before the reset");
    if (read_in && !written) stn_tb_cover::hit("reset_during_esd_decode");

    env.consumer_paused = 1'b0;
    list[1].what = "ESD job after a reset in an ESD decode";
    env.submit(list[1], 1'b1, 1'b1);
    for (int i = 0; i < jobs; i++) begin
      j = env.gen.make(env.gen.pick_k(10));
      set_esd(j, env.range(0, 255), env.range(1, 4));
      env.prepare(j);
      env.submit(j, 1'b1);
    end
    finish_jobs(2000000);
  endtask

  // ENERGY
  // Fixed K = 6,144 jobs whose data depend on the seed alone, with early state decision
  // and the stop rules from the plusargs, one ENERGY line per job
  task energy();
    stn_tb_job list[$];
    real       es_n0 = -4.26;
    int        esd = 0;
    int        threshold = 40;
    int        start = 1;
    string     stop = "crc";
    int        sign = 3;  // used by the sign and both rules
    int        limit = 8;
    bit        crc_stop;
    bit        sign_rule;
    void'($value$plusargs("ES_N0=%f", es_n0));
    void'($value$plusargs("ESD=%d", esd));
    void'($value$plusargs("ESD_THRESH=%d", threshold));
    void'($value$plusargs("ESD_START=%d", start));
    void'($value$plusargs("STOP=%s", stop));
    void'($value$plusargs("SIGN=%d", sign));
    void'($value$plusargs("ITER_LIMIT=%d", limit));

    // STOP RULE
    case (stop)
      "crc": {crc_stop, sign_rule} = 2'b10;
      "sign": {crc_stop, sign_rule} = 2'b01;
      "both": {crc_stop, sign_rule} = 2'b11;
      "none": {crc_stop, sign_rule} = 2'b00;
      default: begin
        stn_tb_report::fail(-1, "STOP plusarg", "crc, sign, both or none", stop);
        return;
      end
    endcase
    if (sign_rule && (sign < 1 || sign >= 2 ** SIGN_W)) begin
      stn_tb_report::fail(-1, "SIGN plusarg", $sformatf("1 to %0d", 2 ** SIGN_W - 1),
                          $sformatf("%0d", sign));
      return;
    end
    if (limit < 1 || limit > ITER_MAX) begin
      stn_tb_report::fail(-1, "ITER_LIMIT plusarg", $sformatf("1 to %0d", ITER_MAX),
                          $sformatf("%0d", limit));
      return;
    end

    env.mem.cfg.set_fast();
    env.host.max_delay = 0;
    env.poll_gap = 0;
    for (int i = 0; i < jobs; i++) begin
      stn_tb_job j = env.gen.make(K_MAX);
      j.d.f = '0;
      j.d.f1 = QPP_F_W'(263);
      j.d.f2 = QPP_F_W'(480);
      j.d.rv = '0;
      j.d.ncb = CB_W'(stn_rm_model::kw(K_MAX));
      j.d.e = CB_W'(18444);
      j.d.crc_len = CRC_LEN_W'(24);
      j.d.crc_poly = CRC_MAX'(CRC24A);
      j.d.crc_stop = crc_stop;
      j.d.iter_limit = ITER_W'(limit);
      j.d.mode = MODE_LOG_MAP;
      j.d.ext_scale = SCALE_W'(16);
      j.d.sign_count = sign_rule ? SIGN_W'(sign) : '0;
      j.d.sb_write = 1'b0;
      j.d.harq = 1'b0;
      j.d.irq = 1'b0;
      j.d.esd_en = esd != 0;
      j.d.esd_threshold = 8'(threshold);
      j.d.esd_start = ITER_W'(start);
      j.es_n0 = es_n0;
      j.keep = 1'b1;
      j.what = "energy";
      env.prepare(j);
      list.push_back(j);
    end
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    env.drain(400000 * jobs);
    foreach (list[i]) begin
      bit [31:0] result = list[i].cmpl[CMPL_RESULT];
      byte       sent[];
      int        errors = 0;
      if (!list[i].consumed) continue;

      // bit errors of the decoded buffer against the transmitted block
      list[i].info_bytes(sent);
      foreach (sent[n]) begin
        byte decoded = env.mem.read_byte(list[i].d.out_addr + 32'(n));
        for (int b = 0; b < 8 && 8 * n + b < int'(list[i].d.k - list[i].d.f); b++) begin
          errors += int'(decoded[b] != sent[n][b]);
        end
      end

      $display("ENERGY seed=%0d job=%0d esd=%0d k=%0d half=%0d stop=%0d status=0x%02h crc=%0d errors=%0d llr_rd=%0d llr_wr=%0d extr_rd=%0d extr_wr=%0d metric_rd=%0d metric_wr=%0d decided_rd=%0d decided_wr=%0d boundary=%0d hard=%0d dropped=%0d",
               stn_tb_report::seed, i, esd != 0, list[i].d.k, result[20:16], result[9:8],
               result[7:0], result[11:10], errors, list[i].cmpl[CMPL_ACC_BASE+0],
               list[i].cmpl[CMPL_ACC_BASE+1], list[i].cmpl[CMPL_ACC_BASE+2],
               list[i].cmpl[CMPL_ACC_BASE+3], list[i].cmpl[CMPL_ACC_BASE+4],
               list[i].cmpl[CMPL_ACC_BASE+5], list[i].cmpl[CMPL_ACC_BASE+6],
               list[i].cmpl[CMPL_ACC_BASE+7], list[i].cmpl[CMPL_ACC_BASE+8],
               list[i].cmpl[CMPL_ACC_BASE+9], list[i].cmpl[CMPL_ACC_BASE+10]);
    end
    env.final_checks();
  endtask

  // HARQ CHAINS
  // Transmissions of one block into one soft buffer (shared) or alternating between two
  // (separate). Each job's old soft buffer is the previous job's expected output.
  function void harq_chain(ref stn_tb_job list[$], input stn_tb_job first, int rvs[$], bit shared,
                           bit clean, int e_factor_pct, int fixed_e = 0);
    bit [31:0] buffers[2];
    byte       inits[2][];
    int        k = int'(first.d.k);
    int        sb_span = (int'(first.d.ncb) + 7) / 8 * 8 + 8;
    int        n = stn_tb_jobgen::non_null(k, int'(first.d.f), int'(first.d.ncb), first.perm);
    stn_tb_job previous;
    for (int b = 0; b < 2; b++) begin
      buffers[b] = env.alloc(sb_span);
      env.random_bytes(inits[b], sb_span);
    end
    env.gen.make_llr(first);
    foreach (rvs[i]) begin
      stn_tb_job j = env.gen.copy(first);
      int        out_buffer = shared ? 0 : i % 2;
      int        e = n * e_factor_pct / 100 + env.range(-n / 8, n / 8);
      if (e_factor_pct <= 100 && e > n) e = n;
      if (fixed_e != 0) e = fixed_e;
      j.d.rv = 2'(rvs[i]);
      j.d.e = CB_W'(e < k / 3 ? k / 3 : e > 32767 ? 32767 : e);
      j.d.harq = i != 0;
      j.d.sb_write = 1'b1;
      j.sb_placed = 1'b1;
      j.sb_shared = shared && i != 0;
      j.d.sb_out_addr = buffers[out_buffer];
      j.d.sb_in_addr = i == 0 ? stn_tb_env::UNMAPPED_BASE : buffers[shared ? 0 : 1 - out_buffer];
      j.sb_init = inits[out_buffer];
      if (i == 0 && j.sb_init.size() != 0) env.mem.write_bytes(j.d.sb_out_addr, j.sb_init);
      if (!shared && i == 1) env.mem.write_bytes(j.d.sb_out_addr, j.sb_init);
      if (i != 0) j.sb_old = previous.exp.sb_out;
      j.noiseless = clean;
      j.es_n0 = env.range(0, 30) / 10.0 + 10.0 * $log10(real'(k - int'(j.d.f)) / real'(j.d.e));
      j.what = $sformatf("HARQ %0d of job %0d, rv %0d, %s", i, first.num, rvs[i],
                         shared ? "one buffer" : "two buffers");
      env.gen.send(j);
      env.prepare_sent(j);
      previous = j;
      list.push_back(j);
    end
    stn_tb_cover::hit(shared ? "harq_chain_shared" : "harq_chain_separate");
  endfunction

  // Soft-buffer values at the 6-bit limit
  function int saturated(stn_tb_job j);
    int count = 0;
    foreach (j.exp.sb_out[i]) if (j.exp.sb_out[i] == CH_MAX || j.exp.sb_out[i] == -CH_MAX) count++;
    return count;
  endfunction

  // Combining that saturates while the walks wrap past Ncb. The last transmission of a
  // chain carries sign errors, so values held at the 6-bit limit take bytes of the other
  // sign, and its soft buffer shows whether the old one was combined and saturated.
  task harq_saturate();
    int        orders[4][4] = '{'{0, 2, 3, 1}, '{3, 1, 0, 2}, '{2, 0, 1, 3}, '{1, 3, 2, 0}};
    stn_tb_job list[$];
    stn_tb_job last;
    int        stream[];
    int        index[];
    int        value[];
    int        start;
    int        taken;
    int        reversed;
    for (int c = 0; c < 2 + jobs; c++) begin
      int        rvs[$];
      stn_tb_job first = env.gen.make(c == 0 ? K_MIN : c == 1 ? K_MAX : env.gen.pick_k(10));
      list.delete();
      for (int i = 0; i < 4; i++) rvs.push_back(orders[c%4][i]);
      if (env.gen.chance(50)) rvs.push_back(env.range(0, 3));
      first.d.sb_write = 1'b1;
      first.d.iter_limit = ITER_W'(env.range(1, 3));
      harq_chain(list, first, rvs, c % 2 == 0, 1'b1, env.range(70, 180));
      last = list[$];
      foreach (last.llr[i]) if (env.gen.chance(12)) last.llr[i] = last.llr[i] == -128 ? 8'sd100 : -last.llr[i];
      last.what = {last.what, ", sign errors"};
      env.expect_result(last);
      env.load(last);
      require(last, saturated(last) > int'(last.d.ncb) / 4, "sums at the 6-bit limit");

      // Bytes of the other sign on values at the limit, in the walk order of the decoder note
      stn_rm_model::cb_map(int'(last.d.k), int'(last.d.f), last.perm, stream, index);
      start = stn_rm_model::k0(int'(last.d.k), int'(last.d.ncb), int'(last.d.rv));
      value = new[int'(last.d.ncb)];
      foreach (value[q]) value[q] = stn_rm_model::sat(int'(last.sb_old[q]), CH_MAX);
      taken = 0;
      reversed = 0;
      for (int walk = 0; walk < last.walks; walk++) begin
        for (int step = 0; step < int'(last.d.ncb) && taken < int'(last.d.e); step++) begin
          int q = (start + step) % int'(last.d.ncb);
          int x;
          if (stream[q] < 0) continue;
          x = stn_rm_model::sat(int'(last.llr[taken]), CH_MAX);
          taken++;
          if ((value[q] == CH_MAX && x < 0) || (value[q] == -CH_MAX && x > 0)) reversed++;
          value[q] = stn_rm_model::sat(value[q] + x, CH_MAX);
        end
      end
      require(last, reversed > 0, "bytes of the other sign on values at the 6-bit limit");
      foreach (list[i]) env.submit(list[i], env.gen.chance(50));
      env.advance_pi();
      stn_tb_cover::hit("harq_saturate");
      if (env.gen.chance(50)) env.submit(valid_job(env.gen.pick_k(5)), 1'b1);
    end
    finish_jobs(4000000);
  endtask

  // E of two to several times the circular buffer, with filler
  task harq_repeat();
    stn_tb_job list[$];
    int        sizes[4] = '{40, 6144, 40, 6144};
    for (int i = 0; i < 4 + jobs; i++) begin
      int        k = i < 4 ? sizes[i] : env.gen.pick_k(10);
      stn_tb_job j = env.gen.make(k);
      int        n;
      int        e;
      j.d.f = K_W'(i < 4 ? (i < 2 ? 16 : 0) : env.range(0, k > 64 ? 40 : k - 25));
      j.d.crc_len = CRC_LEN_W'(j.d.f > K_W'(k - 25) ? 0 : 24);
      j.d.crc_poly = CRC_MAX'(CRC24A);
      j.d.sb_write = 1'b1;
      j.d.harq = i % 2 == 1;
      n = stn_tb_jobgen::non_null(k, int'(j.d.f), int'(j.d.ncb), j.perm);
      e = n * env.range(2, 6) + env.range(0, n - 1);
      j.d.e = CB_W'(e > 32767 ? 32767 : e);
      j.es_n0 = env.range(-20, 20) / 10.0 + 10.0 * $log10(real'(k - int'(j.d.f)) / real'(j.d.e));
      j.what = "repetition";
      env.prepare(j);
      require(j, j.walks >= 2, "two walks or more");
      list.push_back(j);
    end
    submit_all(list);
    finish_jobs(4000000);
  endtask

  // An AXI error in the soft-buffer write-back or read of a combining job, with a
  // dependent job in the same buffer behind it. The dependent job must wait for RESUME,
  // and then combines with whatever the failed job left.
  task harq_error(bit read_error);
    stn_tb_job list[$];
    stn_tb_job halting;
    stn_tb_job dependent;
    stn_tb_job first;
    int        rvs[$] = '{0, 2, 3};
    bit [31:0] fault_addr;
    env.auto_resume = 1'b0;
    for (int round = 0; round < 2; round++) begin
      list.delete();
      first = env.gen.make(round == 0 ? K_MAX : stn_qpp_table::k_at(env.range(100, 186)));
      first.d.iter_limit = ITER_W'(env.range(1, 2));
      harq_chain(list, first, rvs, round == 0, 1'b0, env.range(60, 100));
      halting = list[1];
      dependent = list[2];

      // The first transmission writes the same buffer, so the error is armed after it
      env.submit(list.pop_front(), 1'b1);
      env.drain(2000000);
      fault_addr = (read_error ? halting.d.sb_in_addr : halting.d.sb_out_addr)
                   + 32'((int'(halting.d.ncb) * env.range(30, 70) / 100) / 8 * 8);
      env.inject(halting, read_error ? STREAM_SB_RD : STREAM_SB_WR, fault_addr, round == 1);
      halting.what = {halting.what, read_error ? ", soft-buffer read error" : ", soft-buffer write error"};
      require(halting, halting.exp.halt && halting.exp.sb_invalid, "halt and soft buffer invalid");
      list.push_back(valid_job(env.gen.pick_k(10)));
      foreach (list[i]) env.submit(list[i], 1'b0);
      env.advance_pi();
      wait_halt(halting, 4000);
      refresh_from_memory(dependent);
      env.resume();
      env.drain(3000000);
      check_fault_fired(halting);
    end
    if (read_error) repeat_read_error();
    env.auto_resume = 1'b1;
    finish_jobs(100000);
  endtask

  // A read error while a first transmission reads back its own soft-buffer output for
  // its second walk, with the next transmission queued behind on the same buffer
  task repeat_read_error();
    stn_tb_job list[$];
    stn_tb_job first = env.gen.make(env.gen.pick_k(30));
    int        rvs[$] = '{0, 2};
    bit [31:0] fault_addr;
    first.d.iter_limit = ITER_W'(1);
    harq_chain(list, first, rvs, 1'b1, 1'b0, 250);
    require(list[0], list[0].walks >= 2, "two walks or more");
    fault_addr = list[0].d.sb_out_addr + 32'((int'(list[0].d.ncb) * env.range(30, 70) / 100) / 8 * 8);
    env.inject(list[0], STREAM_SB_RD, fault_addr, 1'b0);
    list[0].what = {list[0].what, ", read error in the second walk"};
    list.push_back(valid_job(env.gen.pick_k(10)));
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    wait_halt(list[0], 3000);
    refresh_from_memory(list[1]);
    env.resume();
    env.drain(3000000);
    check_fault_fired(list[0]);
    stn_tb_cover::hit("repeat_read_error");
  endtask

  task wait_halt(stn_tb_job halting, int hold_cycles);
    wait_halt_noted(3000000, halting.num);
    env.cycles(hold_cycles);
  endtask

  // A held job's old soft buffer is what memory holds when dispatch resumes
  function void refresh_from_memory(stn_tb_job j);
    j.sb_old = new[int'(j.d.ncb)];
    foreach (j.sb_old[i]) j.sb_old[i] = env.mem.read_byte(j.d.sb_in_addr + 32'(i));
    env.expect_result(j);
    j.what = {j.what, ", on the soft buffer a failed job left"};
  endfunction

  // Reset with the ring full while a combining job loads
  task harq_reset();
    stn_tb_job list[$];
    stn_tb_job first = env.gen.make(K_MAX);
    int        rvs[$] = '{0, 2};
    longint    deadline;
    int        bursts;
    harq_chain(list, first, rvs, 1'b1, 1'b0, 60);
    while (list.size() < RING_SLOTS) list.push_back(valid_job(env.gen.pick_k(10)));
    env.consumer_paused = 1'b1;
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    deadline = env.vif.cycle + 2000000;
    while (env.mem.count_bursts(1'b1, STREAM_SB_RD, list[1].d.sb_in_addr,
                                list[1].d.sb_in_addr + 32'(list[1].d.ncb), 0) < 4
           && env.vif.cycle < deadline) begin
      env.cycles(4);
    end
    require(list[1], env.vif.cycle < deadline, "combining job loading");
    env.cycles(env.range(0, 200));

    // Fewer bursts than its soft buffer needs, so the read is still going at the reset
    bursts = env.mem.count_bursts(1'b1, STREAM_SB_RD, list[1].d.sb_in_addr,
                                  list[1].d.sb_in_addr + 32'(list[1].d.ncb), 0);
    require(list[1], bursts > 0 && bursts < (int'(list[1].d.ncb) + 127) / 128,
            "soft-buffer read open at the reset");
    env.reset_dut(env.range(1, 4));
    stn_tb_cover::hit("reset_during_harq_load");
    env.consumer_paused = 1'b0;
    first_cycle_access(REG_IRQ_ENABLE, 32'h0, REG_RING_PI, 32'h0, "reset in a combining load");
    check_reset_state();
    list.delete();
    for (int i = 0; i < jobs; i++) list.push_back(valid_job(env.gen.pick_k(10)));
    submit_all(list);
    finish_jobs(1500000);
  endtask

  // Random jobs with HARQ chains among them, and early state decision at random
  task random_harq();
    env.gen.esd_pct = 30;
    env.gen.random_pair_pct = 20;
    env.gen.repeat_pct = 15;
    env.mem.cfg.aw_ready_pct = env.range(30, 100);
    env.mem.cfg.w_ready_pct = env.range(30, 100);
    env.mem.cfg.ar_ready_pct = env.range(30, 100);
    env.mem.cfg.r_valid_pct = env.range(40, 100);
    env.mem.cfg.b_valid_pct = env.range(40, 100);
    for (int i = 0; i < jobs; i++) begin
      if (env.gen.chance(25)) begin
        stn_tb_job list[$];
        int        rvs[$];
        stn_tb_job first = env.gen.draw(0, 8);
        repeat (env.range(2, 5)) rvs.push_back(env.range(0, 3));
        harq_chain(list, first, rvs, env.gen.chance(50), env.gen.chance(30), env.range(30, 250));
        foreach (list[n]) begin
          env.submit(list[n], env.gen.chance(50));
          if (env.gen.chance(30)) env.submit(valid_job(env.gen.pick_k(5)), 1'b0);
        end
      end else begin
        stn_tb_job j = env.gen.draw(0, 6);
        if (env.gen.chance(j.d.sb_write ? 30 : 15)) j.d.harq = 1'b1;
        env.prepare(j);
        env.submit(j, env.gen.chance(50));
      end
    end
    finish_jobs(4000000);
  endtask

  // Back-to-back retransmissions at K = 6,144, six iterations, no stopping
  task latency_harq();
    stn_tb_job list[$];
    stn_tb_job first = env.gen.make(K_MAX);
    int        rvs[$];
    env.mem.cfg.set_fast();
    env.host.max_delay = 0;
    env.poll_gap = 0;
    first.d.f = '0;
    first.d.ncb = CB_W'(stn_rm_model::kw(K_MAX));
    first.d.iter_limit = ITER_W'(6);
    first.d.crc_stop = 1'b0;
    first.d.sign_count = '0;
    first.d.mode = MODE_LOG_MAP;
    first.d.irq = 1'b0;
    for (int i = 0; i < jobs; i++) rvs.push_back(i % 4 == 0 ? 0 : 2 * (i % 2) + (i / 2) % 2);
    harq_chain(list, first, rvs, 1'b1, 1'b0, 100, 18444);
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    env.drain(400000 * jobs);
    report_latency(list, "K=6144 HARQ retransmissions, six iterations");
    env.final_checks();
  endtask

  function void report_latency(stn_tb_job list[$], string what);
    int fd = latency_file == "" ? 0 : $fopen(latency_file, "a");
    int worst = 0;
    foreach (list[i]) begin
      string line = $sformatf("%s job %0d CYCLES %0d", what, i, list[i].cmpl[CMPL_CYCLES]);
      $display("%s", line);
      if (fd != 0) $fdisplay(fd, "%s", line);
      if (int'(list[i].cmpl[CMPL_CYCLES]) > worst) worst = int'(list[i].cmpl[CMPL_CYCLES]);
    end
    if (fd != 0) $fclose(fd);
    if (worst > 26000) stn_tb_report::fail(-1, {"CYCLES, ", what}, "at most 26000",
                                           $sformatf("%0d", worst));
  endfunction

  // ENCODE JOBS
  // An encode job with every ignored field at random
  function stn_tb_job encode_job(int k, int e_max_factor = 4);
    stn_tb_job j = env.gen.make(k);
    stn_rng    values = new(longint'(j.seed) + 1);
    int        n;
    j.d.job_type = JOB_ENCODE;
    j.d.harq = values.next32() % 2;
    j.d.sb_write = values.next32() % 2;
    j.d.mode = dec_mode_e'(values.next32() % 2);
    j.d.crc_stop = values.next32() % 2;
    j.d.esd_en = values.next32() % 2;
    j.d.iter_limit = ITER_W'(values.next32());
    j.d.sign_count = SIGN_W'(values.next32());
    j.d.ext_scale = SCALE_W'(values.next32());
    j.d.crc_len = CRC_LEN_W'(values.next32());
    j.d.crc_poly = CRC_MAX'(values.next32());
    j.d.esd_threshold = 8'(values.next32());
    j.d.esd_start = ITER_W'(values.next32());
    j.sb_placed = 1'b1;
    j.d.sb_in_addr = values.next32();
    j.d.sb_out_addr = values.next32();
    n = stn_tb_jobgen::non_null(k, int'(j.d.f), int'(j.d.ncb), j.perm);
    case (env.range(0, 3))
      0: j.d.e = CB_W'(env.range(1, 64));
      1: j.d.e = CB_W'(env.range(1, n));
      2: j.d.e = CB_W'(n);
      default: j.d.e = CB_W'(env.range(n, n * e_max_factor > 32767 ? 32767 : n * e_max_factor));
    endcase
    j.what = "encode";
    env.prepare_encode(j);
    return j;
  endfunction

  task enc_random();
    stn_tb_job list[$];
    env.mem.cfg.aw_ready_pct = env.range(30, 100);
    env.mem.cfg.w_ready_pct = env.range(30, 100);
    env.mem.cfg.r_valid_pct = env.range(40, 100);
    for (int i = 0; i < jobs; i++) begin
      if (env.gen.chance(50)) list.push_back(encode_job(env.gen.pick_k(8)));
      else list.push_back(valid_job(env.gen.pick_k(5)));
    end
    submit_all(list);
    finish_jobs(3000000);
  endtask

  task enc_k40();
    stn_tb_job list[$];
    for (int i = 0; i < jobs; i++) begin
      int        f = i % 4 == 0 ? 0 : env.range(1, 39);
      stn_tb_job e;
      e = encode_job(K_MIN, 8);
      e.d.f = K_W'(f);
      e.d.rv = 2'(i % 4);
      e.what = $sformatf("K=40 encode, F=%0d", f);
      env.prepare_encode(e);
      list.push_back(e);
    end
    list.push_back(valid_job(K_MIN));

    // The longest E the field holds
    list.push_back(encode_job(K_MIN));
    list[$].d.e = CB_W'(32767);
    list[$].what = "K=40 encode, E = 32,767";
    env.prepare_encode(list[$]);
    submit_all(list);
    finish_jobs(600000);
  endtask

  // Read and write errors in the middle of an encode job, decode jobs on both sides
  task enc_err();
    stn_tb_job list[$];
    for (int i = 0; i < 4; i++) begin
      stn_tb_job e = encode_job(i < 2 ? K_MAX : env.gen.pick_k(30));
      bit [31:0] fault_addr;
      bit        read_error = i % 2 == 0;
      if (read_error) begin
        fault_addr = e.d.llr_addr + 32'((e.in_bytes() * env.range(30, 70) / 100) / 8 * 8);
      end else begin
        if (e.out_bytes() < 64) e.d.e = CB_W'(env.range(600, 4000));
        env.prepare_encode(e);
        fault_addr = e.d.out_addr + 32'((e.out_bytes() * env.range(30, 70) / 100) / 8 * 8);
      end
      env.inject(e, read_error ? STREAM_ENC_RD : STREAM_ENC_WR, fault_addr, i >= 2);
      e.what = read_error ? "encode, input read error" : "encode, output write error";
      list.push_back(valid_job(env.gen.pick_k(20)));
      list.push_back(e);
      list.push_back(valid_job(env.gen.pick_k(20)));
      submit_all(list);
      env.drain(2000000);
      check_fault_fired(e);
      list.delete();
    end
    finish_jobs(100000);
  endtask

  // Reset during an encode job with the ring full
  task enc_reset();
    stn_tb_job list[$];
    stn_tb_job e = encode_job(K_MAX);
    longint    deadline;
    e.d.e = CB_W'(18444);
    env.prepare_encode(e);
    list.push_back(valid_job(env.gen.pick_k(5)));
    list.push_back(e);
    while (list.size() < RING_SLOTS) list.push_back(env.gen.chance(30) ? encode_job(env.gen.pick_k(5))
                                                    : valid_job(env.gen.pick_k(5)));
    env.consumer_paused = 1'b1;
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    deadline = env.vif.cycle + 1000000;
    while (env.mem.count_bursts(1'b1, STREAM_ENC_RD, e.d.llr_addr, e.d.llr_addr + 32'(e.in_bytes()),
                                0) == 0 && env.vif.cycle < deadline) begin
      env.cycles(4);
    end
    require(e, env.vif.cycle < deadline, "encode job running");
    env.cycles(env.range(50, 3000));

    // Input read and fewer output bursts than its bytes need, so the job is still running
    require(e, env.mem.count_bursts(1'b1, STREAM_ENC_RD, e.d.llr_addr,
                                    e.d.llr_addr + 32'(e.in_bytes()), 0) > 0
               && env.mem.count_bursts(1'b0, STREAM_ENC_WR, e.d.out_addr,
                                       e.d.out_addr + 32'(e.out_bytes()), 0)
               < (e.out_bytes() + 127) / 128, "encode job running at the reset");
    env.reset_dut(env.range(1, 4));
    stn_tb_cover::hit("reset_during_encode");
    env.consumer_paused = 1'b0;
    first_cycle_access(REG_IRQ_ENABLE, 32'h0, REG_CQ_PI, 32'h0, "reset in an encode job");
    check_reset_state();
    list.delete();
    for (int i = 0; i < jobs; i++) begin
      list.push_back(env.gen.chance(40) ? encode_job(env.gen.pick_k(5)) : valid_job(env.gen.pick_k(5)));
    end
    submit_all(list);
    finish_jobs(1500000);
  endtask

  // An encode job, then a decode job of the bits it wrote through a noiseless channel
  task enc_loop();
    for (int i = 0; i < jobs; i++) begin
      int        k = i == 0 ? K_MIN : i == 1 ? K_MAX : env.gen.pick_k(10);
      stn_tb_job e = env.gen.make(k);
      stn_tb_job d;
      e.d.job_type = JOB_ENCODE;
      e.d.f = K_W'(env.range(0, k > 64 ? 40 : 8));
      e.d.ncb = CB_W'(stn_rm_model::kw(k));
      e.d.e = CB_W'(stn_rm_model::max_e(k, int'(e.d.f), int'(e.d.ncb)));
      e.what = "encode for the loop";
      e.keep = 1'b1;
      env.prepare_encode(e);
      env.submit(e, 1'b1);
      env.drain(1000000);

      // Decode what the block wrote, whatever it is
      d = env.gen.copy(e);
      d.d.job_type = JOB_DECODE;
      d.d.harq = 1'b0;
      d.d.sb_write = 1'b0;
      d.d.esd_en = 1'b0;
      d.d.crc_len = CRC_LEN_W'(k - int'(e.d.f) > 24 ? 24 : 0);
      d.d.crc_poly = CRC_MAX'(CRC24A);
      d.d.crc_stop = 1'b1;
      d.d.iter_limit = ITER_W'(ITER_MAX);
      d.d.sign_count = '0;
      d.d.ext_scale = SCALE_W'(16);
      d.d.mode = MODE_LOG_MAP;
      d.sb_placed = 1'b0;
      d.noiseless = 1'b1;
      d.check_info = 1'b1;
      d.llr = new[int'(e.d.e)];
      foreach (d.llr[n]) begin
        bit value = env.mem.read_byte(e.d.out_addr + 32'(n / 8)) >> (n % 8);
        d.llr[n] = byte'(value ? -CH_MAX : CH_MAX);
      end
      d.what = $sformatf("decode of job %0d's output", e.num);
      env.prepare_sent(d);
      env.submit(d, 1'b1);
      env.drain(1000000);
      stn_tb_cover::hit("encode_loop");
    end
    finish_jobs(100000);
  endtask

  task latency_enc();
    stn_tb_job list[$];
    env.mem.cfg.set_fast();
    env.host.max_delay = 0;
    env.poll_gap = 0;
    for (int i = 0; i < jobs; i++) begin
      stn_tb_job e = encode_job(K_MAX);
      e.d.f = '0;
      e.d.e = CB_W'(18444);
      e.d.ncb = CB_W'(stn_rm_model::kw(K_MAX));
      e.d.irq = 1'b0;
      env.prepare_encode(e);
      list.push_back(e);
    end
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    env.drain(200000 * jobs);
    report_latency(list, "K=6144 E=18444 encode");
    env.final_checks();
  endtask
endclass
