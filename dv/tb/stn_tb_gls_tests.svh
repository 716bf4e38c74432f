// NETLIST TEST
class stn_tb_gls_tests extends stn_tb_cover_tests;

  function new(stn_tb_env env, int jobs, string latency_file);
    super.new(env, jobs, latency_file);
  endfunction

  virtual task run(string name);
    if (name == "gls") gls();
    else super.run(name);
  endtask

  // REPLAY NOTES
  // Jobs whose outputs the replay compares, with the reset epoch they ran in, and the other
  // lines of the model file: register reads of directed checks, bytes a failed job may have
  // written, and address windows nothing may touch for a while
  localparam longint RUN_END = 64'h7FFF_FFFF_FFFF_FFFF;

  stn_tb_job checked[$];
  int        checked_epoch[$];
  string     notes[$];
  int        epoch;

  function void check_outputs(stn_tb_job list[$]);
    foreach (list[i]) begin
      checked.push_back(list[i]);
      checked_epoch.push_back(epoch);
    end
  endfunction

  // The replay matches the first read of addr that returns at or after this cycle
  task expect_read(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    notes.push_back($sformatf("2 %0d %h %h %h", env.vif.cycle, addr, expected & mask, mask));
    env.host.read_expect(addr, expected, mask, what);
  endtask

  function void untouched(bit [31:0] lo, bit [31:0] hi, longint from, longint until_cycle);
    notes.push_back($sformatf("4 %h %h %0d %0d", lo, hi, from, until_cycle));
  endfunction

  // K = 40, a HARQ pair at K = 512 on two soft buffers, an encode job and a K = 512 job with a
  // 24-bit CRC and early state decision, then a soft-buffer write error, a reset in a decode,
  // a soft-buffer read error and a reset with AXI4 bursts open, kept short because the
  // netlist runs slowly. With +GLS_STIMULUS and +GLS_EXPECT it also writes every block input,
  // sampled on the falling edge, and the model's values of every output byte, completion word
  // and checked register read, for the replay of the same run on the netlist.
  task gls();
    stn_tb_job             list[$];
    stn_tb_job             first;
    stn_tb_job             crc_job;
    int                    rvs[$];
    string                 path;
    int                    stimulus;
    bit                    recording = 1'b1;
    virtual stn_tb_axi_if  axi = env.mem.vif;
    virtual stn_tb_axil_if axil = env.vif;

    list.push_back(valid_job(K_MIN));
    first = env.gen.make(512);
    first.d.iter_limit = ITER_W'(3);
    rvs.push_back(0);
    rvs.push_back(2);
    harq_chain(list, first, rvs, 1'b0, 1'b0, 100);
    list.push_back(encode_job(256, 1));

    // CRC stop with early state decision
    // The firmware setting T = 80, S = 4 decided no stage in 50 channels drawn here, because the
    // CRC stop ends nearly all of them before iteration 4, so T = 60 from iteration 1 is used.
    // The channel is drawn again until the model reads a decided state back before the CRC stop.
    for (int t = 0; t < 100; t++) begin
      real eb_n0 = env.range(5, 60) / 10.0;
      crc_job = env.gen.make(512);
      crc_job.d.f = '0;
      crc_job.d.crc_len = CRC_LEN_W'(24);
      crc_job.d.crc_poly = CRC_MAX'('h864CFB);
      crc_job.d.crc_stop = 1'b1;
      crc_job.d.sign_count = '0;
      crc_job.d.iter_limit = ITER_W'(ITER_MAX);
      crc_job.d.sb_write = 1'b0;
      crc_job.d.ncb = CB_W'(stn_rm_model::kw(512));
      crc_job.d.e = CB_W'(stn_rm_model::max_e(512, 0, stn_rm_model::kw(512)));
      set_esd(crc_job, 60, 1);
      crc_job.es_n0 = eb_n0 + 10.0 * $log10(real'(512) / real'(crc_job.d.e));
      env.gen.make_llr(crc_job);
      env.expect_result(crc_job);
      if (crc_job.exp.stop == STOP_CRC && crc_job.exp.half_iters inside {[3 : 6]} &&
          crc_job.acc_exp[ACC_DECIDED_RD] > 0)
        break;
    end
    require(crc_job, crc_job.exp.stop == STOP_CRC && crc_job.acc_exp[ACC_DECIDED_RD] > 0,
            "CRC stop after a decided state was read back");
    env.place(crc_job);
    env.load(crc_job);
    list.push_back(crc_job);

    foreach (list[i]) require(list[i], list[i].exp.status == STATUS_OK, "status OK");
    require(list[2], list[2].d.harq && list[2].d.sb_write, "HARQ with soft-buffer write");

    // Block inputs, one line a cycle, the first line after the cycle it was taken in
    stimulus = $value$plusargs("GLS_STIMULUS=%s", path) ? $fopen(path, "w") : 0;
    if (stimulus != 0) begin
      @(negedge axil.i_clk);
      $fwrite(stimulus, "%0d\n", axil.cycle);
      fork
        while (recording) begin
          $fwrite(stimulus, "%h\n", {axil.rst_n, axil.awvalid, axil.awaddr, axil.awprot,
                                     axil.wvalid, axil.wdata, axil.wstrb, axil.bready,
                                     axil.arvalid, axil.araddr, axil.arprot, axil.rready,
                                     axi.awready, axi.wready, axi.bvalid, axi.bid, axi.bresp,
                                     axi.arready, axi.rvalid, axi.rid, axi.rdata, axi.rresp,
                                     axi.rlast});
          @(negedge axil.i_clk);
        end
      join_none
    end

    foreach (list[i]) env.submit(list[i], 1'b0);
    finish_jobs(1000000);
    check_outputs(list);
    sb_write_error();
    reset_in_decode();
    sb_read_error();
    reset_bursts_open();
    if (stimulus != 0) begin
      recording = 1'b0;
      @(negedge axil.i_clk);
      $fclose(stimulus);
    end
    write_model_values();
  endtask

  // SOFT-BUFFER WRITE ERROR
  // SLVERR in the middle of the soft-buffer write-back of a combining job, with the next
  // transmission of the block queued behind on the buffer that the error damages. The third
  // job writes a buffer of its own, so every soft buffer of the chain stays in memory for the
  // replay.
  task sb_write_error();
    stn_tb_job list[$];
    stn_tb_job first = env.gen.make(256);
    stn_tb_job halting;
    stn_tb_job dependent;
    int        rvs[$] = '{0, 2, 3};
    byte       combined[];
    int        span;
    int        written;
    bit [31:0] fault_addr;

    first.d.iter_limit = ITER_W'(1);
    harq_chain(list, first, rvs, 1'b0, 1'b0, 80);
    halting = list[1];
    dependent = list[2];
    span = (int'(dependent.d.ncb) + 7) / 8 * 8 + 8;
    dependent.d.sb_out_addr = env.alloc(span);
    env.random_bytes(dependent.sb_init, span);
    env.mem.write_bytes(dependent.d.sb_out_addr, dependent.sb_init);

    combined = halting.exp.sb_out;
    fault_addr = halting.d.sb_out_addr
                 + 32'((int'(halting.d.ncb) * env.range(30, 70) / 100) / 8 * 8);
    env.inject(halting, STREAM_SB_WR, fault_addr, 1'b0);
    halting.what = {halting.what, ", soft-buffer write SLVERR"};
    require(halting, halting.exp.halt && halting.exp.sb_invalid, "halt and soft buffer invalid");
    require(halting, combined.size() == int'(halting.d.ncb), "combined soft buffer in the model");

    env.auto_resume = 1'b0;
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    wait_halt(halting, 1000);
    quiet_host();
    check_halted(halting, "the soft-buffer write error");
    written = check_damaged(halting, combined);
    require(halting, written > 0 && written < int'(halting.d.ncb), "soft buffer partly written");
    resume_dependent(halting, dependent);
    check_outputs(list);
  endtask

  // HALT AND RESUME
  task check_halted(stn_tb_job halting, string what);
    expect_read(REG_STATUS, 32'h2, 32'h2, {"STATUS halted bit after ", what});
    expect_read(REG_HALT, {19'b0, 5'(halting.index), 7'b0, 1'b1}, 32'h1F01, {"HALT after ", what});
    expect_read(REG_DISPATCH_IDX, 32'((halting.seq + 1) % 32), 32'h1F,
                "DISPATCH_IDX with the dependent job held");
    expect_read(REG_CQ_PI, 32'((halting.seq + 1) % 32), 32'h1F, {"CQ_PI after ", what});
  endtask

  // Every byte of the damaged buffer holds its old value or the model's combined one
  function int check_damaged(stn_tb_job halting, byte combined[]);
    int written = 0;
    for (int i = 0; i < int'(halting.d.ncb); i++) begin
      byte seen = env.mem.read_byte(halting.d.sb_out_addr + 32'(i));
      if (seen != halting.sb_init[i] && seen != combined[i]) begin
        stn_tb_report::fail(halting.num, $sformatf("soft-buffer byte %0d after the error", i),
                            $sformatf("0x%02h or 0x%02h", halting.sb_init[i], combined[i]),
                            $sformatf("0x%02h", seen));
        break;
      end
      if (seen != halting.sb_init[i]) written++;
      notes.push_back($sformatf("3 %h %h", halting.d.sb_out_addr + 32'(i), combined[i]));
    end
    untouched(halting.d.out_addr, halting.d.out_addr + 32'(halting.out_bytes()), 0, RUN_END);
    return written;
  endfunction

  // The dependent job combines with what the failed job left, and nothing of it moves
  // before RESUME
  task resume_dependent(stn_tb_job halting, stn_tb_job dependent);
    longint resume_cycle;
    refresh_from_memory(dependent);
    require(dependent, dependent.exp.status == STATUS_OK, "status OK");
    resume_cycle = env.vif.cycle;
    untouched(dependent.d.llr_addr, dependent.d.llr_addr + 32'(dependent.in_bytes()), 0,
              resume_cycle);
    untouched(dependent.d.out_addr, dependent.d.out_addr + 32'(dependent.out_bytes()), 0,
              resume_cycle);
    untouched(dependent.d.sb_out_addr, dependent.d.sb_out_addr + 32'(dependent.d.ncb), 0,
              resume_cycle);
    env.resume();
    expect_read(REG_STATUS, 32'h0, 32'h2, "STATUS halted bit after RESUME");
    env.consumer_paused = 1'b0;
    env.drain(1000000);
    check_fault_fired(halting);
    env.auto_resume = 1'b1;
  endtask

  // RESET IN A DECODE
  // A K = 512 decode at eight iterations with fifteen K = 40 jobs queued behind, so the ring is
  // full. The reset falls well after its LLR read and before its decoded-bit write. A write
  // and a read go out in the first cycle after it, then one job runs to its completion.
  task reset_in_decode();
    stn_tb_job list[$];
    stn_tb_job decoding = env.gen.make(512);
    stn_tb_job after;
    int        last_word;
    longint    deadline;
    longint    release_cycle;
    int        bursts = 0;

    full_rate(decoding);
    decoding.d.harq = 1'b0;
    decoding.d.sb_write = 1'b0;
    decoding.d.crc_stop = 1'b0;
    decoding.d.sign_count = '0;
    decoding.d.iter_limit = ITER_W'(ITER_MAX);
    env.prepare(decoding);
    list.push_back(decoding);
    for (int i = 1; i < RING_SLOTS; i++) list.push_back(valid_job(K_MIN));
    quiet_host();
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();

    last_word = (int'(decoding.d.e) - 1) / 8 * 8;
    deadline = env.vif.cycle + 200000;
    while (env.mem.count_bursts(1'b1, STREAM_LLR_RD, decoding.d.llr_addr
                                + 32'(last_word > 120 ? last_word - 120 : 0),
                                decoding.d.llr_addr + 32'(last_word + 1), 0) == 0
           && env.vif.cycle < deadline) begin
      env.cycles(4);
    end
    require(decoding, env.vif.cycle < deadline, "LLR read issued");
    env.cycles(env.range(600, 1500));
    require(decoding, env.mem.count_bursts(1'b0, STREAM_DEC_WR, decoding.d.out_addr,
                                           decoding.d.out_addr + 32'(decoding.out_bytes()), 0)
            == 0, "reset before the decoded-bit write");
    env.reset_dut(env.range(1, 4));
    epoch++;
    release_cycle = env.vif.cycle;

    notes.push_back($sformatf("2 %0d %h %h %h", release_cycle, REG_RING_PI, 32'h0, 32'h1F));
    first_cycle_access(REG_IRQ_ENABLE, 32'h1, REG_RING_PI, 32'h0,
                       "a reset in a decode with the ring full");
    expect_read(REG_IRQ_ENABLE, 32'h1, 32'h1, "IRQ_ENABLE written in the first cycle");
    env.host.write_ok(REG_IRQ_ENABLE, 32'h0);
    expect_read(REG_CQ_PI, 32'h0, 32'h1F, "CQ_PI after reset");
    expect_read(REG_DISPATCH_IDX, 32'h0, 32'h1F, "DISPATCH_IDX after reset");
    expect_read(REG_STATUS, 32'h0, 32'h3, "STATUS after reset");
    expect_read(REG_HALT, 32'h0, 32'h1, "HALT after reset");

    // Nothing moves on the bus until the next job
    env.cycles(200);
    for (int id = 0; id < stn_tb_axi_mem::IDS; id++) begin
      bursts += env.mem.count_bursts(1'b1, id, 0, '1, release_cycle)
                + env.mem.count_bursts(1'b0, id, 0, '1, release_cycle);
    end
    stn_tb_report::check_int(-1, "AXI4 bursts after the reset", 0, bursts);
    untouched(0, '1, release_cycle, env.vif.cycle);

    after = env.gen.make(256);
    after.d.sb_write = 1'b1;
    env.prepare(after);
    after.what = "first job after a reset in a decode";
    env.consumer_paused = 1'b0;
    env.submit(after, 1'b1);
    finish_jobs(1000000);
    list.delete();
    list.push_back(after);
    check_outputs(list);
  endtask

  // SOFT-BUFFER READ ERROR
  // DECERR on a soft-buffer read of a combining job once its write-back has started, with the
  // next transmission of the block queued behind on the buffer that the error damages. The
  // failed job combines with a buffer of random bytes and the next one writes a buffer of
  // its own.
  task sb_read_error();
    stn_tb_job list[$];
    stn_tb_job halting = env.gen.make(512);
    stn_tb_job dependent;
    byte       combined[];
    int        span;
    int        k0;
    int        position;
    int        early_writes = 0;
    int        written;
    bit [31:0] fault_addr;

    halting.d.harq = 1'b1;
    halting.d.sb_write = 1'b1;
    halting.d.iter_limit = ITER_W'(1);
    halting.keep = 1'b1;
    env.prepare(halting);
    combined = halting.exp.sb_out;

    dependent = env.gen.copy(halting);
    dependent.d.rv = halting.d.rv + 2'd2;
    dependent.d.sb_in_addr = halting.d.sb_out_addr;
    span = (int'(dependent.d.ncb) + 7) / 8 * 8 + 8;
    dependent.d.sb_out_addr = env.alloc(span);
    env.random_bytes(dependent.sb_init, span);
    dependent.sb_placed = 1'b1;
    dependent.sb_old = combined;
    dependent.what = $sformatf("next transmission of job %0d, rv %0d", halting.num,
                               dependent.d.rv);
    env.gen.send(dependent);
    env.prepare_sent(dependent);
    list.push_back(halting);
    list.push_back(dependent);

    // The walk starts at k0, so the error falls 60 to 85% of the way through it
    k0 = stn_rm_model::k0(int'(halting.d.k), int'(halting.d.ncb), int'(halting.d.rv));
    position = (k0 + int'(halting.d.ncb) * env.range(60, 85) / 100) % int'(halting.d.ncb);
    fault_addr = halting.d.sb_in_addr + 32'(position / 8 * 8);
    env.inject(halting, STREAM_SB_RD, fault_addr, 1'b1);
    halting.what = "combining job, soft-buffer read DECERR";
    require(halting, halting.exp.status == STATUS_AXI_SB_RD, "soft-buffer read status");
    require(halting, halting.exp.halt && halting.exp.sb_invalid, "halt and soft buffer invalid");
    require(halting, combined.size() == int'(halting.d.ncb), "combined soft buffer in the model");

    env.auto_resume = 1'b0;
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    wait_halt(halting, 300);
    quiet_host();
    check_halted(halting, "the soft-buffer read error");

    // The write-back had begun when the error came back
    foreach (env.mem.aw_log[i]) begin
      stn_tb_burst_t burst = env.mem.aw_log[i];
      if (burst.id == int'(STREAM_SB_WR) && burst.addr >= halting.d.sb_out_addr
          && burst.addr < halting.d.sb_out_addr + 32'(halting.d.ncb) && env.mem.faults.size() != 0
          && burst.cycle < env.mem.faults[0].fire_cycle)
        early_writes++;
    end
    require(halting, early_writes > 0, "soft-buffer write burst before the read error");
    written = check_damaged(halting, combined);
    $display("READ ERROR at walk byte %0d after %0d write bursts, %0d of %0d bytes written",
             (position - k0 + int'(halting.d.ncb)) % int'(halting.d.ncb), early_writes, written,
             halting.d.ncb);
    resume_dependent(halting, dependent);
    check_outputs(list);
  endtask

  // RESET WITH AXI4 BURSTS OPEN
  // A combining job loads against slow reads and a W channel that takes few beats, and the
  // reset falls once two read bursts are outstanding and a write burst has its address and
  // part of its data in. The memory model drops every open burst with the block. A write and
  // a read go out in the first cycle after the reset, and a job whose E repeats the walk
  // runs to its completion.
  task reset_bursts_open();
    stn_tb_job list[$];
    stn_tb_job loading = env.gen.make(512);
    stn_tb_job after;
    longint    deadline;
    longint    release_cycle;
    int        bursts = 0;
    int        reads_at_reset;
    bit        part_written;
    int        n;
    int        e;

    loading.d.harq = 1'b1;
    loading.d.sb_write = 1'b1;
    env.prepare(loading);
    loading.what = "combining load, reset with bursts open";
    quiet_host();
    env.mem.cfg.set_write_backpressure();
    env.mem.cfg.rd_lat_min = 40;
    env.mem.cfg.rd_lat_max = 120;
    env.mem.cfg.r_valid_pct = 30;
    env.submit(loading, 1'b1);

    // Two beats or more still to come, so the burst stays open through the cycle before the
    // reset
    deadline = env.vif.cycle + 200000;
    while (!(env.mem.reads_open >= 2 && env.mem.aw_q.size() != 0 && env.mem.w_q.size() != 0
             && env.mem.aw_q[0].beats - env.mem.w_q.size() >= 2) && env.vif.cycle < deadline) begin
      @(negedge env.vif.i_clk);
    end
    require(loading, env.vif.cycle < deadline, "read bursts and a part-written burst open");
    env.mem.reset_writes_open = 0;

    // The memory model takes no transfer in the cycle that sees the reset, so its state at
    // the fall of the reset is what the reset drops
    fork
      env.reset_dut(env.range(1, 4));
      begin
        @(negedge env.vif.rst_n);
        reads_at_reset = env.mem.reads_open;
        part_written = env.mem.aw_q.size() != 0 && env.mem.w_q.size() != 0;
      end
    join
    epoch++;
    release_cycle = env.vif.cycle;
    $display("RESET at cycle %0d with %0d read bursts and %0d write bursts open", release_cycle,
             reads_at_reset, env.mem.reset_writes_open);
    stn_tb_report::check_int(-1, "read bursts open at the reset", 1, reads_at_reset >= 2);
    stn_tb_report::check_int(-1, "write burst with part of its data at the reset", 1,
                             part_written);
    stn_tb_cover::hit("reset_reads_open");
    stn_tb_cover::hit("reset_writes_open");
    env.mem.cfg = new();

    notes.push_back($sformatf("2 %0d %h %h %h", release_cycle, REG_DISPATCH_IDX, 32'h0, 32'h1F));
    first_cycle_access(REG_IRQ_ENABLE, 32'h1, REG_DISPATCH_IDX, 32'h0,
                       "a reset with AXI4 bursts open");
    expect_read(REG_IRQ_ENABLE, 32'h1, 32'h1, "IRQ_ENABLE written in the first cycle");
    env.host.write_ok(REG_IRQ_ENABLE, 32'h0);
    expect_read(REG_RING_PI, 32'h0, 32'h1F, "RING_PI after reset");
    expect_read(REG_CQ_PI, 32'h0, 32'h1F, "CQ_PI after reset");
    expect_read(REG_STATUS, 32'h0, 32'h3, "STATUS after reset");

    // Nothing moves on the bus until the next job
    env.cycles(200);
    for (int id = 0; id < stn_tb_axi_mem::IDS; id++) begin
      bursts += env.mem.count_bursts(1'b1, id, 0, '1, release_cycle)
                + env.mem.count_bursts(1'b0, id, 0, '1, release_cycle);
    end
    stn_tb_report::check_int(-1, "AXI4 bursts after the reset", 0, bursts);
    untouched(0, '1, release_cycle, env.vif.cycle);

    // Three walks or more, the first reading SB_IN and each later one SB_OUT back
    after = env.gen.make(stn_qpp_table::k_at(env.range(5, 20)));
    after.d.harq = 1'b1;
    after.d.sb_write = 1'b1;
    after.d.iter_limit = ITER_W'(2);
    n = stn_tb_jobgen::non_null(int'(after.d.k), int'(after.d.f), int'(after.d.ncb), after.perm);
    e = 2 * n + env.range(1, n - 1);
    after.d.e = CB_W'(e);
    after.es_n0 = env.range(-10, 20) / 10.0
                  + 10.0 * $log10(real'(int'(after.d.k) - int'(after.d.f)) / real'(e));
    env.prepare(after);
    after.what = "repeated walks after a reset with AXI4 bursts open";
    require(after, after.walks >= 3, "three walks or more");
    $display("WALKS %0d of job %0d", after.walks, after.num);
    env.consumer_paused = 1'b0;
    env.submit(after, 1'b1);
    finish_jobs(1000000);
    list.push_back(after);
    check_outputs(list);
  endtask

  // MODEL VALUES
  // 0 address byte, 1 epoch address low high for a completion word, 2 cycle address value mask
  // for a register read, 3 address byte for a byte left unwritten or holding the byte, 4 low
  // high from until for an address window that no AXI4 burst starts in
  function void write_model_values();
    string path;
    int    file = $value$plusargs("GLS_EXPECT=%s", path) ? $fopen(path, "w") : 0;
    if (file == 0) return;
    foreach (checked[n]) begin
      stn_tb_job j = checked[n];
      bit [AXIL_ADDR_W-1:0] base = REG_CMPL_BASE + AXIL_ADDR_W'(64 * (j.index % RING_SLOTS));
      bit [31:0] result = {11'b0, 5'(j.exp.half_iters), 2'b0, j.exp.halt, j.exp.sb_invalid,
                           2'(j.exp.crc), 2'(j.exp.stop), 8'(j.exp.status)};
      if (j.is_encode()) begin
        foreach (j.enc_bytes[i]) $fwrite(file, "0 %h %h\n", j.d.out_addr + 32'(i), j.enc_bytes[i]);
      end else begin
        foreach (j.exp.decoded[i]) $fwrite(file, "0 %h %h\n", j.d.out_addr + 32'(i),
                                           j.exp.decoded[i]);
        if (j.d.sb_write) begin
          foreach (j.exp.sb_out[i]) $fwrite(file, "0 %h %h\n", j.d.sb_out_addr + 32'(i),
                                            j.exp.sb_out[i]);
        end
      end
      $fwrite(file, "1 %0d %h %h %h\n", checked_epoch[n], base + 4 * CMPL_RESULT, result, result);
      $fwrite(file, "1 %0d %h %h %h\n", checked_epoch[n], base + 4 * CMPL_CYCLES, 32'd1,
              32'hFFFF_FFFF);
      $fwrite(file, "1 %0d %h %h %h\n", checked_epoch[n], base + 4 * CMPL_TAG, j.d.tag, j.d.tag);
      for (int m = 0; m < ACC_COUNTERS; m++) begin
        bit [31:0] low = m == ACC_DROPPED ? 0 : 32'(j.acc_exp[m]);
        bit [31:0] high = m == ACC_DROPPED ? 32'(j.dropped_max) : 32'(j.acc_exp[m]);
        $fwrite(file, "1 %0d %h %h %h\n", checked_epoch[n], base + 4 * (CMPL_ACC_BASE + m), low,
                high);
      end
      for (int w = CMPL_ACC_BASE + ACC_COUNTERS; w < CMPL_WORDS; w++) begin
        $fwrite(file, "1 %0d %h %h %h\n", checked_epoch[n], base + 4 * w, 32'd0, 32'd0);
      end

      // The packed RESULT word must match the fields the scoreboard checked
      stn_tb_report::check_hex(j.num, "RESULT word against the written value", result,
                               j.cmpl[CMPL_RESULT]);
    end
    foreach (notes[i]) $fwrite(file, "%s\n", notes[i]);
    $fclose(file);
  endfunction

endclass
