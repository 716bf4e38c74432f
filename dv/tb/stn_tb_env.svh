// TESTBENCH ENVIRONMENT
class stn_tb_env;
  localparam int OKAY = stn_tb_axil_host::RESP_OKAY;
  localparam int SLVERR = stn_tb_axil_host::RESP_SLVERR;
  localparam bit [31:0] MEM_BASE = 32'h8000_0000;
  localparam bit [31:0] UNMAPPED_BASE = 32'h4000_0000;  // never a buffer

  virtual stn_tb_axil_if vif;
  stn_tb_axil_host       host;
  stn_tb_axi_mem         mem;
  stn_tb_windows         windows;
  stn_tb_jobgen          gen;
  stn_tb_scoreboard      sb;
  stn_rng                rng;

  // HOST VIEW OF THE RING
  stn_tb_job             jobs[$];  // submitted since reset, in ring order
  int                    submitted;  // descriptors written since reset
  int                    advanced;  // of them, behind RING_PI
  int                    consumed;
  int                    released;  // of them, behind CQ_CI
  int                    perm[32];
  int                    halts[$];  // jobs that will halt dispatch, not yet resumed past
  int                    halt_dispatch = -1;  // jobs dispatched when halted, -1 if not halted
  int                    halt_dispatch_idx;  // DISPATCH_IDX read then
  int                    last_resume_halts;  // halting jobs the last RESUME served
  bit                    irq_enabled;
  bit                    auto_resume = 1'b1;
  bit                    consumer_paused;
  bit                    consumer_busy;
  int                    poll_gap = 20;
  int                    irq_wait_max = 200000;
  int                    epoch;
  bit [31:0]             next_addr = MEM_BASE;

  function new(virtual stn_tb_axil_if axil, virtual stn_tb_axi_if axi, int unsigned seed);
    vif = axil;
    rng = new(seed);
    windows = new();
    host = new(axil, rng.next64());
    mem = new(axi, windows, rng.next64());
    gen = new(rng.next64());
    sb = new(mem);
    perm = stn_tb_jobgen::STANDARD_PERM;
  endfunction

  function int range(int lo, int hi);
    return lo + int'(rng.next32() % 32'(hi - lo + 1));
  endfunction

  task start();
    host.drive_idle();
    fork
      mem.run();
      consumer();
    join_none
  endtask

  task cycles(int n);
    repeat (n) @(posedge vif.i_clk);
  endtask

  // MEMORY PLACEMENT
  // Random gaps put buffers at every offset within a 4 KB page
  function bit [31:0] alloc(int bytes);
    bit [31:0] addr = next_addr + 32'(8 * range(0, 520));
    next_addr = addr + 32'((bytes + 71) / 8 * 8);
    return addr;
  endfunction

  function void random_bytes(output byte data[], input int count);
    data = new[count];
    foreach (data[i]) data[i] = byte'(rng.next32());
  endfunction

  function void place(stn_tb_job j);
    int out_span = (j.out_bytes() + 7) / 8 * 8 + 8;
    int sb_span = (int'(j.d.ncb) + 7) / 8 * 8 + 8;
    j.d.llr_addr = alloc(j.in_bytes());
    j.d.out_addr = alloc(out_span);
    random_bytes(j.out_init, out_span);
    j.d.tag = {8'(j.num), 24'(rng.next32())};
    if (j.sb_placed) return;
    j.d.sb_in_addr = UNMAPPED_BASE + 32'(8 * range(0, 1 << 20));
    if (j.d.sb_write && !j.is_encode()) begin
      j.d.sb_out_addr = alloc(sb_span);
      random_bytes(j.sb_init, sb_span);
    end else begin
      j.d.sb_out_addr = UNMAPPED_BASE + 32'(8 * range(0, 1 << 20));
    end
    // A HARQ job of its own combines with random bytes, -128 and values beyond 31 among them
    if (j.d.harq && !j.is_encode()) begin
      j.d.sb_in_addr = alloc(sb_span);
      random_bytes(j.sb_in_init, sb_span);
      j.sb_old = new[int'(j.d.ncb)];
      foreach (j.sb_old[i]) j.sb_old[i] = j.sb_in_init[i];
    end
  endfunction

  // Input bytes into memory, with junk in the rest of the last word
  function void load(stn_tb_job j);
    byte junk[];
    mem.write_bytes(j.d.llr_addr, j.llr);
    random_bytes(junk, 8);
    for (int i = j.llr.size(); i % 8 != 0; i++) mem.write_byte(j.d.llr_addr + 32'(i), junk[i%8]);
    mem.write_bytes(j.d.out_addr, j.out_init);
    if (j.sb_init.size() != 0) mem.write_bytes(j.d.sb_out_addr, j.sb_init);
    if (j.sb_in_init.size() != 0) mem.write_bytes(j.d.sb_in_addr, j.sb_in_init);
  endfunction

  function void expect_result(stn_tb_job j);
    j.perm = perm;
    if (j.is_encode()) stn_tb_expect::encode(j);
    else stn_tb_expect::decode(j);
  endfunction

  // A valid job: channel data, placement and the model's answer
  function void prepare(stn_tb_job j);
    gen.make_llr(j);
    prepare_sent(j);
  endfunction

  // The same for a job whose channel bytes are made. A HARQ job's old soft buffer is
  // known only after placement, so the answer comes last.
  function void prepare_sent(stn_tb_job j);
    place(j);
    expect_result(j);
    load(j);
    if (j.exp.status != STATUS_OK) begin
      stn_tb_report::fail(j.num, "generated job", "valid", j.is_encode() ? "refused"
                          : stn_param_check::violation(j.d));
    end
  endfunction

  // An encode job: information bits with a CRC, packed into the input format with junk in
  // the padding bits of the last byte
  function void prepare_encode(stn_tb_job j);
    process p = process::self();
    int count = int'(j.d.k) - int'(j.d.f);
    p.srandom(j.seed);
    stn_channel::make_block(int'(j.d.k), int'(j.d.f), count > 24 ? 24 : 0, 'h864CFB, j.info);
    j.info_bytes(j.llr);
    for (int n = count; n < 8 * j.llr.size(); n++) begin
      byte value = j.llr[n/8];
      value[n%8] = rng.next32() % 2;
      j.llr[n/8] = value;
    end
    prepare_sent(j);
  endfunction

  // A job that should fail at dispatch, with filler LLRs
  function void prepare_invalid(stn_tb_job j);
    place(j);
    load_invalid(j);
  endfunction

  function void load_invalid(stn_tb_job j);
    random_bytes(j.llr, int'(j.d.e) > 0 ? int'(j.d.e) : 1);
    load(j);
  endfunction

  function void inject(stn_tb_job j, stn_pkg::stream_e stream, bit [31:0] addr, bit decerr);
    status_e status = status_e'(8'h10 + 8'(stream));
    mem.arm(stream inside {STREAM_LLR_RD, STREAM_SB_RD, STREAM_ENC_RD}, int'(stream), addr,
            decerr ? 2'b11 : 2'b10);
    if (j.is_encode()) begin
      if (!(stream inside {STREAM_ENC_RD, STREAM_ENC_WR})) begin
        stn_tb_report::fail(j.num, "fault injection", "encoder stream", stream.name());
      end
      j.exp = stn_tb_expect::encode_error(j, status);
    end else if (stream == STREAM_SB_RD && !j.d.harq && j.walks > 1) begin
      // Repeated walks read the soft-buffer output back
      j.exp = stn_job_model::failed(j.d, status);
    end else begin
      j.exp = stn_job_model::axi_error(j.d, stream);
    end
    if (j.exp == null) stn_tb_report::fail(j.num, "fault injection", "stream in use", "unused");
    foreach (j.acc_exp[m]) j.acc_exp[m] = 0;
    j.dropped_max = 0;
    stn_tb_cover::hit($sformatf("fault_%s%s", stream.name(), decerr ? "_decerr" : "_slverr"));
  endfunction

  // SUBMISSION
  // The first word can go out with no delay, so a job can start in the first cycle out of reset
  task write_descriptor(stn_tb_job j, bit at_once = 1'b0);
    bit [11:0] base = REG_DESC_BASE + 12'(64 * (j.index % RING_SLOTS));
    int        resp;
    for (int w = 0; w < DESC_WORDS; w++) begin
      if (w == 0 && at_once) begin
        host.write(base, j.word(w), resp, 4'hF, 0, 0);
        stn_tb_report::check_int(j.num, "BRESP of descriptor word 0", OKAY, resp);
      end else begin
        host.write_ok(base + 12'(4 * w), j.word(w));
      end
    end
  endtask

  task submit(stn_tb_job j, bit advance = 1'b1, bit at_once = 1'b0);
    stn_tb_window w;
    while (submitted - released >= RING_SLOTS) @(posedge vif.i_clk);
    j.seq = submitted;
    j.index = submitted % 32;
    $display("JOB %0d index %0d %s", j.num, j.index, j.describe());
    write_descriptor(j, at_once);
    j.blocked = halts.size() != 0;
    if (j.exp.halt) halts.push_back(j.seq);
    if (!j.dispatch_error() && j.is_encode()) begin
      void'(windows.add(j.num, STREAM_ENC_RD, j.d.llr_addr,
                        j.d.llr_addr + 32'((j.in_bytes() + 7) / 8 * 8), j.blocked));
      void'(windows.add(j.num, STREAM_ENC_WR, j.d.out_addr, j.d.out_addr + 32'(j.out_bytes()),
                        j.blocked));
    end else if (!j.dispatch_error()) begin
      int sb_words = (int'(j.d.ncb) + 7) / 8 * 8;
      void'(windows.add(j.num, STREAM_LLR_RD, j.d.llr_addr,
                        j.d.llr_addr + 32'((int'(j.d.e) + 7) / 8 * 8), j.blocked));
      void'(windows.add(j.num, STREAM_DEC_WR, j.d.out_addr, j.d.out_addr + 32'(j.out_bytes()),
                        j.blocked));
      if (j.d.sb_write) begin
        w = windows.add(j.num, STREAM_SB_WR, j.d.sb_out_addr, j.d.sb_out_addr + 32'(j.d.ncb),
                        j.blocked);
        w.split = stn_rm_model::k0(int'(j.d.k), int'(j.d.ncb), int'(j.d.rv));
        w.expected_strobes = j.walks * int'(j.d.ncb);
      end
      if (j.d.harq) begin
        void'(windows.add(j.num, STREAM_SB_RD, j.d.sb_in_addr, j.d.sb_in_addr + 32'(sb_words),
                          j.blocked));
      end
      if (j.d.sb_write && j.walks > 1) begin
        void'(windows.add(j.num, STREAM_SB_RD, j.d.sb_out_addr, j.d.sb_out_addr + 32'(sb_words),
                          j.blocked));
      end
    end
    jobs.push_back(j);
    submitted++;
    if (advance) advance_pi();
  endtask

  // RING_PI up to the given job count, every submitted job by default
  task advance_pi(int count = -1);
    if (count < 0) count = submitted;
    if (advanced == count) return;
    for (int i = advanced; i < count; i++) jobs[i].submit_cycle = vif.cycle;
    host.write_ok(REG_RING_PI, 32'(count % 32));
    advanced = count;
  endtask

  task set_irq_enable(bit enable);
    host.write_ok(REG_IRQ_ENABLE, 32'(enable));
    irq_enabled = enable;
  endtask

  // COMPLETIONS
  // After each batch, a pending halt is resumed once every job dispatched before it is in
  task consumer();
    forever begin
      @(posedge vif.i_clk);
      if (consumer_paused || consumed == advanced || !vif.rst_n) continue;
      consumer_busy = 1'b1;
      consume_once();
      if (auto_resume && halt_dispatch >= 0 && consumed == halt_dispatch) resume();
      consumer_busy = 1'b0;
    end
  endtask

  task consume_once();
    int        start_epoch = epoch;
    int        resp;
    int        pi;
    int        fresh;
    bit [31:0] data;
    bit        irq_expected;
    stn_tb_job j = jobs[consumed];

    if (irq_enabled && j.d.irq) begin
      for (int i = 0; i < irq_wait_max && !vif.irq && epoch == start_epoch; i++) begin
        @(posedge vif.i_clk);
      end
    end else begin
      cycles(poll_gap);
    end

    host.read(REG_CQ_PI, data, resp);
    if (resp != OKAY || epoch != start_epoch) return;
    pi = int'(data[4:0]);
    fresh = (pi - consumed % 32 + 32) % 32;
    if (fresh > advanced - consumed) begin
      stn_tb_report::fail(consumed, "CQ_PI", $sformatf("at most %0d new completions",
                          advanced - consumed), $sformatf("%0d", fresh));
      fresh = advanced - consumed;
    end
    if (fresh == 0) return;
    if (fresh == RING_SLOTS) stn_tb_cover::hit("cq_full");

    cycles(2);
    irq_expected = 1'b0;
    for (int i = 0; i < fresh; i++) irq_expected |= jobs[consumed+i].d.irq;
    if (irq_enabled && irq_expected && !vif.irq) begin
      stn_tb_report::fail(j.num, "o_irq", "1 with an interrupting completion pending", "0");
    end
    if (irq_expected && irq_enabled && vif.irq) stn_tb_cover::hit("irq_unmasked");
    if (irq_expected && !irq_enabled && !vif.irq) stn_tb_cover::hit("irq_masked");

    for (int i = 0; i < fresh; i++) begin
      bit [11:0] base;
      j = jobs[consumed];
      base = REG_CMPL_BASE + 12'(64 * (j.index % RING_SLOTS));
      if (halt_dispatch >= 0 && j.seq >= halt_dispatch) begin
        stn_tb_report::fail(j.num, "completion before RESUME", $sformatf(
                            "none at or after DISPATCH_IDX %0d while halted", halt_dispatch_idx),
                            $sformatf("index %0d", j.index));
      end
      for (int w = 0; w < CMPL_WORDS; w++) begin
        host.read(base + 12'(4 * w), j.cmpl[w], resp);
        if (epoch != start_epoch) return;
        if (resp != OKAY) stn_tb_report::fail(j.num, $sformatf("RRESP of CMPL word %0d", w), "0",
                                              $sformatf("%0d", resp));
      end
      j.done_cycle = vif.cycle;
      j.consumed = 1'b1;
      sb.check_completion(j);
      sb.check_memory(j, windows);
      release_job(j);
      consumed++;
      if (j.exp.halt && halt_dispatch < 0) begin
        note_halt(j);
        if (epoch != start_epoch) return;
      end
    end
    host.write_ok(REG_CQ_CI, 32'(consumed % 32));
    released = consumed;
  endtask

  // The first halting job is in, so dispatch has stopped. Jobs dispatched before the halt
  // still run, and DISPATCH_IDX says how many they are.
  task note_halt(stn_tb_job h);
    bit [31:0] data;
    int        offset;
    host.read_expect(REG_STATUS, 32'h2, 32'h2, "STATUS halted bit after a halting completion");
    host.read_ok(REG_DISPATCH_IDX, data);
    offset = (int'(data[4:0]) - h.seq % 32 + 32) % 32;
    if (offset < 1 || h.seq + offset > advanced) begin
      stn_tb_report::fail(h.num, "DISPATCH_IDX after a halting completion", $sformatf(
                          "%0d to %0d", (h.seq + 1) % 32, advanced % 32),
                          $sformatf("%0d", data[4:0]));
      offset = 1;
    end
    halt_dispatch = h.seq + offset;
    halt_dispatch_idx = halt_dispatch % 32;
    $display("HALT after job %0d index %0d, DISPATCH_IDX %0d", h.num, h.index, halt_dispatch_idx);
  endtask

  // Soft buffers that a test placed belong to a HARQ chain and stay
  function void release_job(stn_tb_job j);
    windows.remove_job(j.num);
    if (j.keep) return;
    mem.free(j.d.llr_addr, j.in_bytes());
    mem.free(j.d.out_addr, j.out_init.size());
    if (j.sb_placed) return;
    if (j.sb_init.size() != 0) mem.free(j.d.sb_out_addr, j.sb_init.size());
    if (j.sb_in_init.size() != 0) mem.free(j.d.sb_in_addr, j.sb_in_init.size());
  endfunction

  task drain(int max_cycles);
    longint deadline = vif.cycle + longint'(max_cycles);
    while ((consumed != submitted || consumer_busy) && vif.cycle < deadline) @(posedge vif.i_clk);
    if (consumed != submitted) begin
      stn_tb_report::fail(consumed, "drain", $sformatf("%0d completions", submitted),
                          $sformatf("%0d after %0d cycles", consumed, max_cycles));
    end
  endtask

  // Everything posted once, nothing more, and the bus quiet
  task final_checks();
    bit [31:0] data;
    cycles(200);
    host.read_expect(REG_CQ_PI, 32'(advanced % 32), 32'h1F, "CQ_PI at the end");
    host.read_expect(REG_DISPATCH_IDX, 32'(advanced % 32), 32'h1F, "DISPATCH_IDX at the end");
    host.read_expect(REG_STATUS, 0, 32'h3, "STATUS at the end");
    if (!mem.idle()) stn_tb_report::fail(-1, "AXI4 at the end", "idle", "transfers open");
  endtask

  // HALT AND RESUME
  // One RESUME serves the job that halted dispatch, once all jobs dispatched before the halt
  // are in. HALT names that job.
  task resume();
    stn_tb_job h;
    int        halted_jobs = 0;
    bit [31:0] data;
    if (halt_dispatch < 0 || halts.size() == 0) begin
      stn_tb_report::fail(-1, "RESUME", "after a halting completion", "none seen");
      return;
    end
    h = jobs[halts[0]];
    host.read_expect(REG_STATUS, 32'h2, 32'h2, "STATUS halted bit before RESUME");
    host.read_expect(REG_DISPATCH_IDX, 32'(halt_dispatch_idx), 32'h1F,
                     "DISPATCH_IDX unchanged while halted");
    host.read_expect(REG_CQ_PI, 32'(halt_dispatch_idx), 32'h1F, "CQ_PI before RESUME");
    host.read_expect(REG_HALT, {19'b0, 5'(h.index), 7'b0, 1'b1}, 32'h1F01, "HALT before RESUME");

    // Nothing at or after the halt point may have touched memory
    foreach (jobs[i]) begin
      string early;
      if (i < halt_dispatch) continue;
      early = windows.held_access(jobs[i].num);
      if (early != "") begin
        stn_tb_report::fail(jobs[i].num, "access before RESUME", "none while dispatch is halted",
                            early);
      end
    end

    host.write_ok(REG_RESUME, 32'h1);

    while (halts.size() != 0 && halts[0] < halt_dispatch) begin
      void'(halts.pop_front());
      halted_jobs++;
    end
    foreach (jobs[i]) begin
      jobs[i].blocked = halts.size() != 0 && halts[0] < i;
      windows.set_blocked(jobs[i].num, jobs[i].blocked);
    end
    windows.clear_held_access();
    halt_dispatch = -1;
    last_resume_halts = halted_jobs;
    $display("RESUME for %0d halting jobs", halted_jobs);
    stn_tb_cover::hit("resume");
    if (halted_jobs > 1) stn_tb_cover::hit("resume_several_halted");

    // A job behind may have halted dispatch again by now, but only one that should
    host.read_ok(REG_HALT, data);
    if (data[0] && !halting_index(int'(data[12:8]))) begin
      stn_tb_report::fail(h.num, "HALT after RESUME", "0 or a halting job behind",
                          $sformatf("0x%08h", data));
    end
  endtask

  function bit halting_index(int index);
    foreach (halts[i]) if (jobs[halts[i]].index == index) return 1'b1;
    return 1'b0;
  endfunction

  // RESET
  // Drops reset right after a clock edge, so the caller can present an access in the
  // first cycle out of reset.
  task reset_dut(int hold_cycles);
    @(posedge vif.i_clk);
    if (advanced - released == RING_SLOTS) stn_tb_cover::hit("reset_ring_full");
    if (!mem.idle()) stn_tb_cover::hit("reset_axi_open");
    vif.rst_n <= 1'b0;
    repeat (hold_cycles) @(posedge vif.i_clk);
    vif.rst_n <= 1'b1;
    epoch++;
    jobs.delete();
    halts.delete();
    halt_dispatch = -1;
    windows.clear();
    submitted = 0;
    advanced = 0;
    consumed = 0;
    released = 0;
    irq_enabled = 1'b0;
    perm = stn_tb_jobgen::STANDARD_PERM;
  endtask
endclass
