// CYCLES AGAINST A BUSY READ ADDRESS CHANNEL
typedef class stn_tb_error_tests;

class stn_tb_cycles_tests;
  localparam int HOLD_CYCLES[3] = '{1, 5, 20};
  localparam int WAIT_MAX = 400000;

  stn_tb_env         env;
  stn_tb_error_tests bus;  // port monitor and job makers of the error tests
  int                jobs;

  longint            ring_pi_taken[$];  // cycle in which each RING_PI write takes effect
  int                decode_offset[$];  // first LLR ARVALID after RING_PI, free channel
  int                encode_offset[$];  // the same for the information-bit read
  int                exact_cases;

  function new(stn_tb_env env, int jobs);
    this.env = env;
    this.jobs = jobs;
    bus = new(env, jobs, "");
  endfunction

  // PORT TIMES
  task watch_ring_pi();
    virtual stn_tb_axil_if axil = env.vif;
    longint aw_at = -1;
    longint w_at = -1;
    bit     ring_pi = 1'b0;
    forever begin
      longint cycle;
      @(posedge axil.i_clk);
      cycle = longint'(axil.cycle);
      if (!axil.rst_n) begin
        aw_at = -1;
        w_at = -1;
        continue;
      end
      if (axil.awvalid && axil.awready) begin
        aw_at = cycle;
        ring_pi = axil.awaddr == REG_RING_PI;
      end
      if (axil.wvalid && axil.wready) w_at = cycle;
      if (aw_at >= 0 && w_at >= 0) begin
        if (ring_pi) ring_pi_taken.push_back((aw_at > w_at ? aw_at : w_at) + 1);
        aw_at = -1;
        w_at = -1;
      end
    end
  endtask

  // ARREADY as drawn from the given cycle on. The knob is set at the falling edge before,
  // so the memory model draws with it at the next rising edge whatever the process order.
  task ar_ready_from(longint cycle, int pct, int num);
    @(negedge env.vif.i_clk);
    if (longint'(env.vif.cycle) > cycle - 1) begin
      stn_tb_report::fail(num, "test precondition: ARREADY change scheduled in time",
                          $sformatf("by cycle %0d", cycle - 1),
                          $sformatf("cycle %0d", env.vif.cycle));
    end
    while (longint'(env.vif.cycle) < cycle - 1) @(negedge env.vif.i_clk);
    env.mem.cfg.ar_ready_pct = pct;
  endtask

  // First ARVALID of the job's input bursts, -1 before its first handshake
  function longint first_request(stn_tb_job j);
    longint shown;
    longint lo;
    longint hi;
    bus.err_span(j, '{j.is_encode() ? int'(STREAM_ENC_RD) : int'(STREAM_LLR_RD)}, shown, lo, hi);
    return shown;
  endfunction

  task wait_first_request(stn_tb_job j, output longint shown);
    longint deadline = longint'(env.vif.cycle) + WAIT_MAX;
    do begin
      @(negedge env.vif.i_clk);
      shown = first_request(j);
    end while (shown < 0 && longint'(env.vif.cycle) < deadline);
    if (shown < 0) stn_tb_report::fail(j.num, "first input read", "issued", "none");
  endtask

  // Read burst on the address channel in a cycle, -1 when the channel was idle
  function int holder_at(longint cycle);
    foreach (bus.err_reads[i]) begin
      if (bus.err_reads[i].shown <= cycle && bus.err_reads[i].issued >= cycle) return i;
    end
    return -1;
  endfunction

  function int reads_open_at(longint cycle);
    int count = 0;
    foreach (bus.err_reads[i]) begin
      if (bus.err_reads[i].issued < cycle
          && (bus.err_reads[i].done < 0 || bus.err_reads[i].done >= cycle)) begin
        count++;
      end
    end
    return count;
  endfunction

  // RING_PI up to the given job count, with the cycle the write took effect
  task advance_to(int count, output longint taken);
    int earlier = ring_pi_taken.size();
    env.advance_pi(count);
    taken = ring_pi_taken.size() > earlier ? ring_pi_taken[earlier] : -1;
    if (taken < 0) stn_tb_report::fail(-1, "RING_PI write seen at the port", "yes", "no");
  endtask

  task quiet();
    env.consumer_paused = 1'b1;
    while (env.consumer_busy) env.cycles(1);
  endtask

  task settle();
    env.consumer_paused = 1'b0;
    env.drain(1500000);
    env.cycles(50);
  endtask

  // The offset from RING_PI to the first request must not change between runs, or the
  // cycle in which the request fell due is not known
  function void note_offset(bit encode, int offset, int num);
    int first;
    string what = encode ? "first information-bit request" : "first LLR request";
    if (encode) encode_offset.push_back(offset);
    else decode_offset.push_back(offset);
    first = encode ? encode_offset[0] : decode_offset[0];
    if (offset != first) begin
      stn_tb_report::fail(num, {"test precondition: free-channel offset of the ", what},
                          $sformatf("%0d as before", first), $sformatf("%0d", offset));
    end
  endfunction

  // EXACT CYCLES
  // E is the cycle before the o_irq rise of the job's posting. The job was the oldest
  // unposted job if every job ahead was read before its last beat or response.
  function void check_exact(stn_tb_job j, string what);
    longint request = first_request(j);
    longint shown;
    longint lo;
    longint last;
    longint rise = -1;
    longint expected;
    longint seen = longint'(j.cmpl[CMPL_CYCLES]);
    if (!j.consumed || request < 0) begin
      stn_tb_report::fail(j.num, "job read with its first request seen", "yes", "no");
      return;
    end
    bus.err_span(j, '{0, 1, 2, 3, 4, 5}, shown, lo, last, j.done_cycle);
    for (int i = 0; i < j.seq; i++) begin
      if (!env.jobs[i].consumed || env.jobs[i].done_cycle >= last) begin
        stn_tb_report::fail(j.num,
                            "test precondition: every job ahead read before the last response",
                            $sformatf("before cycle %0d", last),
                            $sformatf("job %0d at %0d", env.jobs[i].num, env.jobs[i].done_cycle));
        return;
      end
    end
    foreach (bus.err_irq_rises[i]) begin
      if (bus.err_irq_rises[i] > last) begin
        rise = bus.err_irq_rises[i];
        break;
      end
    end
    if (rise < 0) begin
      stn_tb_report::fail(j.num, "o_irq rise after the posting", "seen", "none");
      return;
    end
    expected = rise - 1 - request;
    if (seen != expected) begin
      stn_tb_report::fail(j.num, {"CYCLES ", what}, $sformatf("%0d", expected),
                          $sformatf("%0d", seen));
    end
    exact_cases++;
    $display("CYCLES_AR_WAIT job %0d %s: first request %0d, o_irq rise %0d, CYCLES %0d, %s",
             j.num, what, request, rise, seen, $sformatf("expected %0d", expected));
  endfunction

  // JOBS
  function stn_tb_job decode_job(int k, bit harq);
    stn_tb_job j = env.gen.make(k);
    j.d.iter_limit = ITER_W'(ITER_MAX);
    j.d.crc_stop = 1'b0;
    j.d.sign_count = '0;
    j.d.harq = harq;
    j.d.irq = 1'b0;
    j.what = harq ? "combining decode behind a held read" : "decode behind a held read";
    env.prepare(j);
    return j;
  endfunction

  function stn_tb_job same_decode(stn_tb_job source);
    stn_tb_job j = env.gen.copy(source);
    j.d.irq = 1'b0;
    j.what = "decode timing the free channel";
    env.gen.send(j);
    env.prepare_sent(j);
    return j;
  endfunction

  function stn_tb_job encode_job(int k, int e, string what);
    stn_tb_job j = bus.encode_job(k);
    j.d.f = '0;
    j.d.e = CB_W'(e);
    j.d.irq = 1'b0;
    j.what = what;
    env.prepare_encode(j);
    return j;
  endfunction

  // Waits until every information-bit read of an encode job is done
  task wait_input_read(stn_tb_job j);
    longint deadline = longint'(env.vif.cycle) + WAIT_MAX;
    int     beats;
    do begin
      @(negedge env.vif.i_clk);
      beats = 0;
      foreach (env.mem.ar_log[i]) begin
        if (env.mem.ar_log[i].id == int'(STREAM_ENC_RD) && bus.err_owns(j, STREAM_ENC_RD,
                                                                         env.mem.ar_log[i].addr))
          beats += env.mem.ar_log[i].beats;
      end
    end while ((beats < (j.in_bytes() + 7) / 8 || env.mem.reads_open != 0)
               && longint'(env.vif.cycle) < deadline);
    if (beats < (j.in_bytes() + 7) / 8 || env.mem.reads_open != 0) begin
      stn_tb_report::fail(j.num, "information bits read", "all", "not all");
    end
  endtask

  // DECODE BEHIND A HELD ENCODER READ
  // The free-channel offset from RING_PI to the first LLR request is measured on a copy
  // of the decode job. Then an encode job's first read is held on the channel while the
  // decode job is started. ARREADY stays low for n cycles from the cycle in which the
  // decode job's first request fell due, so the encode burst is accepted n cycles later.
  // The encode job is short and is read by the host long before the decode job ends.
  task held_case(int n, bit harq);
    int        k = stn_qpp_table::k_at(env.range(40, 70));
    stn_tb_job cal_encode = encode_job(k, env.range(600, 2000), "encode ahead, free channel");
    stn_tb_job encode = encode_job(k, env.range(600, 2000), "encode holding the read channel");
    stn_tb_job decode = decode_job(stn_qpp_table::k_at(env.range(70, 110)), harq);
    stn_tb_job cal_decode = same_decode(decode);
    string     kind = harq ? ", combining job" : "";
    string     what = $sformatf("n=%0d, ARREADY low for n cycles from the cycle the first LLR %s%s",
                                n, "burst fell due", kind);
    longint    taken;
    longint    request;
    longint    due;
    int        holder;
    int        earlier;
    int        ahead = 0;
    decode.d.irq = 1'b1;
    cal_decode.d.irq = 1'b1;

    // Free channel, where CYCLES is checked as well
    env.mem.cfg.ar_ready_pct = 100;
    quiet();
    env.submit(cal_encode, 1'b1);
    wait_input_read(cal_encode);
    env.submit(cal_decode, 1'b0);
    advance_to(env.submitted, taken);
    wait_first_request(cal_decode, request);
    note_offset(1'b0, int'(request - taken), cal_decode.num);
    settle();
    check_exact(cal_decode, "on a free read address channel");

    // Held channel
    quiet();
    @(negedge env.vif.i_clk);
    env.mem.cfg.ar_ready_pct = 0;
    env.submit(encode, 1'b1);
    begin
      longint deadline = longint'(env.vif.cycle) + WAIT_MAX;
      do @(negedge env.vif.i_clk);
      while (!(env.mem.vif.arvalid && int'(env.mem.vif.arid) == int'(STREAM_ENC_RD))
             && longint'(env.vif.cycle) < deadline);
    end
    env.submit(decode, 1'b0);
    earlier = ring_pi_taken.size();
    fork
      advance_to(env.submitted, taken);
      begin
        while (ring_pi_taken.size() <= earlier) @(negedge env.vif.i_clk);
        due = ring_pi_taken[earlier] + longint'(decode_offset[0]);
        ar_ready_from(due + n, 100, decode.num);
      end
    join
    wait_first_request(decode, request);
    env.consumer_paused = 1'b0;
    settle();

    // The channel was taken by the encode burst when the first LLR burst fell due
    holder = holder_at(due);
    if (holder < 0 || bus.err_reads[holder].id != int'(STREAM_ENC_RD)
        || bus.err_reads[holder].issued != due + n) begin
      stn_tb_report::fail(decode.num,
                          "test precondition: encode burst on the channel when the LLR fell due",
                          $sformatf("ID 4 accepted at cycle %0d", due + n),
                          holder < 0 ? "channel idle" : $sformatf("ID %0d shown %0d accepted %0d",
                          bus.err_reads[holder].id, bus.err_reads[holder].shown,
                          bus.err_reads[holder].issued));
    end
    if (request <= due) begin
      stn_tb_report::fail(decode.num, "test precondition: first LLR request delayed", $sformatf(
                          "after cycle %0d", due), $sformatf("%0d", request));
    end
    foreach (bus.err_reads[i]) begin
      if (bus.err_reads[i].issued > due + n && bus.err_reads[i].issued < request) ahead++;
    end
    $display("CYCLES_AR_WAIT n=%0d%s: due %0d, encode burst shown %0d accepted %0d, %0d bursts %s",
             n, kind, due, holder < 0 ? -1 : bus.err_reads[holder].shown,
             holder < 0 ? -1 : bus.err_reads[holder].issued, ahead,
             $sformatf("between, first LLR request %0d (%0d late)", request, request - due));
    check_exact(decode, what);
  endtask

  // ENCODE BEHIND EIGHT OPEN READS
  // A combining load against a slow R channel fills the eight read slots, and the encode
  // job behind it is started so that its first read falls due while all eight are open.
  // With interleave, the combining load's first requests are held until both its streams
  // wait, so its eight bursts alternate between the two streams.
  task full_case(bit interleave);
    stn_tb_job cal_encode = encode_job(K_MAX, env.range(600, 2000), "encode, free channel");
    stn_tb_job combining = env.gen.make(stn_qpp_table::k_at(env.range(60, 100)));
    stn_tb_job encode = encode_job(K_MAX, 32767, "encode behind eight open reads");
    string     kind = interleave ? ", streams alternating" : "";
    string     what = {"with eight read bursts open when the information-bit read fell due", kind};
    longint    taken;
    longint    request;
    longint    due;
    longint    deadline;
    longint    first_free = -1;
    int        open;
    int        ahead = 0;

    // Free channel, where CYCLES is checked as well
    cal_encode.d.irq = 1'b1;
    env.mem.cfg.ar_ready_pct = 100;
    quiet();
    env.submit(cal_encode, 1'b0);
    advance_to(env.submitted, taken);
    wait_first_request(cal_encode, request);
    note_offset(1'b1, int'(request - taken), cal_encode.num);
    settle();
    check_exact(cal_encode, "on a free read address channel");

    // A short combining decode, then the encode job, whose long write-back keeps it last
    combining.d.harq = 1'b1;
    combining.d.sb_write = 1'b0;
    combining.d.iter_limit = ITER_W'(1);
    combining.d.e = CB_W'(stn_rm_model::max_e(int'(combining.d.k), int'(combining.d.f),
                                              int'(combining.d.ncb)));
    combining.d.irq = 1'b0;
    combining.what = "combining load filling the read slots";
    env.prepare(combining);
    encode.d.irq = 1'b1;
    env.mem.cfg.rd_lat_min = 400;
    env.mem.cfg.rd_lat_max = 400;
    env.mem.cfg.r_valid_pct = 100;
    env.mem.cfg.w_ready_pct = 20;
    quiet();
    env.submit(combining, 1'b0);
    env.submit(encode, 1'b0);
    if (interleave) begin
      @(negedge env.vif.i_clk);
      env.mem.cfg.ar_ready_pct = 0;
    end
    advance_to(env.submitted - 1, taken);
    if (interleave) begin
      deadline = longint'(env.vif.cycle) + WAIT_MAX;
      do @(negedge env.vif.i_clk);
      while (!env.mem.vif.arvalid && longint'(env.vif.cycle) < deadline);
      env.cycles(40);
      @(negedge env.vif.i_clk);
      env.mem.cfg.ar_ready_pct = 100;
    end
    deadline = longint'(env.vif.cycle) + WAIT_MAX;
    while (env.mem.reads_open != READS_OUTSTANDING && longint'(env.vif.cycle) < deadline) begin
      @(negedge env.vif.i_clk);
    end
    advance_to(env.submitted, taken);
    due = taken + longint'(encode_offset[0]);
    wait_first_request(encode, request);
    env.consumer_paused = 1'b0;
    settle();
    env.mem.cfg = new();

    open = reads_open_at(due);
    if (open != READS_OUTSTANDING) begin
      stn_tb_report::fail(encode.num,
                          "test precondition: read bursts open when the input read fell due",
                          $sformatf("%0d", READS_OUTSTANDING), $sformatf("%0d", open));
    end
    if (request <= due) begin
      stn_tb_report::fail(encode.num, "test precondition: first information-bit request delayed",
                          $sformatf("after cycle %0d", due), $sformatf("%0d", request));
    end

    // Bursts of the combining load that took a freed slot ahead of the encode job
    foreach (bus.err_reads[i]) begin
      if (bus.err_reads[i].done >= due
          && (first_free < 0 || bus.err_reads[i].done < first_free)) begin
        first_free = bus.err_reads[i].done;
      end
    end
    foreach (bus.err_reads[i]) begin
      if (bus.err_reads[i].issued > first_free && bus.err_reads[i].issued < request) ahead++;
    end
    $display("CYCLES_AR_WAIT eight open%s: due %0d with %0d open, first slot freed %0d, %0d %s",
             kind, due, open, first_free, ahead,
             $sformatf("bursts ahead, first request %0d (%0d late)", request, request - due));
    check_exact(encode, what);
  endtask

  // ENCODE BEHIND A HELD COMBINING LOAD
  // ARREADY is held low from the start of a combining load, so its first burst waits on the
  // channel while its other stream asks as well. The encode job's first read, at LLR_ADDR,
  // falls due during the hold, and ARREADY rises n cycles later. The round-robin then takes
  // the combining load's other stream after the held burst, ahead of the encode stream, so a
  // burst first shown on ARVALID after the read fell due goes out before it.
  task ahead_case(int n);
    stn_tb_job cal_encode = encode_job(K_MAX, env.range(600, 2000), "encode, free channel");
    stn_tb_job combining = env.gen.make(stn_qpp_table::k_at(env.range(60, 100)));
    stn_tb_job encode = encode_job(K_MAX, 32767, "encode behind a held combining load");
    string     what = $sformatf("n=%0d, a combining load granted ahead of the input read", n);
    longint    taken;
    longint    request;
    longint    due;
    longint    deadline;
    int        holder;
    int        earlier;
    int        ahead = 0;
    string     ahead_ids = "";

    // Free channel, where CYCLES is checked as well
    cal_encode.d.irq = 1'b1;
    env.mem.cfg.ar_ready_pct = 100;
    quiet();
    env.submit(cal_encode, 1'b0);
    advance_to(env.submitted, taken);
    wait_first_request(cal_encode, request);
    note_offset(1'b1, int'(request - taken), cal_encode.num);
    settle();
    check_exact(cal_encode, "on a free read address channel");

    // Combining load held on the channel with both its streams asking
    combining.d.harq = 1'b1;
    combining.d.sb_write = 1'b0;
    combining.d.iter_limit = ITER_W'(1);
    combining.d.irq = 1'b0;
    combining.what = "combining load held on the read address channel";
    env.prepare(combining);
    encode.d.irq = 1'b1;
    quiet();
    env.submit(combining, 1'b0);
    env.submit(encode, 1'b0);
    @(negedge env.vif.i_clk);
    env.mem.cfg.ar_ready_pct = 0;
    advance_to(env.submitted - 1, taken);
    deadline = longint'(env.vif.cycle) + WAIT_MAX;
    do @(negedge env.vif.i_clk);
    while (!env.mem.vif.arvalid && longint'(env.vif.cycle) < deadline);
    env.cycles(40);

    // The encode job's read falls due in the hold
    earlier = ring_pi_taken.size();
    fork
      advance_to(env.submitted, taken);
      begin
        while (ring_pi_taken.size() <= earlier) @(negedge env.vif.i_clk);
        due = ring_pi_taken[earlier] + longint'(encode_offset[0]);
        ar_ready_from(due + n, 100, encode.num);
      end
    join
    wait_first_request(encode, request);
    env.consumer_paused = 1'b0;
    settle();
    env.mem.cfg = new();

    holder = holder_at(due);
    if (holder < 0 || bus.err_reads[holder].issued != due + n
        || !(bus.err_reads[holder].id inside {int'(STREAM_LLR_RD), int'(STREAM_SB_RD)})) begin
      stn_tb_report::fail(encode.num,
                          "test precondition: combining burst on the channel when the input fell due",
                          $sformatf("ID 0 or 1 accepted at cycle %0d", due + n),
                          holder < 0 ? "channel idle" : $sformatf("ID %0d shown %0d accepted %0d",
                          bus.err_reads[holder].id, bus.err_reads[holder].shown,
                          bus.err_reads[holder].issued));
    end
    foreach (bus.err_reads[i]) begin
      if (bus.err_reads[i].shown > due && bus.err_reads[i].issued < request
          && bus.err_reads[i].id != int'(STREAM_ENC_RD)) begin
        ahead++;
        ahead_ids = {ahead_ids, $sformatf(" %0d", bus.err_reads[i].id)};
      end
    end
    if (ahead == 0) begin
      stn_tb_report::fail(encode.num,
                          "test precondition: burst of another stream shown after the input fell due and taken first",
                          "at least one", "none");
    end
    $display("CYCLES_AR_WAIT ahead n=%0d: due %0d, held burst ID %0d accepted %0d, %0d %s%s",
             n, due, holder < 0 ? -1 : bus.err_reads[holder].id,
             holder < 0 ? -1 : bus.err_reads[holder].issued, ahead,
             $sformatf("granted ahead (IDs%s), ", ahead_ids),
             $sformatf("first request %0d (%0d late)", request, request - due));
    check_exact(encode, what);
  endtask

  task ar_wait();
    env.set_irq_enable(1'b1);
    env.auto_resume = 1'b0;
    env.host.max_delay = 0;
    fork
      bus.err_watch_bus();
      watch_ring_pi();
    join_none
    foreach (HOLD_CYCLES[i]) held_case(HOLD_CYCLES[i], 1'b0);
    held_case(HOLD_CYCLES[env.range(0, 2)], 1'b1);
    full_case(1'b0);
    full_case(1'b1);
    ahead_case(1);
    ahead_case(20);
    env.auto_resume = 1'b1;
    env.consumer_paused = 1'b0;
    env.drain(200000);
    env.final_checks();
    stn_tb_report::check_int(-1, "jobs with CYCLES checked exactly", 16, exact_cases);
  endtask
endclass
