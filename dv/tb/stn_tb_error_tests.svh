// TESTS OF AXI4 ERROR RESPONSES ON EVERY STREAM
class stn_tb_error_tests extends stn_tb_host_tests;
  localparam int BUS_IDS = 1 << AXI_ID_W;

  typedef enum int {
    AT_FIRST,
    AT_MIDDLE,
    AT_LAST
  } at_e;

  typedef struct {
    int        id;
    bit [31:0] addr;
    longint    shown;  // first cycle of its VALID
    longint    issued;  // address handshake
    longint    done;  // last beat or response, -1 while open
  } bus_burst_t;

  typedef struct {
    int        id;
    bit [1:0]  resp;
    bit [31:0] addr;  // address of the burst that answered
    longint    cycle;
  } bus_error_t;

  // PORT RECORD
  bus_burst_t    err_reads[$];
  bus_burst_t    err_writes[$];
  int            err_reads_open[BUS_IDS][$];
  int            err_writes_open[BUS_IDS][$];
  bus_error_t    err_events[$];
  longint        err_irq_rises[$];
  bit            err_watching;

  // A failed job's result without its error, and its soft-buffer window kept past release
  stn_job_result err_clean[int];
  stn_tb_window  err_sb_window[int];
  int            err_cases;
  bit            err_irq_alone;  // only the failed job of the round interrupts

  function new(stn_tb_env env, int jobs, string latency_file);
    super.new(env, jobs, latency_file);
  endfunction

  virtual task run(string name);
    case (name)
      "err_llr": err_stream_test(STREAM_LLR_RD);
      "err_sbrd": err_stream_test(STREAM_SB_RD);
      "err_sbwr": err_stream_test(STREAM_SB_WR);
      "err_decwr": err_stream_test(STREAM_DEC_WR);
      "err_encrd": err_stream_test(STREAM_ENC_RD);
      "err_encwr": err_stream_test(STREAM_ENC_WR);
      "err_double": err_double();
      "err_halt_queue": err_halt_queue();
      default: super.run(name);
    endcase
  endtask

  // PORT MONITOR
  // Every burst with its request, handshake and last beat or response, and every error
  // response. Responses of one ID come back in the order of their addresses.
  task err_watch_bus();
    virtual stn_tb_axi_if axi = env.mem.vif;
    longint ar_since = -1;
    longint aw_since = -1;
    bit     irq_before = 1'b0;
    err_watching = 1'b1;
    forever begin
      longint cycle;
      @(posedge axi.i_clk);
      cycle = longint'(env.vif.cycle);
      if (!axi.rst_n) continue;
      if (env.vif.irq && !irq_before) err_irq_rises.push_back(cycle);
      irq_before = env.vif.irq;
      if (axi.arvalid && ar_since < 0) ar_since = cycle;
      if (axi.awvalid && aw_since < 0) aw_since = cycle;
      if (axi.arvalid && axi.arready) begin
        bus_burst_t b;
        b.id = int'(axi.arid);
        b.addr = axi.araddr;
        b.shown = ar_since;
        b.issued = cycle;
        b.done = -1;
        err_reads.push_back(b);
        err_reads_open[b.id].push_back(err_reads.size() - 1);
        ar_since = -1;
      end
      if (axi.awvalid && axi.awready) begin
        bus_burst_t b;
        b.id = int'(axi.awid);
        b.addr = axi.awaddr;
        b.shown = aw_since;
        b.issued = cycle;
        b.done = -1;
        err_writes.push_back(b);
        err_writes_open[b.id].push_back(err_writes.size() - 1);
        aw_since = -1;
      end
      if (axi.rvalid && axi.rready) begin
        int id = int'(axi.rid);
        int open = err_reads_open[id].size() != 0 ? err_reads_open[id][0] : -1;
        if (axi.rresp[1]) begin
          err_note_error(id, axi.rresp, open < 0 ? '0 : err_reads[open].addr, cycle);
        end
        if (axi.rlast && open >= 0) begin
          err_reads[open].done = cycle;
          void'(err_reads_open[id].pop_front());
        end
      end
      if (axi.bvalid && axi.bready) begin
        int id = int'(axi.bid);
        int open = err_writes_open[id].size() != 0 ? err_writes_open[id][0] : -1;
        if (axi.bresp[1]) begin
          err_note_error(id, axi.bresp, open < 0 ? '0 : err_writes[open].addr, cycle);
        end
        if (open >= 0) begin
          err_writes[open].done = cycle;
          void'(err_writes_open[id].pop_front());
        end
      end
    end
  endtask

  function void err_note_error(int id, bit [1:0] resp, bit [31:0] addr, longint cycle);
    bus_error_t e;
    e.id = id;
    e.resp = resp;
    e.addr = addr;
    e.cycle = cycle;
    err_events.push_back(e);
  endfunction

  task err_start();
    if (err_watching) return;
    env.auto_resume = 1'b0;
    env.set_irq_enable(1'b1);
    fork
      err_watch_bus();
    join_none
  endtask

  // BUFFERS OF A JOB ON ONE STREAM
  // Read windows end on a word boundary, so a burst belongs to the job when its first word
  // lies inside one of them
  function bit err_owns(stn_tb_job j, int id, bit [31:0] addr);
    int        sb_words = (int'(j.d.ncb) + 7) / 8 * 8;
    bit [31:0] lo;
    bit [31:0] hi;
    if (j.dispatch_error()) return 1'b0;
    if (j.is_encode()) begin
      if (id == STREAM_ENC_RD) return err_inside(addr, j.d.llr_addr, j.in_bytes());
      if (id == STREAM_ENC_WR) return err_inside(addr, j.d.out_addr, j.out_bytes());
      return 1'b0;
    end
    case (id)
      STREAM_LLR_RD: return err_inside(addr, j.d.llr_addr, int'(j.d.e));
      STREAM_SB_RD: begin
        if (j.d.harq && err_inside(addr, j.d.sb_in_addr, sb_words)) return 1'b1;
        return j.d.sb_write && j.walks > 1 && err_inside(addr, j.d.sb_out_addr, sb_words);
      end
      STREAM_SB_WR: return j.d.sb_write && err_inside(addr, j.d.sb_out_addr, int'(j.d.ncb));
      STREAM_DEC_WR: return err_inside(addr, j.d.out_addr, j.out_bytes());
      default: return 1'b0;
    endcase
  endfunction

  function bit err_listed(int id, int ids[$]);
    foreach (ids[i]) if (ids[i] == id) return 1'b1;
    return 1'b0;
  endfunction

  function bit err_inside(bit [31:0] addr, bit [31:0] base, int bytes);
    bit [31:0] lo = {base[31:3], 3'b000};
    return addr >= lo && addr < base + 32'(bytes);
  endfunction

  // First request, first handshake and last beat or response of the job's bursts on the
  // given streams, -1 when there are none. An open burst extends the span to the end.
  function void err_span(stn_tb_job j, int ids[$], output longint shown, output longint lo,
                         output longint hi, input longint issued_by = -1);
    shown = -1;
    lo = -1;
    hi = -1;
    foreach (err_reads[i]) begin
      if (!err_listed(err_reads[i].id, ids) || !err_owns(j, err_reads[i].id, err_reads[i].addr)
          || (issued_by >= 0 && err_reads[i].issued > issued_by)) begin
        continue;
      end
      err_widen(err_reads[i], shown, lo, hi);
    end
    foreach (err_writes[i]) begin
      if (!err_listed(err_writes[i].id, ids) || !err_owns(j, err_writes[i].id, err_writes[i].addr)
          || (issued_by >= 0 && err_writes[i].issued > issued_by)) begin
        continue;
      end
      err_widen(err_writes[i], shown, lo, hi);
    end
  endfunction

  function void err_widen(bus_burst_t b, inout longint shown, inout longint lo, inout longint hi);
    longint done = b.done < 0 ? 64'h7FFF_FFFF_FFFF_FFFF : b.done;
    if (shown < 0 || b.shown < shown) shown = b.shown;
    if (lo < 0 || b.issued < lo) lo = b.issued;
    if (done > hi) hi = done;
  endfunction

  // Stage of a job at a cycle, judged from its bursts: load from its first input request
  // to its last load beat or response, output likewise on its decoded-bit stream, and
  // decode in between. An encode job is busy from its first read to its last response.
  function string err_stage_at(stn_tb_job j, longint cycle);
    longint shown;
    longint load_lo;
    longint load_hi;
    longint out_lo;
    longint out_hi;
    if (j.dispatch_error()) return "";
    if (j.is_encode()) begin
      err_span(j, '{int'(STREAM_ENC_RD), int'(STREAM_ENC_WR)}, shown, load_lo, load_hi);
      return load_lo >= 0 && cycle >= load_lo && cycle <= load_hi ? "encode" : "";
    end
    err_span(j, '{int'(STREAM_LLR_RD), int'(STREAM_SB_RD), int'(STREAM_SB_WR)}, shown, load_lo,
             load_hi);
    err_span(j, '{int'(STREAM_DEC_WR)}, shown, out_lo, out_hi);
    if (load_lo >= 0 && cycle >= load_lo && cycle <= load_hi) return "load";
    if (out_lo >= 0 && cycle >= out_lo && cycle <= out_hi) return "output";
    if (load_lo >= 0 && out_lo >= 0 && cycle > load_hi && cycle < out_lo) return "decode";
    return "";
  endfunction

  function void err_show_spans(stn_tb_job j);
    longint shown;
    longint load_lo;
    longint load_hi;
    longint out_lo;
    longint out_hi;
    if (j.is_encode()) begin
      err_span(j, '{int'(STREAM_ENC_RD), int'(STREAM_ENC_WR)}, shown, load_lo, load_hi);
      $display("SPAN job %0d encode %0d to %0d", j.num, load_lo, load_hi);
      return;
    end
    err_span(j, '{int'(STREAM_LLR_RD), int'(STREAM_SB_RD), int'(STREAM_SB_WR)}, shown, load_lo,
             load_hi);
    err_span(j, '{int'(STREAM_DEC_WR)}, shown, out_lo, out_hi);
    $display("SPAN job %0d load %0d to %0d, output %0d to %0d", j.num, load_lo, load_hi, out_lo,
             out_hi);
  endfunction

  // JOBS
  // Rate 1/3 style geometry with k0 on a word boundary: rv 1 and Ncb in (48R, 56R] give
  // k0 = 16R, so the first and last soft-buffer words of a walk are different words.
  function void err_shape(stn_tb_job j, int walks);
    int k = int'(j.d.k);
    int r = stn_rm_model::rows(k);
    int ncb = 48 * r + env.range(1, 8 * r);
    int n;
    j.d.rv = 2'd1;
    j.d.ncb = CB_W'(ncb);
    if (stn_rm_model::max_e(k, int'(j.d.f), ncb) < (k + 2) / 3) j.d.f = '0;
    if (walks <= 1) begin
      j.d.e = CB_W'(env.range((k + 2) / 3, stn_rm_model::max_e(k, int'(j.d.f), ncb)));
    end else begin
      n = stn_tb_jobgen::non_null(k, int'(j.d.f), ncb, j.perm);
      n = n * (walks - 1) + env.range(1, n);
      j.d.e = CB_W'(n > 32767 ? 32767 : n);
    end
  endfunction

  function stn_tb_job err_decode_job(int k, bit sb_write, bit harq, int walks, string what);
    stn_tb_job j = env.gen.make(k);
    j.d.sb_write = sb_write || walks > 1;
    j.d.harq = harq;
    err_shape(j, walks);
    j.what = what;
    env.prepare(j);
    j.keep = 1'b1;
    j.sb_placed = 1'b1;
    return j;
  endfunction

  function stn_tb_job err_encode_job(int k, string what, int e = 0);
    stn_tb_job j = encode_job(k);
    j.d.e = CB_W'(e != 0 ? e : env.range(600, 6000));
    j.what = what;
    env.prepare_encode(j);
    j.keep = 1'b1;
    return j;
  endfunction

  // A decode job ahead that runs to its iteration limit, so later jobs load and fail
  // while it decodes
  function stn_tb_job err_long_job(int k);
    stn_tb_job j = env.gen.make(k);
    j.d.iter_limit = ITER_W'(ITER_MAX);
    j.d.crc_stop = 1'b0;
    j.d.sign_count = '0;
    j.what = "ahead, to the iteration limit";
    env.prepare(j);
    return j;
  endfunction

  // The next transmission of a failed job's block, combining with its soft-buffer output
  // into a buffer of its own. Its old soft buffer is read from memory at the halt.
  function stn_tb_job err_dependent(stn_tb_job x);
    stn_tb_job j = env.gen.copy(x);
    int        span = (int'(x.d.ncb) + 7) / 8 * 8 + 8;
    j.d.rv = 2'd3;
    j.d.harq = 1'b1;
    j.d.sb_write = 1'b1;
    j.sb_placed = 1'b1;
    j.keep = 1'b1;
    j.d.sb_in_addr = x.d.sb_out_addr;
    j.d.sb_out_addr = env.alloc(span);
    env.random_bytes(j.sb_init, span);
    j.sb_old = err_clean[x.num].sb_out.size() != 0 ? err_clean[x.num].sb_out : x.sb_init;
    j.what = $sformatf("next transmission on the soft buffer of job %0d", x.num);
    env.gen.send(j);
    env.prepare_sent(j);
    return j;
  endfunction

  // FAULTS
  function bit [31:0] err_word(bit [31:0] base, at_e at, int bytes);
    bit [31:0] addr;
    case (at)
      AT_FIRST: addr = base;
      AT_MIDDLE: addr = base + 32'(bytes / 2);
      default: addr = base + 32'(bytes - 1);
    endcase
    return {addr[31:3], 3'b000};
  endfunction

  function string err_at_name(at_e at);
    case (at)
      AT_FIRST: return "first";
      AT_MIDDLE: return "middle";
      default: return "last";
    endcase
  endfunction

  // Soft-buffer position at the first, middle or last step of a walk from k0
  function int err_walk_position(stn_tb_job j, at_e at);
    int ncb = int'(j.d.ncb);
    int k0 = stn_rm_model::k0(int'(j.d.k), ncb, int'(j.d.rv));
    case (at)
      AT_FIRST: return k0;
      AT_MIDDLE: return (k0 + ncb / 2) % ncb;
      default: return (k0 + ncb - 1) % ncb;
    endcase
  endfunction

  // Arms the error on the stream of job j and makes the failed result the expected one.
  // DECERR reads answer the whole burst, every errored read beat carries inverted data, and
  // a DECERR write burst is not stored.
  function void err_arm(stn_tb_job j, stream_e s, at_e at, bit decerr, int delay = 0,
                        int offset = -1);
    bit [31:0]   addr;
    int          skip = 0;
    int          walk = 1;
    bit          is_read = s inside {STREAM_LLR_RD, STREAM_SB_RD, STREAM_ENC_RD};
    stn_tb_fault fault;
    case (s)
      STREAM_LLR_RD: begin
        addr = err_word(j.d.llr_addr, at, int'(j.d.e));
        if (offset >= 0) addr = err_word(j.d.llr_addr + 32'(offset), AT_FIRST, 1);
      end
      STREAM_ENC_RD: addr = err_word(j.d.llr_addr, at, j.in_bytes());
      STREAM_DEC_WR, STREAM_ENC_WR: addr = err_word(j.d.out_addr, at, j.out_bytes());
      STREAM_SB_RD: begin
        // Walk 1 reads SB_IN and every later walk reads SB_OUT back, so the last read is in
        // the last walk
        bit on_out = !j.d.harq || (at == AT_LAST && j.walks > 1);
        int position = err_walk_position(j, at);
        if (offset >= 0) position = (err_walk_position(j, AT_FIRST) + offset) % int'(j.d.ncb);
        addr = err_word((on_out ? j.d.sb_out_addr : j.d.sb_in_addr) + 32'(position), AT_FIRST, 1);
        if (at == AT_LAST && j.walks > 1) skip = j.walks - 2;
        walk = on_out ? skip + 2 : 1;
      end
      default: begin
        addr = err_word(j.d.sb_out_addr + 32'(err_walk_position(j, at)), AT_FIRST, 1);
        if (at == AT_LAST) skip = j.walks - 1;
        walk = skip + 1;
      end
    endcase
    if (!err_clean.exists(j.num)) err_clean[j.num] = j.exp;
    env.inject(j, s, addr, decerr);
    fault = env.mem.faults[$];
    fault.skip = skip;
    fault.whole_burst = is_read && decerr;
    fault.poison = is_read;
    fault.drop = !is_read && decerr;
    fault.delay = delay;
    j.what = $sformatf("%s %s on the %s %s", s.name(), decerr ? "DECERR" : "SLVERR",
                       err_at_name(at), is_read ? "beat" : "response");
    if (s inside {STREAM_SB_RD, STREAM_SB_WR}) begin
      j.what = {j.what, $sformatf(", walk %0d of %0d", walk, j.walks)};
    end
    stn_tb_cover::hit($sformatf("err_%s_%s", s.name(), err_at_name(at)));
  endfunction

  // HALT
  // Waits until the halting job and every job dispatched before the halt are in, holds,
  // checks that the held jobs are held, reads the old soft buffer of the dependent jobs
  // from memory, then one RESUME
  task err_halt_point(stn_tb_job halting, stn_tb_job dependents[$], int hold_cycles);
    wait_halt_noted(1500000, halting.num);
    if (!halt_reached()) return;
    env.cycles(hold_cycles);
    env.host.read_expect(REG_STATUS, env.advanced > env.consumed ? 32'h3 : 32'h2, 32'h3,
                         "STATUS busy and halted with jobs held");
    foreach (dependents[i]) begin
      refresh_from_memory(dependents[i]);
      dependents[i].sb_in_init = dependents[i].sb_old;
    end
    env.resume();
  endtask

  // CHECKS OF ONE FAILED JOB
  // The error response the job took, the streams it was on, CYCLES against the ports, the
  // stages of the other jobs at that moment, and every byte of its buffers
  function void err_judge(stn_tb_job x, stn_tb_job others[$], status_e allowed[$],
                          bit need_company = 1'b1);
    bus_error_t first;
    bit         found = 1'b0;
    int         count = 0;
    string      company = "";
    status_e    seen = status_e'(x.cmpl[CMPL_RESULT][7:0]);
    longint     shown;
    longint     lo;
    longint     hi;
    longint     cycles = longint'(x.cmpl[CMPL_CYCLES]);
    longint     last_shown;
    longint     last_lo;
    longint     last_hi;
    err_cases++;

    foreach (err_events[i]) begin
      if (!err_owns(x, err_events[i].id, err_events[i].addr)) continue;
      if (!found) first = err_events[i];
      found = 1'b1;
      count++;
    end
    if (!found) begin
      stn_tb_report::fail(x.num, "error response at the ports", "one on the job's streams", "none");
      return;
    end
    if (!err_allowed(seen, allowed)) begin
      string names = "";
      foreach (allowed[i]) names = {names, i == 0 ? "" : " or ", allowed[i].name()};
      stn_tb_report::fail(x.num, "STATUS of the failed job", names, seen.name());
    end

    // CYCLES from the first input request to the completion, which follows every beat and
    // response of the job
    if (x.is_encode()) err_span(x, '{int'(STREAM_ENC_RD)}, shown, lo, hi);
    else err_span(x, '{int'(STREAM_LLR_RD)}, shown, lo, hi);
    err_span(x, '{0, 1, 2, 3, 4, 5}, last_shown, last_lo, last_hi, x.done_cycle);
    err_show_spans(x);
    if (lo < 0) begin
      stn_tb_report::fail(x.num, "first input request", "seen", "none");
    end else if (cycles < last_hi - lo - 1 || cycles > x.done_cycle - shown + 1) begin
      stn_tb_report::fail(x.num, "CYCLES of the failed job", $sformatf("%0d to %0d",
                          last_hi - lo - 1, x.done_cycle - shown + 1), $sformatf("%0d", cycles));
    end else if (err_irq_alone && x.d.irq && env.irq_enabled) begin
      err_check_cycles_by_irq(x, shown, lo, cycles, last_hi);
    end

    // Jobs in the other stages when the first error came back
    foreach (others[i]) begin
      string stage;
      if (others[i] == null || others[i] == x) continue;
      err_show_spans(others[i]);
      stage = err_stage_at(others[i], first.cycle);
      if (stage == "") continue;
      company = {company, $sformatf(" job %0d %s", others[i].num, stage)};
      stn_tb_cover::hit($sformatf("err_beside_%s", stage));
      stn_tb_cover::hit($sformatf("err_%s_beside_%s", stream_e'(first.id), stage));
    end
    if (need_company && company == "") begin
      stn_tb_report::fail(x.num, "test precondition: another job in another stage at the error",
                          "load, decode, output or encode", "none");
    end
    $display("ERROR job %0d %s: %0d error responses, first on ID %0d at cycle %0d,",
             x.num, x.what, count, first.id, first.cycle,
             " status 0x%02h, CYCLES %0d, beside:%s", seen, cycles,
             company == "" ? " none" : company);
    stn_tb_cover::hit($sformatf("err_status_%s", seen.name()));
    if (count > 1) stn_tb_cover::hit("err_several_responses");
    err_check_bytes(x, seen);
  endfunction

  // CYCLES runs from the first ARVALID of the job's first input burst to the cycle its last
  // stage completes it, which for the oldest unposted job is the cycle before the o_irq
  // rise its posting causes (interface note, section "Completion"). When every job ahead
  // was read before the failed job's last beat or response, the failed job was the
  // oldest and CYCLES is exact. Otherwise its completion may have waited for the jobs
  // ahead, which is not counted, and the rise bounds CYCLES only from above.
  function void err_check_cycles_by_irq(stn_tb_job x, longint shown, longint issued,
                                        longint cycles, longint last);
    longint rise = -1;
    bit     oldest = 1'b1;
    longint low;
    longint high;
    for (int i = 0; i < x.seq; i++) begin
      if (!env.jobs[i].consumed || env.jobs[i].done_cycle >= last) oldest = 1'b0;
    end
    foreach (err_irq_rises[i]) begin
      if (err_irq_rises[i] > issued) begin
        rise = err_irq_rises[i];
        break;
      end
    end
    if (rise < 0) begin
      stn_tb_report::fail(x.num, "o_irq rise after the posting of the failed job", "seen", "none");
      return;
    end
    high = rise - 1 - shown;
    low = oldest ? high : 0;
    if (cycles < low || cycles > high) begin
      stn_tb_report::fail(x.num, "CYCLES of the failed job against its o_irq rise", $sformatf(
                          "%0d to %0d", low, high), $sformatf("%0d", cycles));
    end
    $display("ERROR job %0d: CYCLES %0d, o_irq rise %0d cycles after the first request, %s",
             x.num, cycles, rise - shown, oldest ? "oldest job" : "behind unposted jobs");
    stn_tb_cover::hit(oldest ? "err_cycles_by_irq" : "err_cycles_waited");
  endfunction

  function bit err_allowed(status_e seen, status_e allowed[$]);
    foreach (allowed[i]) if (allowed[i] == seen) return 1'b1;
    return 1'b0;
  endfunction

  // Soft-buffer output and decoded bytes of a failed decode job. The encode checks are the
  // scoreboard's.
  function void err_check_bytes(stn_tb_job x, status_e seen);
    stn_job_result clean = err_clean.exists(x.num) ? err_clean[x.num] : null;
    int            ncb = int'(x.d.ncb);
    if (x.is_encode() || clean == null) return;

    // Decoded bytes: old, or the value of the decode, only after a decoded-bit write error
    if (seen == STATUS_AXI_DEC_WR) begin
      int changed = 0;
      for (int i = 0; i < x.out_bytes(); i++) begin
        byte value = env.mem.read_byte(x.d.out_addr + 32'(i));
        if (value != x.out_init[i] && value != clean.decoded[i]) begin
          stn_tb_report::fail(x.num, $sformatf("decoded byte %0d after an output error", i),
                              $sformatf("0x%02h or 0x%02h", x.out_init[i], clean.decoded[i]),
                              $sformatf("0x%02h", value));
          break;
        end
        changed += int'(value != x.out_init[i]);
      end
      if (changed != 0) stn_tb_cover::hit("err_decoded_partly_written");
    end
    if (!x.d.sb_write) return;

    // The load finished before the output, so the soft buffer is whole after an output error
    if (seen == STATUS_AXI_DEC_WR) begin
      stn_tb_window w = err_sb_window.exists(x.num) ? err_sb_window[x.num] : null;
      for (int q = 0; q < ncb; q++) begin
        byte value = env.mem.read_byte(x.d.sb_out_addr + 32'(q));
        if (value != clean.sb_out[q]) begin
          stn_tb_report::fail(x.num, $sformatf("soft-buffer byte %0d after an output error", q),
                              $sformatf("%0d", clean.sb_out[q]), $sformatf("%0d", value));
          break;
        end
      end
      if (w != null && w.strobes != x.walks * ncb) begin
        stn_tb_report::fail(x.num, "soft-buffer bytes written by a job failed in its output",
                            $sformatf("%0d", x.walks * ncb), $sformatf("%0d", w.strobes));
      end
      return;
    end

    // After a load error every byte holds its old value or the value of one of the walks
    if (seen inside {STATUS_AXI_LLR_RD, STATUS_AXI_SB_RD, STATUS_AXI_SB_WR}) begin
      byte walk_values[$][];
      byte none[];
      int  n = stn_tb_jobgen::non_null(int'(x.d.k), int'(x.d.f), ncb, x.perm);
      int  changed = 0;
      stn_tb_window w = err_sb_window.exists(x.num) ? err_sb_window[x.num] : null;
      for (int walk = 1; walk <= x.walks; walk++) begin
        int  d0[];
        int  d1[];
        int  d2[];
        byte values[];
        int  e = walk * n < int'(x.d.e) ? walk * n : int'(x.d.e);
        if (x.d.harq) begin
          stn_rm_model::recover(int'(x.d.k), int'(x.d.f), e, ncb, int'(x.d.rv), x.perm, x.llr,
                                x.sb_old, d0, d1, d2, values);
        end else begin
          stn_rm_model::recover(int'(x.d.k), int'(x.d.f), e, ncb, int'(x.d.rv), x.perm, x.llr,
                                none, d0, d1, d2, values);
        end
        walk_values.push_back(values);
      end
      for (int q = 0; q < ncb; q++) begin
        byte value = env.mem.read_byte(x.d.sb_out_addr + 32'(q));
        bit  known = value == x.sb_init[q];
        foreach (walk_values[v]) known |= value == walk_values[v][q];
        if (!known) begin
          stn_tb_report::fail(x.num, $sformatf("soft-buffer byte %0d after a load error", q),
                              $sformatf("old 0x%02h or the value of a walk", x.sb_init[q]),
                              $sformatf("0x%02h", value));
          break;
        end
        changed += int'(value != x.sb_init[q]);
      end
      if (w != null && w.strobes > x.walks * ncb) begin
        stn_tb_report::fail(x.num, "soft-buffer bytes written by a job failed in its load",
                            $sformatf("at most %0d", x.walks * ncb), $sformatf("%0d", w.strobes));
      end
      if (changed != 0 && changed != ncb) stn_tb_cover::hit("err_soft_buffer_partly_written");
      $display("ERROR job %0d: %0d of %0d soft-buffer bytes changed", x.num, changed, ncb);
    end
  endfunction

  // Soft-buffer window of a failed job, kept past its release for the byte count
  function void err_keep_windows(stn_tb_job x);
    stn_tb_window w = env.windows.find_job(x.num, STREAM_SB_WR);
    if (w != null) err_sb_window[x.num] = w;
  endfunction

  // ONE STREAM, BOTH ERRORS, THREE PLACES
  // Each round has a decode job ahead that runs to its limit, an encode job beside it (or,
  // for an encoder stream, decode jobs on both sides), the failed job, and jobs behind it.
  // A halting job has the next transmission of its block queued behind on its soft buffer.
  // A job that fails in its load or in the encoder is never the oldest behind the job
  // ahead, so every stream but the decoded-bit write adds a round with the failed job first
  // in the ring, to check its CYCLES exactly against the o_irq rise.
  task err_stream_test(stream_e s);
    bit oldest_round = s != STREAM_DEC_WR;
    err_start();
    for (int round = 0; round < 6; round++) begin
      err_round(s, round >= 3, at_e'(round % 3), round);
    end
    if (oldest_round) begin
      err_round(s, env.range(0, 1) == 1, s == STREAM_ENC_RD ? AT_LAST : AT_MIDDLE, 6, 1'b1);
    end
    env.auto_resume = 1'b1;
    finish_jobs(200000);
    stn_tb_report::check_int(-1, "failed jobs judged", oldest_round ? 7 : 6, err_cases);
    if (oldest_round && !stn_tb_cover::hits.exists("err_cycles_by_irq")) begin
      stn_tb_report::fail(-1, "test precondition: CYCLES of a failed job against its o_irq rise",
                          "checked as the oldest job", "never");
    end
  endtask

  task err_round(stream_e s, bit decerr, at_e at, int round, bit first = 1'b0);
    stn_tb_job list[$];
    stn_tb_job others[$];
    stn_tb_job dependents[$];
    stn_tb_job x;
    stn_tb_job ahead;
    stn_tb_job beside;
    bit        encoder = s inside {STREAM_ENC_RD, STREAM_ENC_WR};
    bit        sb_write = round % 2 == 0;
    bit        harq = round % 3 == 2;
    int        walks = 1;
    int        k = stn_qpp_table::k_at(env.range(40, 150));

    // The last beat or response comes at the end of the load, which the scheduler times to
    // meet the end of the decode ahead, so that round runs on a memory without stalls
    env.mem.cfg = new();
    if (at == AT_LAST) env.mem.cfg.set_fast();

    // The load of the failed job is timed to end with the decode ahead, so at its last beat
    // or response a long encode job runs beside a shorter decode
    if (!first) begin
      ahead = err_long_job(stn_qpp_table::k_at(at == AT_LAST ? env.range(85, 95)
                                                             : env.range(100, 140)));
      list.push_back(ahead);
      others.push_back(ahead);
    end
    if (encoder) begin
      x = err_encode_job(first ? K_MAX : k, "");
    end else begin
      if (at == AT_LAST || first) beside = err_encode_job(K_MAX, "beside", 32767);
      else beside = err_encode_job(env.gen.pick_k(30), "beside");
      others.push_back(beside);
      if (!first) list.push_back(beside);

      // Without SB_WRITE the failed job cannot halt dispatch, so the encode job behind it
      // can start beside its load
      if (first) sb_write = 1'b0;
      case (s)
        STREAM_SB_RD: begin
          // A HARQ job, or a first transmission that reads its own output back
          harq = round != 2;
          if (round == 2 || round == 4) walks = 2 + round / 4;
        end
        STREAM_SB_WR: begin
          sb_write = 1'b1;
          if (at == AT_LAST) walks = 2 + round / 3;
        end
        default: ;
      endcase
      x = err_decode_job(k, sb_write, harq, walks, "");
    end
    err_arm(x, s, at, decerr);
    list.push_back(x);

    // With the failed job first in the ring the company comes from behind: the encode job
    // behind a failed load, or the decode job behind a failed encode job. A K = 6,144 encode
    // job writes only after it has read and encoded its block, so for the write a decode job
    // that runs to its limit goes right behind it.
    if (first && !encoder) list.push_back(beside);
    if (first && s == STREAM_ENC_WR) begin
      list.push_back(err_long_job(stn_qpp_table::k_at(env.range(130, 150))));
      list[$].what = "behind, to the iteration limit";
      others.push_back(list[$]);
    end
    if (x.exp.halt) begin
      dependents.push_back(err_dependent(x));
      list.push_back(dependents[0]);
    end
    list.push_back(valid_job(env.gen.pick_k(15)));
    if (!x.exp.halt) others.push_back(list[$]);
    if (encoder) begin
      list.push_back(valid_job(env.gen.pick_k(15)));
      others.push_back(list[$]);
    end

    // Only the failed job interrupts, so the o_irq rise times its posting
    foreach (list[i]) list[i].d.irq = list[i] == x;
    err_irq_alone = 1'b1;
    foreach (list[i]) env.submit(list[i], 1'b0);
    err_keep_windows(x);
    env.advance_pi();
    if (x.exp.halt) err_halt_point(x, dependents, env.range(1000, 3000));
    env.drain(1500000);
    // The block may hold every job behind a decode job with SB_WRITE until its load ends,
    // and the interface note allows it, so a failed soft-buffer write first in the ring
    // runs alone
    err_judge(x, others, '{x.exp.status}, !first || s != STREAM_SB_WR);
    err_irq_alone = 1'b0;
    check_fault_fired(x);
  endtask

  // TWO ERRORS IN ONE JOB
  // The interface note gives the status of a job that takes one error response. It does
  // not say which status a job reports when a second stream answers with an error before
  // the job is retired, so either stream's status is taken here, and the halt and
  // soft-buffer-invalid bits must be set whichever it is.
  task err_double();
    stn_tb_job list[$];
    stn_tb_job x;
    err_start();

    // LLR read error, then the response of a soft-buffer write burst issued before it
    env.mem.cfg.set_fast();
    x = err_decode_job(stn_qpp_table::k_at(env.range(124, 150)), 1'b1, 1'b0, 1, "");
    err_arm(x, STREAM_SB_WR, AT_FIRST, 1'b0, 20000);
    err_arm(x, STREAM_LLR_RD, AT_MIDDLE, 1'b0, 0, 384);
    x.what = "LLR read SLVERR at byte 384, then the held SLVERR of the first soft-buffer write";
    err_double_case(x, '{STATUS_AXI_LLR_RD, STATUS_AXI_SB_WR}, STREAM_LLR_RD);

    // Soft-buffer read error of a combining job, then a delayed soft-buffer write error
    x = err_decode_job(stn_qpp_table::k_at(env.range(124, 150)), 1'b1, 1'b1, 1, "");
    err_arm(x, STREAM_SB_WR, AT_FIRST, 1'b1, 20000);
    err_arm(x, STREAM_SB_RD, AT_MIDDLE, 1'b0, 0, 384);
    x.what = "soft-buffer read SLVERR at k0 + 384, then the held DECERR of the first write";
    err_double_case(x, '{STATUS_AXI_SB_RD, STATUS_AXI_SB_WR}, STREAM_SB_RD);

    // LLR and soft-buffer reads of one combining job both answered with an error. Both are
    // armed on the first beat because a DECERR burst in the middle of either stream ends the
    // load before the other stream reaches its armed word.
    x = err_decode_job(stn_qpp_table::k_at(env.range(60, 150)), 1'b1, 1'b1, 1, "");
    err_arm(x, STREAM_SB_RD, AT_FIRST, 1'b1);
    err_arm(x, STREAM_LLR_RD, AT_FIRST, 1'b1);
    x.what = "LLR read and soft-buffer read DECERR on the first beat";
    err_double_case(x, '{STATUS_AXI_LLR_RD, STATUS_AXI_SB_RD}, -1);

    // A load error ends the job before its output, so an error armed on it never answers
    env.mem.cfg = new();
    x = err_decode_job(stn_qpp_table::k_at(env.range(60, 150)), 1'b0, 1'b0, 1, "");
    err_arm(x, STREAM_DEC_WR, AT_FIRST, 1'b0);
    err_arm(x, STREAM_LLR_RD, AT_LAST, 1'b0);
    x.what = "LLR read SLVERR on the last beat, decoded-bit write error armed";
    err_unreached_case(x, STREAM_DEC_WR, STATUS_AXI_LLR_RD);

    // The encoder reads all its input before it writes, so its write error never answers
    x = err_encode_job(stn_qpp_table::k_at(env.range(60, 187)), "");
    err_arm(x, STREAM_ENC_WR, AT_FIRST, 1'b1);
    err_arm(x, STREAM_ENC_RD, AT_LAST, 1'b0);
    x.what = "encoder read SLVERR on the last beat, write error armed";
    err_unreached_case(x, STREAM_ENC_WR, STATUS_AXI_ENC_RD);

    env.auto_resume = 1'b1;
    finish_jobs(200000);
  endtask

  // The first stream must answer first, and every armed error must answer, so either
  // status is allowed
  task err_double_case(stn_tb_job x, status_e allowed[$], int first_id);
    stn_tb_job list[$];
    stn_tb_job dependents[$];
    int        ids[$];
    int        fired = 0;
    stn_tb_fault faults[$] = env.mem.faults;
    x.exp = stn_job_model::failed(x.d, allowed[0]);
    list.push_back(err_long_job(stn_qpp_table::k_at(env.range(100, 130))));
    list.push_back(x);
    dependents.push_back(err_dependent(x));
    list.push_back(dependents[0]);
    list.push_back(valid_job(env.gen.pick_k(10)));
    foreach (list[i]) env.submit(list[i], 1'b0);
    err_keep_windows(x);
    env.consumer_paused = 1'b1;
    env.advance_pi();
    err_settle_status(x, allowed);
    env.consumer_paused = 1'b0;
    err_halt_point(x, dependents, 1000);
    env.drain(1500000);

    foreach (err_events[i]) begin
      if (err_owns(x, err_events[i].id, err_events[i].addr)) ids.push_back(err_events[i].id);
    end
    foreach (faults[i]) fired += int'(faults[i].fired);
    stn_tb_report::check_int(x.num, "test precondition: armed error responses answered",
                             faults.size(), fired);
    if (ids.size() == 0 || (first_id >= 0 && ids[0] != first_id)) begin
      stn_tb_report::fail(x.num, "test precondition: first error response", $sformatf("ID %0d",
                          first_id), ids.size() == 0 ? "none" : $sformatf("ID %0d", ids[0]));
    end
    if (fired == 2) stn_tb_cover::hit("err_two_streams_answered");
    if (fired == 2 && first_id >= 0) stn_tb_cover::hit("err_read_then_write");
    err_judge(x, list, allowed, 1'b0);
    env.mem.faults.delete();
  endtask

  // The status a job with two errors reports is read before the consumer compares it, and
  // taken as the expected one when it is one of the allowed
  task err_settle_status(stn_tb_job x, status_e allowed[$]);
    bit [31:0] data;
    longint    deadline = env.vif.cycle + 1500000;
    do begin
      env.cycles(20);
      env.host.read_ok(REG_CQ_PI, data);
    end while (!err_posted(data, x) && env.vif.cycle < deadline);
    env.host.read_ok(REG_CMPL_BASE + 12'(64 * (x.index % RING_SLOTS)), data);
    if (err_allowed(status_e'(data[7:0]), allowed)) begin
      x.exp = stn_job_model::failed(x.d, status_e'(data[7:0]));
    end
  endtask

  function bit err_posted(bit [31:0] cq_pi, stn_tb_job x);
    int ahead = (int'(cq_pi[4:0]) - x.index + 32) % 32;
    return ahead >= 1 && ahead <= RING_SLOTS;
  endfunction

  task err_unreached_case(stn_tb_job x, stream_e never, status_e status);
    stn_tb_job list[$];
    x.exp = stn_job_model::failed(x.d, status);
    list.push_back(valid_job(env.gen.pick_k(10)));
    list.push_back(x);
    list.push_back(valid_job(env.gen.pick_k(10)));
    foreach (list[i]) env.submit(list[i], 1'b0);
    err_keep_windows(x);
    env.advance_pi();
    env.drain(1500000);
    foreach (env.mem.faults[i]) begin
      if (env.mem.faults[i].id == int'(never) && env.mem.faults[i].fired) begin
        stn_tb_report::fail(x.num, $sformatf("write of stream %s after a read error", never.name()),
                            "none", "a burst on the armed word");
      end
    end
    foreach (err_writes[i]) begin
      if (err_writes[i].id == int'(never) && err_owns(x, never, err_writes[i].addr)) begin
        stn_tb_report::fail(x.num, $sformatf("bursts of stream %s", never.name()), "none",
                            $sformatf("one at cycle %0d", err_writes[i].issued));
        break;
      end
    end
    err_judge(x, list, '{x.exp.status}, 1'b0);
    env.mem.faults.delete();
    stn_tb_cover::hit($sformatf("err_%s_never_after_read_error", never.name()));
  endtask

  // HALT WITH A QUEUE BEHIND
  // A soft-buffer write error in the middle of a job with ten jobs queued behind it: two
  // transmissions on its soft buffer, encode jobs, HARQ without SB_WRITE, a parameter error
  // with SB_WRITE that halts again after RESUME, and plain decode jobs
  task err_halt_queue();
    stn_tb_job list[$];
    stn_tb_job others[$];
    stn_tb_job dependents[$];
    stn_tb_job x;
    stn_tb_job j;
    err_start();
    for (int round = 0; round < 2; round++) begin
      list.delete();
      dependents.delete();
      list.push_back(err_long_job(stn_qpp_table::k_at(env.range(100, 130))));
      list.push_back(err_encode_job(env.gen.pick_k(20), "beside"));
      x = err_decode_job(stn_qpp_table::k_at(env.range(60, 150)), 1'b1, round == 1, 1, "");
      err_arm(x, round == 0 ? STREAM_SB_WR : STREAM_LLR_RD, AT_MIDDLE, round == 1);
      list.push_back(x);
      dependents.push_back(err_dependent(x));
      list.push_back(dependents[$]);
      list.push_back(err_encode_job(env.gen.pick_k(20), "held"));
      j = env.gen.make(env.gen.pick_k(10));
      j.d.harq = 1'b1;
      j.d.sb_write = 1'b0;
      env.prepare(j);
      list.push_back(j);
      j = env.gen.make(env.gen.pick_k(10));
      j.d.sb_write = 1'b1;
      j.d.iter_limit = '0;
      j.what = "parameter error with SB_WRITE, halts again";
      env.prepare_invalid(j);
      env.expect_result(j);
      list.push_back(j);
      dependents.push_back(err_dependent(x));
      list.push_back(dependents[$]);
      for (int i = 0; i < 4; i++) list.push_back(valid_job(env.gen.pick_k(10)));
      foreach (list[i]) env.submit(list[i], 1'b0);
      err_keep_windows(x);
      env.advance_pi();
      err_halt_point(x, dependents, 4000);

      // The parameter error halts again, with the jobs behind it held
      env.auto_resume = 1'b1;
      env.drain(2000000);
      env.auto_resume = 1'b0;
      others.delete();
      others.push_back(list[0]);
      others.push_back(list[1]);
      err_judge(x, others, '{x.exp.status});
      check_fault_fired(x);
      stn_tb_cover::hit("err_halt_queue_resumed");
    end
    env.auto_resume = 1'b1;
    finish_jobs(200000);
  endtask
endclass
