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
endclass
