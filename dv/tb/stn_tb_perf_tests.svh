// THROUGHPUT AGAINST THE MEMORY LATENCY
class stn_tb_perf_tests extends stn_tb_error_tests;
  // Read stream limits typed from the interface note
  localparam int SPEC_READS_OPEN = 8;
  localparam int SPEC_BURST_BEATS = 16;
  localparam int TARGET_CYCLES = 26000;
  localparam int IRQ_AFTER_POSTING = 1;  // o_irq follows IRQ_STATUS one cycle later

  // Eight bursts of 16 beats are 128 beats in flight. At one beat a cycle a burst holds its
  // slot for the read latency and its own 16 beats, so the slots keep the stream at 8 bytes
  // a cycle up to a read latency of 128 - 16 = 112 cycles. The target is judged up to there.
  localparam int HIDDEN_LATENCY = SPEC_READS_OPEN * SPEC_BURST_BEATS - SPEC_BURST_BEATS;

  // PORT TIMES, by job number
  stn_tb_job perf_jobs[$];
  longint    perf_request[int];  // first ARVALID of the job's LLR read
  longint    perf_llr_last[int];  // its last LLR beat
  longint    perf_sb_response[int];  // last soft-buffer write response
  longint    perf_out_address[int];  // first decoded-bit write address
  longint    perf_out_response[int];  // last decoded-bit write response
  longint    perf_irq_rise[int];  // o_irq rise of the job's posting
  stn_tb_burst_t perf_llr_open[$];  // LLR bursts awaiting data
  int        perf_llr_beat;
  bit [31:0] perf_out_open[$];  // decoded-bit write addresses awaiting B
  stn_tb_job perf_sb_open[$];  // soft-buffer write bursts awaiting B, by loading job
  stn_tb_job perf_loading;  // job of the latest first LLR request
  int        perf_reads_open;  // decoder read bursts awaiting their last beat
  int        perf_reads_open_max[int];  // most of them open during the job's load

  function new(stn_tb_env env, int jobs, string latency_file);
    super.new(env, jobs, latency_file);
  endfunction

  virtual task run(string name);
    case (name)
      "perf_latency": perf_latency("8,16,32,64,128");
      "perf_latency_edge": perf_latency("96,104,112");
      "perf_backpressure": perf_backpressure();
      default: super.run(name);
    endcase
  endtask

  // JOBS
  // A first transmission without SB_WRITE, then a chain of one block in rv 0, 2, 3 and 1 on
  // one soft buffer, every job at K = 6,144, E = 18,444, Ncb = 18,528, six full iterations
  // and a 24-bit CRC. The CRC sweeps cost time, so the length is fixed rather than drawn.
  function void perf_set(ref stn_tb_job list[$], input int count);
    stn_tb_job first;
    stn_tb_job chain[$];
    int        rvs[$] = '{0, 2, 3, 1};
    list.delete();
    first = env.gen.make(K_MAX);
    perf_fields(first);
    first.d.sb_write = 1'b0;
    first.es_n0 = 1.0 + 10.0 * $log10(real'(K_MAX) / real'(first.d.e));
    first.what = "first transmission";
    env.prepare(first);
    list.push_back(first);
    if (count < 2) return;

    first = env.gen.make(K_MAX);
    perf_fields(first);
    while (rvs.size() > count - 1) void'(rvs.pop_back());
    while (rvs.size() < count - 1) rvs.push_back(rvs[rvs.size()-4]);
    harq_chain(chain, first, rvs, 1'b1, 1'b0, 100, 18444);
    foreach (chain[i]) list.push_back(chain[i]);
  endfunction

  function void perf_fields(stn_tb_job j);
    j.d.f = '0;
    j.d.ncb = CB_W'(18528);
    j.d.e = CB_W'(18444);
    j.d.iter_limit = ITER_W'(6);
    j.d.crc_stop = 1'b0;
    j.d.sign_count = '0;
    j.d.esd_en = 1'b0;
    j.d.mode = MODE_LOG_MAP;
    j.d.ext_scale = SCALE_W'(16);
    j.d.crc_len = CRC_LEN_W'(24);
    j.d.crc_poly = CRC_MAX'('h864CFB);
    j.d.irq = 1'b1;
  endfunction

  // PORT WATCH
  function stn_tb_job perf_owner(bit [31:0] addr, bit output_buffer);
    foreach (perf_jobs[i]) begin
      stn_tb_job j = perf_jobs[i];
      bit [31:0] base = output_buffer ? j.d.out_addr : j.d.llr_addr;
      int        span = output_buffer ? j.out_bytes() : (int'(j.d.e) + 7) / 8 * 8;
      if (addr + 8 > base && addr < base + 32'(span)) return j;
    end
    return null;
  endfunction

  task perf_watch();
    virtual stn_tb_axi_if axi = env.mem.vif;
    bit irq_before = 1'b0;
    forever begin
      longint    cycle;
      stn_tb_job j;
      @(posedge axi.i_clk);
      cycle = longint'(env.vif.cycle);

      // LLR requests and beats
      if (axi.arvalid && int'(axi.arid) == STREAM_LLR_RD) begin
        j = perf_owner(axi.araddr, 1'b0);
        if (j != null && !perf_request.exists(j.num)) begin
          perf_request[j.num] = cycle;
          perf_loading = j;
          perf_reads_open_max[j.num] = 0;
        end
      end

      // Read bursts open, counted against the loading job
      if (axi.arvalid && axi.arready && int'(axi.arid) inside {STREAM_LLR_RD, STREAM_SB_RD}) begin
        perf_reads_open++;
      end
      if (axi.rvalid && axi.rready && axi.rlast && int'(axi.rid) inside {STREAM_LLR_RD, STREAM_SB_RD})
      begin
        perf_reads_open--;
      end
      if (perf_loading != null && perf_reads_open > perf_reads_open_max[perf_loading.num]) begin
        perf_reads_open_max[perf_loading.num] = perf_reads_open;
      end
      if (axi.arvalid && axi.arready && int'(axi.arid) == STREAM_LLR_RD) begin
        stn_tb_burst_t b;
        b.id = int'(axi.arid);
        b.addr = axi.araddr;
        b.beats = int'(axi.arlen) + 1;
        b.cycle = cycle;
        perf_llr_open.push_back(b);
      end
      if (axi.rvalid && axi.rready && int'(axi.rid) == STREAM_LLR_RD && perf_llr_open.size() != 0)
      begin
        j = perf_owner(perf_llr_open[0].addr, 1'b0);
        if (j != null) perf_llr_last[j.num] = cycle;
        perf_llr_beat++;
        if (perf_llr_beat == perf_llr_open[0].beats) begin
          void'(perf_llr_open.pop_front());
          perf_llr_beat = 0;
        end
      end

      // Soft-buffer write responses. Loads run one at a time in ring order, so a burst
      // belongs to the job whose load started last.
      if (axi.awvalid && axi.awready && int'(axi.awid) == STREAM_SB_WR) begin
        perf_sb_open.push_back(perf_loading);
      end
      if (axi.bvalid && axi.bready && int'(axi.bid) == STREAM_SB_WR && perf_sb_open.size() != 0)
      begin
        j = perf_sb_open.pop_front();
        if (j != null) perf_sb_response[j.num] = cycle;
      end

      // Decoded-bit writes
      if (axi.awvalid && axi.awready && int'(axi.awid) == STREAM_DEC_WR) begin
        perf_out_open.push_back(axi.awaddr);
        j = perf_owner(axi.awaddr, 1'b1);
        if (j != null && !perf_out_address.exists(j.num)) perf_out_address[j.num] = cycle;
      end
      if (axi.bvalid && axi.bready && int'(axi.bid) == STREAM_DEC_WR && perf_out_open.size() != 0)
      begin
        j = perf_owner(perf_out_open.pop_front(), 1'b1);
        if (j != null) perf_out_response[j.num] = cycle;
      end

      // A rise of o_irq belongs to the oldest unconsumed job. Two completions pending at once
      // give one rise, and the later job then has none.
      if (env.vif.irq && !irq_before && env.consumed < env.jobs.size()) begin
        j = env.jobs[env.consumed];
        if (!perf_irq_rise.exists(j.num)) perf_irq_rise[j.num] = cycle;
      end
      irq_before = env.vif.irq;
    end
  endtask

  // Cycles from the first LLR request to the cycle before the o_irq rise that the posting
  // causes, which is how the interface note defines CYCLES for the oldest unposted job. -1 if
  // not seen.
  function longint perf_port_cycles(stn_tb_job j);
    if (!perf_request.exists(j.num) || !perf_irq_rise.exists(j.num)) return -1;
    return perf_irq_rise[j.num] - IRQ_AFTER_POSTING - perf_request[j.num];
  endfunction

  // One line per job, CYCLES against the port figure. Returns the worst of both.
  function longint perf_report(stn_tb_job list[$], string point);
    int     fd = latency_file == "" ? 0 : $fopen(latency_file, "a");
    longint worst = 0;
    foreach (list[i]) begin
      stn_tb_job j = list[i];
      longint    port = perf_port_cycles(j);
      longint    cycles = longint'(j.cmpl[CMPL_CYCLES]);
      longint    low;
      longint    load;
      string     line;
      if (port < 0 || !perf_llr_last.exists(j.num) || !perf_out_address.exists(j.num)
          || !perf_out_response.exists(j.num)) begin
        stn_tb_report::fail(j.num, "port times", "LLR request, decoded-bit response, o_irq rise",
                            "not all seen");
        continue;
      end
      low = perf_out_response[j.num] - perf_request[j.num];
      stn_tb_report::check_int(j.num, "CYCLES against the ports", port, cycles);
      load = perf_llr_last[j.num];
      if (perf_sb_response.exists(j.num) && perf_sb_response[j.num] > load) begin
        load = perf_sb_response[j.num];
      end
      line = $sformatf(
          "PERF %s job %0d %s rv %0d: %0d cycles at the ports, CYCLES %0d, load %0d with up to %0d reads open, output %0d to %0d",
          point, i, j.d.harq ? "retransmission" : "first transmission", j.d.rv, port, cycles,
          load - perf_request[j.num], perf_reads_open_max[j.num], perf_out_address[j.num]
          - perf_request[j.num], low);
      if (i > 0 && perf_irq_rise.exists(list[i-1].num)) begin
        line = {line, $sformatf(", %0d after the job ahead", perf_irq_rise[j.num]
                                - perf_irq_rise[list[i-1].num])};
      end
      line_out(fd, line);
      if (port > worst) worst = port;
      if (cycles > worst) worst = cycles;
    end
    line_out(fd, $sformatf("PERF %s worst %0d cycles", point, worst));
    if (fd != 0) $fclose(fd);
    return worst;
  endfunction

  function void line_out(int fd, string line);
    $display("%s", line);
    if (fd != 0) $fdisplay(fd, "%s", line);
  endfunction

  // Runs one job set back to back and waits for every completion
  task perf_point(ref stn_tb_job list[$], input int count);
    perf_set(list, count);
    foreach (list[i]) perf_jobs.push_back(list[i]);
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    env.drain(60000 * count);
  endtask

  // LATENCY POINTS
  // +PERF_LATENCY replaces the test's list of read latencies
  task perf_latency(string spec);
    int        points[$];
    stn_tb_job list[$];
    void'($value$plusargs("PERF_LATENCY=%s", spec));
    perf_points(spec, points);
    env.host.max_delay = 0;
    env.poll_gap = 0;
    env.set_irq_enable(1'b1);
    fork
      perf_watch();
    join_none
    foreach (points[p]) begin
      string  point = $sformatf("latency %0d", points[p]);
      longint worst;
      env.mem.cfg.set_latency(points[p]);
      perf_point(list, jobs);
      worst = perf_report(list, point);
      if (points[p] <= HIDDEN_LATENCY && worst > TARGET_CYCLES) begin
        stn_tb_report::fail(-1, $sformatf("cycles, K=6144 six iterations, read latency %0d",
                            points[p]), $sformatf("at most %0d", TARGET_CYCLES), $sformatf(
                            "%0d", worst));
      end
      if (points[p] > HIDDEN_LATENCY) begin
        $display("PERF %s is beyond the latency the reads hide, no target", point);
      end
    end
    env.final_checks();
  endtask

  function void perf_points(string spec, ref int points[$]);
    int value = 0;
    bit digits = 1'b0;
    for (int i = 0; i <= spec.len(); i++) begin
      if (i < spec.len() && spec[i] >= "0" && spec[i] <= "9") begin
        value = 10 * value + int'(spec[i] - "0");
        digits = 1'b1;
      end else if (i == spec.len() || spec[i] == ",") begin
        if (!digits) stn_tb_report::fail(-1, "+PERF_LATENCY", "numbers split by commas", spec);
        else points.push_back(value);
        value = 0;
        digits = 1'b0;
      end else begin
        stn_tb_report::fail(-1, "+PERF_LATENCY", "numbers split by commas", spec);
        return;
      end
    end
  endfunction

  // RANDOM HANDSHAKES
  // The same job set on the default memory model and host, figures only
  task perf_backpressure();
    stn_tb_job list[$];
    env.set_irq_enable(1'b1);
    fork
      perf_watch();
    join_none
    perf_point(list, jobs);
    void'(perf_report(list, "random handshakes"));
    env.final_checks();
  endtask
endclass
