// TESTS OF THE ACCESS COUNTERS AT JOB EDGES
class stn_tb_edge_tests extends stn_tb_gls_tests;

  // PORT TIMES OF EACH WATCHED JOB, by job number
  stn_tb_job     watched[$];
  longint        llr_request[int];  // first LLR read address accepted
  longint        load_done[int];  // last LLR beat or soft-buffer write response
  longint        output_start[int];  // first decoded-bit write address accepted
  stn_tb_burst_t llr_reads[$];  // LLR bursts whose data is still due
  stn_tb_burst_t sb_writes[$];  // soft-buffer bursts whose response is still due
  int            llr_beat;

  function new(stn_tb_env env, int jobs, string latency_file);
    super.new(env, jobs, latency_file);
  endfunction

  virtual task run(string name);
    case (name)
      "acc_edges": acc_edges();
      "acc_last_stage": acc_last_stage();
      default: super.run(name);
    endcase
  endtask

  // PORT WATCH
  // The decode of a job is internal. What the ports show is when its load ended (last LLR
  // beat, last soft-buffer write response) and when its output began (first decoded-bit
  // write address), which comes after its decode has ended.
  function stn_tb_job owner(int id, bit [31:0] addr);
    foreach (watched[i]) begin
      stn_tb_job j = watched[i];
      if (id == STREAM_LLR_RD && addr >= j.d.llr_addr
          && addr < j.d.llr_addr + 32'((int'(j.d.e) + 7) / 8 * 8)) begin
        return j;
      end
      if (id == STREAM_SB_WR && j.d.sb_write && addr + 8 > j.d.sb_out_addr
          && addr < j.d.sb_out_addr + 32'(j.d.ncb)) begin
        return j;
      end
      if (id == STREAM_DEC_WR && addr + 8 > j.d.out_addr
          && addr < j.d.out_addr + 32'(j.out_bytes())) begin
        return j;
      end
    end
    return null;
  endfunction

  function void note_done(stn_tb_job j, longint cycle);
    if (j == null) return;
    if (!load_done.exists(j.num) || load_done[j.num] < cycle) load_done[j.num] = cycle;
  endfunction

  task watch_ports();
    virtual stn_tb_axi_if axi = env.mem.vif;
    forever begin
      longint        cycle;
      stn_tb_burst_t b;
      stn_tb_job     j;
      @(posedge axi.i_clk);
      cycle = longint'(env.vif.cycle);
      if (!axi.rst_n) begin
        llr_reads.delete();
        sb_writes.delete();
        llr_beat = 0;
        continue;
      end

      // ADDRESSES
      if (axi.arvalid && axi.arready && int'(axi.arid) == STREAM_LLR_RD) begin
        b.id = STREAM_LLR_RD;
        b.addr = axi.araddr;
        b.beats = int'(axi.arlen) + 1;
        b.cycle = cycle;
        llr_reads.push_back(b);
        j = owner(STREAM_LLR_RD, b.addr);
        if (j != null && !llr_request.exists(j.num)) llr_request[j.num] = cycle;
      end
      if (axi.awvalid && axi.awready && int'(axi.awid) == STREAM_SB_WR) begin
        b.id = STREAM_SB_WR;
        b.addr = axi.awaddr;
        b.beats = int'(axi.awlen) + 1;
        b.cycle = cycle;
        sb_writes.push_back(b);
      end
      if (axi.awvalid && axi.awready && int'(axi.awid) == STREAM_DEC_WR) begin
        j = owner(STREAM_DEC_WR, axi.awaddr);
        if (j != null && !output_start.exists(j.num)) output_start[j.num] = cycle;
      end

      // LLR DATA AND SOFT-BUFFER RESPONSES, in order within their IDs
      if (axi.rvalid && axi.rready && int'(axi.rid) == STREAM_LLR_RD && llr_reads.size() != 0) begin
        note_done(owner(STREAM_LLR_RD, llr_reads[0].addr + 32'(8 * llr_beat)), cycle);
        llr_beat++;
        if (llr_beat == llr_reads[0].beats) begin
          void'(llr_reads.pop_front());
          llr_beat = 0;
        end
      end
      if (axi.bvalid && axi.bready && int'(axi.bid) == STREAM_SB_WR && sb_writes.size() != 0) begin
        b = sb_writes.pop_front();
        note_done(owner(STREAM_SB_WR, b.addr), cycle);
      end
    end
  endtask

  function void watch(stn_tb_job list[$]);
    foreach (list[i]) watched.push_back(list[i]);
  endfunction

  // Cycles from the end of job j's load to the first decoded-bit address of the job before
  // it. Above zero, the load ended before that output began, so the decode of j had no load
  // to wait for when the decode ahead ended.
  function longint load_margin(stn_tb_job previous, stn_tb_job j);
    if (!output_start.exists(previous.num) || !load_done.exists(j.num)) return -(1 << 30);
    return output_start[previous.num] - load_done[j.num];
  endfunction

  function longint posted(stn_tb_job j);
    return llr_request.exists(j.num) ? llr_request[j.num] + longint'(j.cmpl[CMPL_CYCLES]) : -1;
  endfunction

  task submit_queued(stn_tb_job list[$]);
    foreach (list[i]) env.submit(list[i], i >= RING_SLOTS - 1 || i == list.size() - 1);
  endtask

  function void fast_bus();
    env.mem.cfg.set_fast();
    env.host.max_delay = 0;
    env.poll_gap = 0;
  endfunction

  // A drawn job takes channel noise until the model decides some stage or the draws run out.
  // The answer comes before placement, so a redrawn channel leaves nothing in memory.
  function void place_drawn(stn_tb_job j);
    env.place(j);
    env.load(j);
    if (j.exp.status != STATUS_OK) begin
      stn_tb_report::fail(j.num, "generated job", "valid", stn_param_check::violation(j.d));
    end
  endfunction

  // BACK-TO-BACK DECODES WITH EARLY STATE DECISION
  function stn_tb_job edge_job(int i);
    stn_tb_job j;
    int        k;
    int        limit = env.range(1, ITER_MAX);
    string     rule;
    if (i == 2) k = K_MAX;
    else if (i % 5 == 1) k = 136;
    else if (i % 3 == 0) k = K_MIN;
    else k = env.gen.pick_k(3);
    if (k == K_MAX) limit = env.range(1, 2);
    j = env.gen.make(k);
    j.d.harq = 1'b0;
    j.d.iter_limit = ITER_W'(limit);
    case (i % 4)
      0: begin
        j.d.crc_stop = 1'b1;
        j.d.sign_count = '0;
        rule = "CRC stop";
      end
      1: begin
        j.d.crc_stop = 1'b0;
        j.d.sign_count = SIGN_W'(env.range(1, 2));
        rule = "sign stop";
      end
      2: begin
        j.d.crc_stop = 1'b0;
        j.d.sign_count = '0;
        rule = "no stop rule";
      end
      default: begin
        j.d.crc_stop = 1'b1;
        j.d.sign_count = SIGN_W'(1);
        rule = "CRC and sign stop";
      end
    endcase
    set_esd(j, env.range(10, 60), env.range(1, limit < 2 ? limit : 2));
    j.es_n0 = j.es_n0 + env.range(10, 30) / 10.0;
    j.what = $sformatf("back to back, %s", rule);
    for (int t = 0; t < 6; t++) begin
      if (t != 0) begin
        j.seed = j.seed + 1;
        j.es_n0 = j.es_n0 + 0.5;
      end
      env.gen.make_llr(j);
      env.expect_result(j);
      if (stn_tb_expect::decided_stages(j) > 0) break;
    end
    place_drawn(j);
    return j;
  endfunction

  task acc_edges();
    stn_tb_job list[$];
    int        decided_jobs = 0;
    int        ahead = 0;
    longint    margin_min = 1 << 30;
    longint    margin_max = -(1 << 30);
    fast_bus();
    for (int i = 0; i < jobs; i++) list.push_back(edge_job(i));
    watch(list);
    fork
      watch_ports();
    join_none
    submit_queued(list);
    finish_jobs(3000000);

    foreach (list[i]) begin
      stn_tb_job j = list[i];
      int        decided = stn_tb_expect::decided_stages(j);
      longint    margin = i == 0 ? 0 : load_margin(list[i-1], j);
      if (decided > 0) decided_jobs++;
      if (i != 0 && margin > 0) begin
        ahead++;
        stn_tb_cover::hit("load_done_before_previous_output");
      end
      if (i != 0 && margin < margin_min) margin_min = margin;
      if (i != 0 && margin > margin_max) margin_max = margin;
      $display("EDGE job %0d K=%0d H=%0d stop=%s decided=%0d load_done=%0d output=%0d posted=%0d margin=%0d",
               j.num, j.d.k, j.exp.half_iters, j.exp.stop.name(), decided,
               load_done.exists(j.num) ? load_done[j.num] : -1,
               output_start.exists(j.num) ? output_start[j.num] : -1, posted(j),
               i == 0 ? 0 : margin);
    end
    // The decode start is not visible at the ports, so the load margin stands for it
    $display("EDGES %0d jobs, %0d with decided stages, %0d of %0d loaded before the previous output began (margin %0d to %0d cycles)",
             list.size(), decided_jobs, ahead, list.size() - 1, margin_min, margin_max);
    if (decided_jobs == 0) begin
      stn_tb_report::fail(-1, "test precondition: jobs with decided stages", "at least one",
                          "none");
    end
  endtask

  // A JOB THAT ENDS ON A DECIDED STAGE
  // The last stage of a segment is decided in the job's last half-iteration, accepted in it
  // or decided earlier, so the job ends with the decided-state write of its last word or
  // with its last metric accesses skipped. The job runs to its limit, so no half-iteration
  // is dropped after it.

  // The record's flags are held against the decided states the trace ends with, so a flag
  // set on a stage that was never decided fails instead of passing the draw. With S equal to
  // the limit, the last decoder decides nothing before the last half-iteration, so every
  // stage it ends with was accepted in it.
  function bit ends_decided(stn_tb_job j, bit accepted);
    stn_half_record last;
    int             w = int'(j.d.k) / 4;
    bit             found = 1'b0;
    if (j.exp.status != STATUS_OK || j.trace == null || j.exp.half_iters == 0) return 1'b0;
    last = j.trace.half[j.exp.half_iters-1];
    if (j.trace.decided[last.dec].size() != int'(j.d.k)) return 1'b0;
    for (int t = 0; t < LANES; t++) begin
      bit decided = j.trace.decided[last.dec][t*w+w-1] >= 0;
      bit only_last = j.d.esd_start == j.d.iter_limit;
      if (last.last_decided[t] != decided || (last.last_accepted[t] && !decided)
          || (only_last && decided && !last.last_accepted[t])) begin
        stn_tb_report::fail(j.num, $sformatf("model last-stage flags of engine %0d", t),
                            $sformatf("decided %0d", decided), $sformatf("decided %0d accepted %0d",
                            last.last_decided[t], last.last_accepted[t]));
        return 1'b0;
      end
      if (decided && last.last_accepted[t] == accepted) found = 1'b1;
    end
    return found;
  endfunction

  function stn_tb_job ending_job(int k, bit accepted);
    stn_tb_job j;
    for (int t = 0; t < 40; t++) begin
      int limit = accepted ? env.range(1, 3) : env.range(2, 4);
      if (k == K_MAX) limit = accepted ? 1 : 2;
      j = env.gen.make(k);
      j.d.harq = 1'b0;
      j.d.crc_stop = 1'b0;
      j.d.sign_count = '0;
      j.d.iter_limit = ITER_W'(limit);
      // From S = limit, decoder 2 decides for the first time in the last half-iteration
      set_esd(j, env.range(20, 60), accepted ? limit : 1);
      j.es_n0 = j.es_n0 + env.range(10, 40) / 10.0;
      j.what = accepted ? "ends on a stage accepted in its last half-iteration"
                        : "ends on a stage decided earlier";
      env.gen.make_llr(j);
      env.expect_result(j);
      if (ends_decided(j, accepted)) begin
        place_drawn(j);
        return j;
      end
    end
    stn_tb_report::fail(j.num, "test precondition: last stage of a segment decided in the last half-iteration",
                        "in some draw", "none in 40 draws");
    place_drawn(j);
    return j;
  endfunction

  // A short job loaded during the ending job's decode, with decisions from half-iteration 1
  function stn_tb_job follower_job();
    stn_tb_job j = env.gen.make(K_MIN);
    full_rate(j);
    j.d.harq = 1'b0;
    j.d.sb_write = 1'b0;
    j.d.iter_limit = ITER_W'(env.range(1, 3));
    set_esd(j, env.range(20, 60), 1);
    j.noiseless = env.gen.chance(50);
    j.what = "follows a job that ends on a decided stage";
    env.prepare(j);
    return j;
  endfunction

  task acc_last_stage();
    stn_tb_job list[$];
    int        sizes[4] = '{K_MIN, 136, 528, K_MAX};
    int        ahead = 0;
    fast_bus();
    for (int i = 0; i < 2 * ($size(sizes) + jobs); i++) begin
      int k = i < 2 * $size(sizes) ? sizes[i/2] : env.gen.pick_k(5);
      list.push_back(ending_job(k, i % 2 == 0));
      list.push_back(follower_job());
    end
    watch(list);
    fork
      watch_ports();
    join_none
    submit_queued(list);
    finish_jobs(3000000);

    for (int i = 0; i < list.size(); i += 2) begin
      stn_tb_job      j = list[i];
      stn_tb_job      next = list[i+1];
      stn_half_record last = j.trace.half[j.exp.half_iters-1];
      string          engines = "";
      bit             accepted = 1'b0;
      bit             read = 1'b0;
      longint         margin = load_margin(j, next);
      for (int t = 0; t < LANES; t++) begin
        if (last.last_decided[t]) engines = {engines, $sformatf(" %0d%s", t,
                                             last.last_accepted[t] ? "a" : "r")};
        if (last.last_decided[t] && last.last_accepted[t]) accepted = 1'b1;
        if (last.last_decided[t] && !last.last_accepted[t]) read = 1'b1;
      end
      $display("LAST_STAGE job %0d K=%0d H=%0d engines%s load_done=%0d output=%0d, next job %0d load_done=%0d margin=%0d",
               j.num, j.d.k, j.exp.half_iters, engines,
               load_done.exists(j.num) ? load_done[j.num] : -1,
               output_start.exists(j.num) ? output_start[j.num] : -1, next.num,
               load_done.exists(next.num) ? load_done[next.num] : -1, margin);
      if (accepted) stn_tb_cover::hit("esd_ends_on_accepted_stage");
      if (read) stn_tb_cover::hit("esd_ends_on_read_stage");
      if (margin > 0) ahead++;
      else stn_tb_report::fail(next.num, "test precondition: load done before the output of the job ahead",
                               "above 0 cycles", $sformatf("%0d", margin));
    end
    $display("LAST_STAGES %0d jobs ending on a decided stage, %0d followed by a job loaded before their output began",
             list.size() / 2, ahead);
  endtask
endclass
