// DIRECTED TESTS OF THE BUS, QUEUE AND RESET COVER POINTS
class stn_tb_cover_tests extends stn_tb_feature_tests;

  function new(stn_tb_env env, int jobs, string latency_file);
    super.new(env, jobs, latency_file);
  endfunction

  virtual task run(string name);
    case (name)
      "reads_open8": reads_open8();
      "reset_sb_write": reset_sb_write();
      "queue_full": queue_full();
      default: super.run(name);
    endcase
  endtask

  // EIGHT READ BURSTS OUTSTANDING
  // An encode job reads its information bits while a combining decode job reads its LLRs
  // and soft buffer, against a slow R channel, so three read streams fill their buffers
  function stn_tb_job long_encode();
    stn_tb_job e = encode_job(K_MAX);
    e.d.f = '0;
    e.d.e = CB_W'(env.range(600, 2000));
    e.what = "encode beside a combining load";
    env.prepare_encode(e);
    return e;
  endfunction

  function stn_tb_job combining_job(int k);
    stn_tb_job j = env.gen.make(k);
    j.d.harq = 1'b1;
    j.d.sb_write = 1'b1;
    j.d.iter_limit = ITER_W'(1);
    j.d.esd_en = 1'b0;
    j.what = "combining load beside an encode job";
    env.prepare(j);
    return j;
  endfunction

  // READ BURSTS OPEN AT THE PORT
  // Counted from the AR handshake to the RLAST handshake. A quiet stretch is a run of edges
  // with eight bursts open, ARREADY high and no R beat, so the block itself holds back
  // the next read while the data of all eight is still on its way.
  localparam int READS_ALLOWED = 8;  // interface note, section "Ports"
  localparam int QUIET_WANTED = 32;

  int  port_open;
  int  port_open_max;
  int  port_open_id[16];
  int  over_limit;
  int  quiet_run;
  int  quiet_longest;
  int  three_streams;  // edges with bursts of IDs 0, 1 and 4 open at once

  task watch_reads_open();
    virtual stn_tb_axi_if axi = env.mem.vif;
    forever begin
      bit ar_taken;
      bit last_taken;
      @(posedge axi.i_clk);
      if (!axi.rst_n) begin
        port_open = 0;
        foreach (port_open_id[i]) port_open_id[i] = 0;
        quiet_run = 0;
        continue;
      end
      ar_taken = axi.arvalid && axi.arready;
      last_taken = axi.rvalid && axi.rready && axi.rlast;
      if (port_open == READS_ALLOWED && axi.arready && !axi.rvalid) begin
        quiet_run++;
        if (quiet_run > quiet_longest) quiet_longest = quiet_run;
      end else begin
        quiet_run = 0;
      end
      if (port_open_id[0] > 0 && port_open_id[1] > 0 && port_open_id[4] > 0) three_streams++;
      if (ar_taken) begin
        port_open++;
        port_open_id[int'(axi.arid)]++;
      end
      if (last_taken) begin
        port_open--;
        port_open_id[int'(axi.rid)]--;
      end
      if (port_open > port_open_max) port_open_max = port_open;
      if (port_open > READS_ALLOWED) begin
        over_limit++;
        if (over_limit == 1) begin
          stn_tb_report::fail(-1, $sformatf("read bursts open after cycle %0d", env.vif.cycle),
                              $sformatf("at most %0d", READS_ALLOWED), $sformatf("%0d",
                              port_open));
        end
      end
    end
  endtask

  task reads_open8();
    stn_tb_job list[$];
    fork
      watch_reads_open();
    join_none
    env.mem.cfg.ar_ready_pct = 100;
    env.mem.cfg.r_valid_pct = 100;
    for (int round = 0; round < 2 + jobs; round++) begin
      env.mem.cfg.rd_lat_min = 150 + 100 * (round % 3);
      env.mem.cfg.rd_lat_max = env.mem.cfg.rd_lat_min + 100;
      list.delete();
      if (round % 2 == 0) begin
        list.push_back(long_encode());
        list.push_back(combining_job(round == 0 ? K_MAX : env.gen.pick_k(40)));
      end else begin
        list.push_back(combining_job(K_MAX));
        list.push_back(long_encode());
      end
      foreach (list[i]) env.submit(list[i], 1'b0);
      env.advance_pi();
      env.drain(1500000);
      $display("READS_OPEN round %0d: at most %0d open, longest quiet stretch %0d edges, %0d %s",
               round, port_open_max, quiet_longest, three_streams,
               "edges with IDs 0, 1 and 4 open");
    end
    if (port_open_max != READS_ALLOWED) begin
      stn_tb_report::fail(-1, "read bursts open at once at the port",
                          $sformatf("%0d", READS_ALLOWED), $sformatf("at most %0d", port_open_max));
    end
    if (quiet_longest < QUIET_WANTED) begin
      stn_tb_report::fail(-1, "test precondition: edges in a row with eight open, ARREADY high, no R beat",
                          $sformatf("at least %0d", QUIET_WANTED), $sformatf("%0d", quiet_longest));
    end
    if (three_streams == 0) begin
      stn_tb_report::fail(-1, "test precondition: LLR, soft-buffer and encoder reads open at once",
                          "some edge", "none");
    end
    env.mem.cfg = new();
    finish_jobs(100000);
  endtask

  // RESET DURING A SOFT-BUFFER WRITE-BACK
  // A slow B channel keeps soft-buffer write bursts open. Each round resets once some of
  // them are open, then a job goes in with its first descriptor word in the first cycle.
  function stn_tb_job write_back_job(int round);
    stn_tb_job j = env.gen.make(round == 0 ? K_MAX : env.gen.pick_k(30));
    int        n;
    int        e;
    j.d.sb_write = 1'b1;
    j.d.harq = round % 3 == 1;
    if (round % 3 == 2) begin
      n = stn_tb_jobgen::non_null(int'(j.d.k), int'(j.d.f), int'(j.d.ncb), j.perm);
      e = 2 * n + env.range(0, n - 1);
      j.d.e = CB_W'(e > 32767 ? 32767 : e);
    end
    case (round % 3)
      0: j.what = "first transmission, reset in its write-back";
      1: j.what = "combining job, reset in its write-back";
      default: j.what = "repeated walks, reset in a write-back";
    endcase
    env.prepare(j);
    return j;
  endfunction

  task reset_sb_write();
    stn_tb_job list[$];
    stn_tb_job j;
    longint    deadline;
    longint    reset_cycle;
    int        bursts;
    for (int round = 0; round < 3; round++) begin
      env.mem.cfg = new();
      env.mem.cfg.b_valid_pct = 20;
      env.mem.cfg.wr_lat_min = 20;
      env.mem.cfg.wr_lat_max = 120;
      list.delete();
      j = write_back_job(round);
      if (round % 3 == 2) require(j, j.walks >= 2, "a load of two walks or more");
      list.push_back(j);
      for (int i = 0; i < 3; i++) list.push_back(valid_job(env.gen.pick_k(10)));
      env.consumer_paused = 1'b1;
      foreach (list[i]) env.submit(list[i], 1'b0);
      env.advance_pi();

      // Some bursts in, so the reset falls inside the walk, with bursts of ID 2 open
      bursts = env.range(1, int'(j.d.ncb) / 128 + 1);
      deadline = env.vif.cycle + 1000000;
      while ((env.mem.count_bursts(1'b0, STREAM_SB_WR, j.d.sb_out_addr,
                                   j.d.sb_out_addr + 32'(j.d.ncb), 0) < bursts
              || env.mem.sb_writes_open() == 0) && env.vif.cycle < deadline) begin
        @(posedge env.vif.i_clk);
      end
      require(j, env.vif.cycle < deadline, "soft-buffer write bursts open");
      env.mem.reset_sb_writes_open = 0;
      env.reset_dut(env.range(1, 4));
      reset_cycle = env.vif.cycle;
      stn_tb_report::check_int(j.num, "soft-buffer write bursts open at the reset", 1,
                               env.mem.reset_sb_writes_open > 0);
      stn_tb_cover::hit("reset_during_sb_writeback");
      first_cycle_access(REG_IRQ_ENABLE, 32'h0, REG_CQ_PI, 32'h0, "reset in a soft-buffer write-back");
      check_reset_state();

      // Nothing moves on the bus until new jobs arrive
      env.cycles(300);
      stn_tb_report::check_int(-1, "AXI4 bursts after reset", 0,
                               env.mem.count_bursts(1'b1, STREAM_LLR_RD, 0, '1, reset_cycle)
                               + env.mem.count_bursts(1'b1, STREAM_SB_RD, 0, '1, reset_cycle)
                               + env.mem.count_bursts(1'b0, STREAM_SB_WR, 0, '1, reset_cycle)
                               + env.mem.count_bursts(1'b0, STREAM_DEC_WR, 0, '1, reset_cycle));
      env.mem.cfg = new();
      submit_after_reset("a reset in a soft-buffer write-back");
    end
    finish_jobs(100000);
  endtask

  // FULL COMPLETION QUEUE
  // Sixteen jobs complete while the host reads nothing, with the interrupt masked, then
  // unmasked. The ring stays full until the host consumes. A second full queue ends in a
  // reset.
  task queue_full();
    stn_tb_job list[$];
    stn_tb_job j;
    bit [31:0] data;
    env.consumer_paused = 1'b1;
    for (int i = 0; i < RING_SLOTS; i++) begin
      j = env.gen.make(env.gen.chance(80) ? K_MIN : env.gen.pick_k(0));
      j.d.irq = i == RING_SLOTS - 1;
      env.prepare(j);
      list.push_back(j);
      env.submit(j, 1'b0);
    end
    env.advance_pi();
    wait_cq_pi(RING_SLOTS, 1000000);
    env.cycles(4);

    // Full queue, masked interrupt
    env.host.read_expect(REG_STATUS, 0, 32'h3, "STATUS with a full completion queue");
    env.host.read_expect(REG_IRQ_STATUS, 1, 32'h1, "IRQ_STATUS with a full completion queue");
    if (env.vif.irq) stn_tb_report::fail(j.num, "o_irq with IRQ_ENABLE clear", "0", "1");
    else stn_tb_cover::hit("irq_masked");
    env.host.write_expect(REG_RING_PI, 32'(RING_SLOTS + 1), SLVERR, "RING_PI past a full queue");
    stn_tb_cover::hit("ring_full");
    env.host.write_expect(REG_DESC_BASE + 12'(4 * DESC_TAG), 32'h1234_5678, SLVERR,
                          "slot of a posted, unconsumed job");
    env.host.write_expect(REG_CQ_CI, 32'(RING_SLOTS + 1), SLVERR, "CQ_CI past CQ_PI");

    // Unmasked
    env.set_irq_enable(1'b1);
    env.cycles(4);
    if (!env.vif.irq) stn_tb_report::fail(j.num, "o_irq once enabled", "1", "0");
    else stn_tb_cover::hit("irq_unmasked");
    env.consumer_paused = 1'b0;
    env.drain(200000);
    env.cycles(4);
    if (env.vif.irq) stn_tb_report::fail(j.num, "o_irq after consuming", "0", "1");
    env.host.read_expect(REG_IRQ_STATUS, 0, 32'h1, "IRQ_STATUS after consuming");

    // Full again, from index 16 on, then a reset with the queue full
    env.consumer_paused = 1'b1;
    env.set_irq_enable(1'b1);
    for (int i = 0; i < RING_SLOTS; i++) begin
      j = env.gen.make(env.gen.chance(80) ? K_MIN : env.gen.pick_k(0));
      j.d.irq = env.gen.chance(50);
      env.prepare(j);
      env.submit(j, 1'b0);
    end
    env.advance_pi();
    wait_cq_pi(2 * RING_SLOTS, 1000000);
    env.cycles(env.range(1, 50));
    env.reset_dut(env.range(1, 4));
    stn_tb_cover::hit("reset_cq_full");
    first_cycle_access(REG_IRQ_ENABLE, 32'h0, REG_CQ_PI, 32'h0, "a reset with the queue full");
    check_reset_state();
    env.consumer_paused = 1'b0;

    // Fresh jobs, some with their interrupt bit
    list.delete();
    for (int i = 0; i < jobs; i++) begin
      j = valid_job(env.gen.chance(70) ? K_MIN : env.gen.pick_k(5));
      list.push_back(j);
    end
    submit_all(list);
    finish_jobs(1000000);
  endtask
endclass
