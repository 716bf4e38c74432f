// DIRECTED TESTS OF THE STOPPING UNIT
class stn_tb_stop_tests;
  stn_tb_env env;
  int        jobs;

  function new(stn_tb_env env, int jobs);
    this.env  = env;
    this.jobs = jobs;
  endfunction

  // CRC checked and stopping on, no sign rule and eight iterations, so every half-iteration
  // up to a CRC pass is swept
  function stn_tb_job sweep_job(int k);
    stn_tb_job j = env.gen.make(k);
    real eb_n0 = env.range(0, 20) / 10.0;
    j.d.f = '0;
    j.d.crc_len = CRC_LEN_W'(24);
    j.d.crc_poly = CRC_MAX'('h864CFB);
    j.d.crc_stop = 1'b1;
    j.d.sign_count = '0;
    j.d.iter_limit = ITER_W'(ITER_MAX);
    j.d.ncb = CB_W'(stn_rm_model::kw(k));
    j.d.e = CB_W'(stn_rm_model::max_e(k, 0, stn_rm_model::kw(k)));
    j.es_n0 = eb_n0 + 10.0 * $log10(real'(k) / real'(j.d.e));
    j.what = $sformatf("K=%0d, every half-iteration swept", k);
    env.prepare(j);
    return j;
  endfunction

  // SWEEP QUEUE FULL
  // Half-iteration h + 1 must finish while the sweep of h still runs. K = 40 has the shortest
  // half-iteration against its sweep, and a K = 6,144 job ahead holds a buffer in its output
  // under write back-pressure, so the K = 40 job behind it starts with one buffer.
  task queue_full();
    stn_tb_job list[$];
    int        full;
    env.mem.cfg.set_write_backpressure();
    for (int i = 0; i < jobs; i++) begin
      list.push_back(sweep_job(i % 4 == 0 ? K_MAX : K_MIN));
    end
    foreach (list[i]) env.submit(list[i], 1'b1);
    env.advance_pi();
    env.drain(3000000);
    env.final_checks();

    // Cycles with a second sweep entry, as counted by the invariant checker
    full = stn_tb_cover::hits.exists("stop_queue_full") ? stn_tb_cover::hits["stop_queue_full"] : 0;
    $display("STOP_QUEUE cycles with a second sweep entry: %0d", full);
    if (full == 0) begin
      stn_tb_report::fail(-1, "precondition: second sweep entry valid", "at least one cycle",
                          "none");
    end
  endtask

  // SIGN STOP WITH A SUCCESSOR QUEUED
  // Sign counts of 1 and 2 at limits 2 to 8, so strong channels end by the sign rule before
  // the limit and moderate ones run to it. With the CRC on, the block carries the CRC of
  // another generator, so it fails at every half-iteration and the sign rule decides.
  function stn_tb_job sign_job(int k, bit high_snr, bit crc_on);
    stn_tb_job j = env.gen.make(k);
    real eb_n0 = high_snr ? env.range(30, 60) / 10.0 : env.range(0, 15) / 10.0;
    int crc_choice = crc_on ? env.range(1, 3) : 0;
    int crc_lens[4] = '{0, 24, 16, 8};
    int crc_sent[4] = '{0, 'h864CFB, 'h1021, 'h9B};
    int crc_checked[4] = '{0, 'h800063, 'h8005, 'h07};

    j.d.iter_limit = ITER_W'(env.range(2, ITER_MAX));
    j.d.sign_count = SIGN_W'(env.range(1, 2));
    j.d.sb_write = 1'b0;
    j.d.crc_len = CRC_LEN_W'(crc_lens[crc_choice]);
    j.d.crc_poly = CRC_MAX'(crc_sent[crc_choice]);
    j.d.crc_stop = crc_on ? 1'b1 : env.gen.chance(50);
    if (int'(j.d.f) > k - crc_lens[crc_choice] - 1) j.d.f = '0;
    j.es_n0 = eb_n0 + 10.0 * $log10(real'(k - int'(j.d.f)) / real'(j.d.e));
    env.gen.make_llr(j);

    j.d.crc_poly = CRC_MAX'(crc_checked[crc_choice]);
    j.what = $sformatf("%s channel, %s", high_snr ? "strong" : "moderate",
                       crc_on ? "CRC of another generator" : "no CRC");
    env.prepare_sent(j);
    return j;
  endfunction

  function bit sign_early(stn_tb_job j, int stop, int half_iters);
    return stop_reason_e'(stop) == STOP_SIGN && half_iters < 2 * int'(j.d.iter_limit);
  endfunction

  // Draws strong K = 40 jobs until the model ends one by the sign rule before its limit
  function stn_tb_job early_sign_job(bit crc_on, int tries);
    for (int t = 0; t < tries; t++) begin
      stn_tb_job j = sign_job(K_MIN, 1'b1, crc_on);
      if (sign_early(j, j.exp.stop, j.exp.half_iters)) return j;
      env.release_job(j);
    end
    stn_tb_report::fail(-1, "job search", "K=40 ending by the sign rule before its limit",
                        $sformatf("none in %0d draws", tries));
    return null;
  endfunction

  // Sign stops before the limit are where a successor half-iteration would be started and
  // dropped. A K = 6,144 output under write back-pressure holds one hard-decision buffer, so
  // the K = 40 job behind it decodes on the other and keeps it once stopped, until the
  // output stage is free, while the next job waits loaded.
  task sign_successor();
    stn_tb_job list[$];
    int        held_phase = jobs / 2;  // jobs completed under back-pressure
    int        early_wanted = jobs / 3;
    int        behind_wanted = (held_phase + 2) / 4;
    int        early = 0;
    int        behind = 0;
    int        at_limit = 0;
    int        predicted = 0;

    // K = 6,144, a sign stop behind it, K = 40, any K
    for (int i = 0; i < jobs; i++) begin
      bit crc_on = i % 3 != 0;
      case (i % 4)
        0: list.push_back(sign_job(K_MAX, env.gen.chance(50), crc_on));
        1: list.push_back(early_sign_job(crc_on, 200));
        2: list.push_back(sign_job(K_MIN, env.gen.chance(65), crc_on));
        default: list.push_back(sign_job(env.gen.pick_k(20), env.gen.chance(65), crc_on));
      endcase
      if (list[i] == null) return;
      if (sign_early(list[i], list[i].exp.stop, list[i].exp.half_iters)) predicted++;
    end
    $display("SIGN_SUCCESSOR model: %0d of %0d jobs end by the sign rule before the limit",
             predicted, jobs);

    // Write back-pressure for the first half of the completions
    env.mem.cfg.set_write_backpressure();
    fork
      begin
        longint deadline = env.vif.cycle + 3000000;
        while (env.consumed < held_phase && env.vif.cycle < deadline) env.cycles(16);
        env.mem.cfg = new();
      end
    join_none

    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    env.drain(3000000);
    env.final_checks();

    // Stop reasons as completed
    foreach (list[i]) begin
      bit [31:0] result = list[i].cmpl[CMPL_RESULT];
      if (!list[i].consumed) continue;
      if (sign_early(list[i], int'(result[9:8]), int'(result[20:16]))) begin
        early++;
        stn_tb_cover::hit("sign_stop_before_limit");
        if (i % 4 == 1 && i < held_phase) begin
          behind++;
          stn_tb_cover::hit("sign_stop_behind_held_output");
        end
      end
      if (stop_reason_e'(result[9:8]) == STOP_LIMIT) at_limit++;
    end
    $display("SIGN_SUCCESSOR completed: %0d sign stops before the limit, %0d of them behind a held output, %0d at the limit",
             early, behind, at_limit);
    if (early < early_wanted) begin
      stn_tb_report::fail(-1, "precondition: sign stops before the limit",
                          $sformatf("at least %0d", early_wanted), $sformatf("%0d", early));
    end
    if (behind < behind_wanted) begin
      stn_tb_report::fail(-1, "precondition: sign stops behind a K=6144 output under back-pressure",
                          $sformatf("at least %0d", behind_wanted), $sformatf("%0d", behind));
    end
    if (at_limit == 0) begin
      stn_tb_report::fail(-1, "precondition: jobs run to the limit", "at least one", "none");
    end
  endtask
endclass
