// Directed and random tests of stn_dma against the AXI4 memory model.
module tb_stn_dma;

  import stn_pkg::*;
  import stn_dma_tb_pkg::*;

  localparam int unsigned RD_REGION = 32'h1000_0000;
  localparam int unsigned WR_REGION = 32'h2000_0000;
  localparam int unsigned STREAM_SPAN = 32'h0100_0000;
  localparam int unsigned IDLE_TIMEOUT = 400_000;

  logic clk;

  stn_dma_if vif (.clk(clk));

  stn_dma u_dut (
      .i_clk         (clk),
      .i_rst_n       (vif.rst_n),
      .i_rd_cmd_valid(vif.rd_cmd_valid),
      .o_rd_cmd_ready(vif.rd_cmd_ready),
      .i_rd_cmd_addr (vif.rd_cmd_addr),
      .i_rd_cmd_bytes(vif.rd_cmd_bytes),
      .o_rd_valid    (vif.rd_valid),
      .i_rd_ready    (vif.rd_ready),
      .o_rd_data     (vif.rd_data),
      .o_rd_last     (vif.rd_last),
      .o_rd_done     (vif.rd_done),
      .o_rd_err      (vif.rd_err),
      .i_rd_abort    (vif.rd_abort),
      .i_wr_cmd_valid(vif.wr_cmd_valid),
      .o_wr_cmd_ready(vif.wr_cmd_ready),
      .i_wr_cmd_addr (vif.wr_cmd_addr),
      .i_wr_cmd_bytes(vif.wr_cmd_bytes),
      .i_wr_valid    (vif.wr_valid),
      .o_wr_ready    (vif.wr_ready),
      .i_wr_data     (vif.wr_data),
      .o_wr_done     (vif.wr_done),
      .o_wr_err      (vif.wr_err),
      .i_wr_abort    (vif.wr_abort),
      .o_axi_awvalid (vif.awvalid),
      .i_axi_awready (vif.awready),
      .o_axi_awid    (vif.awid),
      .o_axi_awaddr  (vif.awaddr),
      .o_axi_awlen   (vif.awlen),
      .o_axi_awsize  (vif.awsize),
      .o_axi_awburst (vif.awburst),
      .o_axi_awcache (vif.awcache),
      .o_axi_awprot  (vif.awprot),
      .o_axi_wvalid  (vif.wvalid),
      .i_axi_wready  (vif.wready),
      .o_axi_wdata   (vif.wdata),
      .o_axi_wstrb   (vif.wstrb),
      .o_axi_wlast   (vif.wlast),
      .i_axi_bvalid  (vif.bvalid),
      .o_axi_bready  (vif.bready),
      .i_axi_bid     (vif.bid),
      .i_axi_bresp   (vif.bresp),
      .o_axi_arvalid (vif.arvalid),
      .i_axi_arready (vif.arready),
      .o_axi_arid    (vif.arid),
      .o_axi_araddr  (vif.araddr),
      .o_axi_arlen   (vif.arlen),
      .o_axi_arsize  (vif.arsize),
      .o_axi_arburst (vif.arburst),
      .o_axi_arcache (vif.arcache),
      .o_axi_arprot  (vif.arprot),
      .i_axi_rvalid  (vif.rvalid),
      .o_axi_rready  (vif.rready),
      .i_axi_rid     (vif.rid),
      .i_axi_rdata   (vif.rdata),
      .i_axi_rresp   (vif.rresp),
      .i_axi_rlast   (vif.rlast)
  );

  axi_mem_model model;
  rd_client rd[RD_STREAMS];
  wr_client wr[WR_STREAMS];
  int passed;
  int failed;
  int errors_at_start;
  int unsigned release_cycle;  // first rising edge with the reset released
  int unsigned random_commands;  // per stream in the first random test
  bit rearm;  // error responses are armed again after each one

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // HELPERS
  function automatic int unsigned rd_base(int unsigned r);
    return RD_REGION + r * STREAM_SPAN;
  endfunction

  function automatic int unsigned wr_base(int unsigned w);
    return WR_REGION + w * STREAM_SPAN;
  endfunction

  function automatic int errors_total();
    int n = model.errors;
    foreach (rd[r]) n += rd[r].errors;
    foreach (wr[w]) n += wr[w].errors;
    return n;
  endfunction

  function automatic void set_clients(int unsigned ready_pct, int unsigned gap_max);
    foreach (rd[r]) begin
      rd[r].ready_pct   = ready_pct;
      rd[r].cmd_gap_max = gap_max;
    end
    foreach (wr[w]) begin
      wr[w].valid_pct   = ready_pct;
      wr[w].cmd_gap_max = gap_max;
    end
  endfunction

  function automatic void clear_all();
    foreach (rd[r]) rd[r].clear();
    foreach (wr[w]) wr[w].clear();
  endfunction

  function automatic bit all_idle();
    foreach (rd[r]) if (!rd[r].idle()) return 0;
    foreach (wr[w]) if (!wr[w].idle()) return 0;
    return 1;
  endfunction

  function automatic void check(bit condition, string msg);
    if (!condition) begin
      $display("[%0d] CHECK FAILED: %s", vif.cycle, msg);
      model.errors++;
    end
  endfunction

  // Reset changes just after a rising edge, so the clients see it at the next falling edge.
  // Commands queued between the two calls meet the first cycle after reset.
  task automatic reset_begin();
    @(posedge clk);
    #1;
    vif.rst_n = 1'b0;
    clear_all();
  endtask

  task automatic reset_end(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
    vif.rst_n = 1'b1;
    release_cycle = vif.cycle + 1;
  endtask

  task automatic wait_idle(output bit ok);
    int unsigned start = vif.cycle;
    ok = 1'b0;
    while (vif.cycle - start < IDLE_TIMEOUT) begin
      @(posedge clk);
      if (all_idle()) begin
        ok = 1'b1;
        break;
      end
    end
    check(ok, "clients did not finish in time");
    repeat (50) @(posedge clk);
    for (int i = 0; i < IDS; i++) begin
      check(model.rd_q[i].size() == 0 && model.b_q[i].size() == 0, $sformatf(
            "ID %0d has transactions left after the test", i));
    end
    check(model.aw_q.size() == 0 && model.w_q.size() == 0, "write bursts left after the test");
  endtask

  task automatic start_test(string name);
    $display("[%0d] TEST %s", vif.cycle, name);
    errors_at_start = errors_total();
  endtask

  task automatic end_test(string name);
    int unsigned read_bursts = 0;
    int unsigned write_bursts = 0;
    // Every stream's first command was queued in reset
    foreach (rd[r]) begin
      if (rd[r].finished.size() != 0) begin
        check(rd[r].finished[0].accept_cycle == release_cycle, $sformatf(
              "read %0d not accepted in the first cycle after reset", r));
      end
    end
    foreach (wr[w]) begin
      if (wr[w].finished.size() != 0) begin
        check(wr[w].finished[0].accept_cycle == release_cycle, $sformatf(
              "write %0d not accepted in the first cycle after reset", w));
      end
    end
    for (int i = 0; i < IDS; i++) begin
      read_bursts += model.ar_log[i].size();
      write_bursts += model.aw_log[i].size();
    end
    $display("[%0d]   %0d read bursts, %0d write bursts, at most %0d reads outstanding", vif.cycle,
             read_bursts, write_bursts, model.reads_outstanding_max);
    if (errors_total() == errors_at_start) begin
      passed++;
      $display("[%0d] PASS %s", vif.cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", vif.cycle, name);
    end
  endtask

  // Every command finished, without error unless listed as failing
  function automatic void check_all_clean();
    foreach (rd[r]) begin
      foreach (rd[r].finished[i]) begin
        rd_cmd_t c = rd[r].finished[i];
        if (c.abort_after < 0 && !c.aborted) begin
          check(!c.err, $sformatf("read %0d at %h ended with err", r, c.addr));
          check(c.beats == beats_of(c.addr, c.bytes), $sformatf(
                "read %0d at %h delivered %0d beats", r, c.addr, c.beats));
        end
      end
    end
    foreach (wr[w]) begin
      foreach (wr[w].finished[i]) begin
        if (wr[w].finished[i].abort_after < 0 && !wr[w].finished[i].aborted) begin
          check(!wr[w].finished[i].err, $sformatf(
                "write %0d at %h ended with err", w, wr[w].finished[i].addr));
        end
      end
    end
  endfunction

  // Greedy split at 16 beats and at 4 KB boundaries
  function automatic void expected_bursts(int unsigned addr, int unsigned bytes,
                                          ref int unsigned addrs[$], ref int unsigned lens[$]);
    int unsigned word = addr - (addr % WORD_BYTES);
    int unsigned beats = beats_of(addr, bytes);
    while (beats != 0) begin
      int unsigned to_page = (PAGE_BYTES - (word % PAGE_BYTES)) / WORD_BYTES;
      int unsigned n = beats;
      if (n > 16) n = 16;
      if (n > to_page) n = to_page;
      addrs.push_back(word);
      lens.push_back(n);
      word += n * WORD_BYTES;
      beats -= n;
    end
  endfunction

  function automatic void check_log(string channel, burst_t log[$], int unsigned addrs[$],
                                    int unsigned lens[$]);
    check(log.size() == addrs.size(), $sformatf(
          "%s: %0d bursts, expected %0d", channel, log.size(), addrs.size()));
    foreach (log[i]) begin
      if (i < addrs.size()) begin
        if (log[i].addr != addrs[i] || log[i].beats != lens[i]) begin
          check(0, $sformatf(
                "%s burst %0d at %h of %0d beats, expected %h of %0d",
                channel,
                i,
                log[i].addr,
                log[i].beats,
                addrs[i],
                lens[i]
                ));
          break;
        end
      end
    end
  endfunction

  // TESTS
  task automatic test_basic();
    bit ok;
    start_test("basic");
    reset_begin();
    model.set_fast();
    set_clients(100, 0);
    foreach (rd[r]) begin
      void'(rd[r].add(rd_base(r), 64));
      void'(rd[r].add(rd_base(r) + 3, 13));
      void'(rd[r].add(rd_base(r) + 7, 1));
      void'(rd[r].add(rd_base(r) + 5, 200));
    end
    foreach (wr[w]) begin
      void'(wr[w].add(wr_base(w), 64));
      void'(wr[w].add(wr_base(w) + 259, 13));
      void'(wr[w].add(wr_base(w) + 519, 1));
      void'(wr[w].add(wr_base(w) + 1029, 200));
    end
    reset_end(3);
    wait_idle(ok);
    check_all_clean();
    foreach (rd[r]) begin
      check(rd[r].finished.size() == 4, "read commands missing");
      if (rd[r].finished.size() != 0) begin
        check(rd[r].finished[0].accept_cycle == release_cycle, $sformatf(
              "read %0d not accepted in the first cycle after reset", r));
      end
    end
    foreach (wr[w]) begin
      check(wr[w].finished.size() == 4, "write commands missing");
      if (wr[w].finished.size() != 0) begin
        check(wr[w].finished[0].accept_cycle == release_cycle, $sformatf(
              "write %0d not accepted in the first cycle after reset", w));
      end
    end
    end_test("basic");
  endtask

  task automatic test_split_4k();
    bit ok;
    int unsigned rd_addrs[RD_STREAMS][$];
    int unsigned rd_lens[RD_STREAMS][$];
    int unsigned wr_addrs[WR_STREAMS][$];
    int unsigned wr_lens[WR_STREAMS][$];
    start_test("split_4k");
    reset_begin();
    model.set_random();
    set_clients(80, 2);
    // Every command starts 8 bytes before a 4 KB boundary
    for (int unsigned n = 1; n <= 300; n++) begin
      int unsigned s = n % RD_STREAMS;
      int unsigned ra = rd_base(s) + n * 2 * PAGE_BYTES + PAGE_BYTES - 8;
      int unsigned wa = wr_base(s) + n * 2 * PAGE_BYTES + PAGE_BYTES - 8;
      void'(rd[s].add(ra, n));
      void'(wr[s].add(wa, n));
      expected_bursts(ra, n, rd_addrs[s], rd_lens[s]);
      expected_bursts(wa, n, wr_addrs[s], wr_lens[s]);
    end
    reset_end(2);
    wait_idle(ok);
    check_all_clean();
    for (int unsigned s = 0; s < RD_STREAMS; s++) begin
      check(rd[s].finished.size() == 100, "read commands missing");
      check(wr[s].finished.size() == 100, "write commands missing");
      check_log($sformatf("AR %0d", s), model.ar_log[RD_ID[s]], rd_addrs[s], rd_lens[s]);
      check_log($sformatf("AW %0d", s), model.aw_log[WR_ID[s]], wr_addrs[s], wr_lens[s]);
    end
    end_test("split_4k");
  endtask

  task automatic test_outstanding();
    bit ok;
    int unsigned before_first;
    start_test("eight_outstanding");
    reset_begin();
    // Slow R channel: nothing returns for 300 cycles after each address
    model.set_fast();
    model.rd_latency_min = 300;
    model.rd_latency_max = 300;
    set_clients(100, 0);
    void'(rd[0].add(rd_base(0), 1024));
    void'(rd[1].add(rd_base(1), 1024));
    void'(rd[2].add(rd_base(2), 256));
    reset_end(2);
    wait_idle(ok);
    check_all_clean();
    foreach (rd[r]) check(rd[r].finished.size() == 1, "read command missing");
    before_first = 0;
    foreach (model.ar_log_cycle[i]) begin
      if (model.ar_log_cycle[i] < model.first_rlast_cycle) before_first++;
    end
    // All three streams ask at once, so round robin serves each within the first three
    check(
        model.ar_log_cycle.size() >= 3 && model.ar_log[RD_ID[0]].size() != 0 &&
          model.ar_log[RD_ID[1]].size() != 0 && model.ar_log[RD_ID[2]].size() != 0 &&
          model.ar_log[RD_ID[0]][0].accept_cycle <= model.ar_log_cycle[2] &&
          model.ar_log[RD_ID[1]][0].accept_cycle <= model.ar_log_cycle[2] &&
          model.ar_log[RD_ID[2]][0].accept_cycle <= model.ar_log_cycle[2],
        "the first three read bursts do not serve all three streams");
    check(model.ar_log_cycle.size() == 18, $sformatf(
          "%0d read bursts, expected 18", model.ar_log_cycle.size()));
    check(model.reads_outstanding_max == READS_OUTSTANDING, $sformatf(
          "%0d reads outstanding at most", model.reads_outstanding_max));
    check(before_first == READS_OUTSTANDING, $sformatf(
          "%0d read bursts issued before the first RLAST", before_first));
    check(
        model.ar_log_cycle.size() > READS_OUTSTANDING &&
          model.ar_log_cycle[READS_OUTSTANDING] >= model.first_rlast_cycle,
        "the ninth read burst did not wait");
    end_test("eight_outstanding");
  endtask

  // Random traffic on every stream. Slow clients fill the read buffers and starve the write
  // buffers, and a slow memory keeps every channel backed up.
  task automatic test_random(string name, int unsigned commands, int unsigned client_pct,
                             bit slow_memory);
    bit ok;
    start_test(name);
    reset_begin();
    model.set_random();
    if (slow_memory) begin
      model.ar_ready_pct = 10;
      model.aw_ready_pct = 10;
      model.w_ready_pct = 20;
      model.r_valid_pct = 20;
      model.b_valid_pct = 10;
      model.rd_latency_max = 80;
    end
    set_clients(client_pct, 6);
    for (int unsigned i = 0; i < commands; i++) begin
      foreach (rd[r]) begin
        int unsigned bytes = percent(10) ? $urandom_range(5000, 1) : $urandom_range(600, 1);
        void'(rd[r].add(rd_base(r) + $urandom_range(32'h7_FFFF, 0), bytes));
      end
      foreach (wr[w]) begin
        int unsigned bytes = percent(10) ? $urandom_range(5000, 1) : $urandom_range(600, 1);
        void'(wr[w].add(wr_base(w) + 64 + $urandom_range(32'h7_FFFF, 0), bytes));
      end
    end
    reset_end(2);
    wait_idle(ok);
    check_all_clean();
    foreach (rd[r]) check(rd[r].finished.size() == commands, "read commands missing");
    foreach (wr[w]) check(wr[w].finished.size() == commands, "write commands missing");
    end_test(name);
  endtask

  // One long LLR read and one long soft-buffer write at once, on a memory of fixed latency
  task automatic test_stream_rate();
    bit ok;
    rd_cmd_t reading;
    wr_cmd_t writing;
    real read_rate;
    real write_rate;
    start_test("stream_rate");
    reset_begin();
    model.set_fast();
    model.set_latency(20, 20);
    set_clients(100, 0);
    reading = rd[0].add(rd_base(0), 36864);
    writing = wr[0].add(wr_base(0), 18528);
    reset_end(2);
    wait_idle(ok);
    check_all_clean();
    read_rate = real'(beats_of(reading.addr, reading.bytes)) /
        real'(reading.done_cycle - reading.accept_cycle);
    write_rate = real'(beats_of(writing.addr, writing.bytes)) /
        real'(writing.done_cycle - writing.accept_cycle);
    $display("[%0d]   read %0.3f beats per cycle, write %0.3f beats per cycle", vif.cycle,
             read_rate, write_rate);
    check(read_rate >= 0.95 && write_rate >= 0.95, "a stream runs below 0.95 beats per cycle");
    end_test("stream_rate");
  endtask

  // Returns how many bursts of an ID were accepted after a cycle
  function automatic int unsigned bursts_after(burst_t log[$], int unsigned cycle);
    int unsigned n = 0;
    foreach (log[i]) if (log[i].accept_cycle > cycle) n++;
    return n;
  endfunction

  task automatic test_read_error();
    bit ok;
    rd_cmd_t failing0;
    rd_cmd_t failing2;
    rd_cmd_t after0;
    start_test("read_error");
    reset_begin();
    model.set_random();
    set_clients(80, 3);
    failing0 = rd[0].add(rd_base(0) + 8, 4096);
    after0   = rd[0].add(rd_base(0) + 3, 300);
    failing2 = rd[2].add(rd_base(2), 400);
    void'(rd[2].add(rd_base(2) + 1000, 77));
    for (int i = 0; i < 3; i++) begin
      void'(rd[1].add(rd_base(1) + 4000 * i, 1000));
      foreach (wr[w]) void'(wr[w].add(wr_base(w) + 4000 * i + 8, 900));
    end
    reset_end(2);
    // SLVERR in the middle of the third burst of stream 0, DECERR on beat 5 of stream 2
    model.r_err_beat[RD_ID[0]] = 37;
    model.r_err_resp[RD_ID[0]] = RESP_SLVERR;
    model.r_err_beat[RD_ID[2]] = 5;
    model.r_err_resp[RD_ID[2]] = RESP_DECERR;
    wait_idle(ok);
    check(failing0.finished && failing0.err, "stream 0 did not end with err");
    check(failing0.beats <= 37, $sformatf("stream 0 delivered %0d beats", failing0.beats));
    check(failing2.finished && failing2.err, "stream 2 did not end with err");
    check(failing2.beats <= 5, $sformatf("stream 2 delivered %0d beats", failing2.beats));
    check(bursts_after(model.ar_log[RD_ID[0]], model.r_err_cycle[RD_ID[0]] + 1) <= 1 + bursts_after(
          model.ar_log[RD_ID[0]], failing0.done_cycle), "stream 0 kept issuing after the error");
    check(bursts_after(model.ar_log[RD_ID[2]], model.r_err_cycle[RD_ID[2]] + 1) <= 1 + bursts_after(
          model.ar_log[RD_ID[2]], failing2.done_cycle), "stream 2 kept issuing after the error");
    check(after0.finished && !after0.err && after0.beats == beats_of(after0.addr, after0.bytes),
          "stream 0 did not recover");
    foreach (rd[r]) begin
      foreach (rd[r].finished[i]) begin
        rd_cmd_t c = rd[r].finished[i];
        if (c != failing0 && c != failing2) begin
          check(!c.err && c.beats == beats_of(c.addr, c.bytes), $sformatf(
                "read %0d at %h disturbed", r, c.addr));
        end
      end
    end
    foreach (wr[w]) begin
      check(wr[w].finished.size() == 3, "write commands missing");
      foreach (wr[w].finished[i]) check(!wr[w].finished[i].err, "write disturbed");
    end
    end_test("read_error");
  endtask

  task automatic test_write_error();
    bit ok;
    wr_cmd_t failing0;
    wr_cmd_t failing1;
    wr_cmd_t after0;
    wr_cmd_t after1;
    start_test("write_error");
    reset_begin();
    model.set_random();
    set_clients(80, 3);
    failing0 = wr[0].add(wr_base(0) + 8, 3000);
    after0   = wr[0].add(wr_base(0) + 5003, 700);
    failing1 = wr[1].add(wr_base(1) + 16, 200);
    after1   = wr[1].add(wr_base(1) + 4001, 150);
    for (int i = 0; i < 3; i++) begin
      void'(wr[2].add(wr_base(2) + 4000 * i + 8, 900));
      foreach (rd[r]) void'(rd[r].add(rd_base(r) + 4000 * i + 1, 1000));
    end
    reset_end(2);
    // SLVERR on the second response of stream 0, DECERR on the first of stream 1
    model.b_err_index[WR_ID[0]] = 1;
    model.b_err_resp[WR_ID[0]]  = RESP_SLVERR;
    model.b_err_index[WR_ID[1]] = 0;
    model.b_err_resp[WR_ID[1]]  = RESP_DECERR;
    wait_idle(ok);
    check(failing0.finished && failing0.err, "stream 0 did not end with err");
    check(failing1.finished && failing1.err, "stream 1 did not end with err");
    check(bursts_after(model.aw_log[WR_ID[0]], model.b_err_cycle[WR_ID[0]] + 1) <= 1 + bursts_after(
          model.aw_log[WR_ID[0]], failing0.done_cycle), "stream 0 kept issuing after the error");
    check(bursts_after(model.aw_log[WR_ID[1]], model.b_err_cycle[WR_ID[1]] + 1) <= 1 + bursts_after(
          model.aw_log[WR_ID[1]], failing1.done_cycle), "stream 1 kept issuing after the error");
    check(failing0.done_cycle > model.b_err_cycle[WR_ID[0]], "stream 0 done before its error");
    check(after0.finished && !after0.err, "stream 0 did not recover");
    check(after1.finished && !after1.err, "stream 1 did not recover");
    check(wr[2].finished.size() == 3, "stream 2 commands missing");
    foreach (wr[2].finished[i]) check(!wr[2].finished[i].err, "stream 2 disturbed");
    foreach (rd[r]) begin
      check(rd[r].finished.size() == 3, "read commands missing");
      foreach (rd[r].finished[i]) begin
        rd_cmd_t c = rd[r].finished[i];
        check(!c.err && c.beats == beats_of(c.addr, c.bytes), "read disturbed");
      end
    end
    end_test("write_error");
  endtask

  task automatic test_abort();
    bit ok;
    rd_cmd_t aborted_rd[2];
    wr_cmd_t aborted_wr[2];
    start_test("abort");
    reset_begin();
    model.set_random();
    set_clients(80, 3);
    aborted_rd[0] = rd[0].add(rd_base(0) + 24, 3000, 0);
    aborted_rd[1] = rd[1].add(rd_base(1) + 5, 2000, 20);
    aborted_wr[0] = wr[1].add(wr_base(1) + 8, 2000, 10);
    aborted_wr[1] = wr[2].add(wr_base(2) + 3, 3000, 40);
    foreach (rd[r]) void'(rd[r].add(rd_base(r) + 9000, 500));
    foreach (wr[w]) void'(wr[w].add(wr_base(w) + 9000, 500));
    reset_end(2);
    wait_idle(ok);
    check_all_clean();
    foreach (aborted_rd[i]) begin
      check(aborted_rd[i].finished && !aborted_rd[i].err, "aborted read reported err");
      check(aborted_rd[i].beats <= aborted_rd[i].abort_after + 1, $sformatf(
            "aborted read delivered %0d beats", aborted_rd[i].beats));
    end
    foreach (aborted_wr[i]) begin
      check(aborted_wr[i].finished && !aborted_wr[i].err, "aborted write reported err");
    end
    foreach (rd[r]) check(rd[r].finished.size() == (r == 2 ? 1 : 2), "read commands missing");
    foreach (wr[w]) check(wr[w].finished.size() == (w == 0 ? 1 : 2), "write commands missing");
    end_test("abort");
  endtask

  // One read stream alone keeps eight bursts open
  task automatic test_one_stream(int unsigned r);
    bit ok;
    int unsigned before_first;
    start_test($sformatf("one_stream_%0d", r));
    reset_begin();
    model.set_fast();
    model.rd_latency_min = 300;
    model.rd_latency_max = 300;
    set_clients(100, 0);
    void'(rd[r].add(rd_base(r), 4096));
    reset_end(2);
    wait_idle(ok);
    check_all_clean();
    before_first = 0;
    foreach (model.ar_log_cycle[i]) begin
      if (model.ar_log_cycle[i] < model.first_rlast_cycle) before_first++;
    end
    check(model.reads_outstanding_max == READS_OUTSTANDING, $sformatf(
          "%0d reads outstanding at most", model.reads_outstanding_max));
    check(before_first == READS_OUTSTANDING, $sformatf(
          "%0d read bursts issued before the first RLAST", before_first));
    end_test($sformatf("one_stream_%0d", r));
  endtask

  // Back-to-back commands on each stream alone: the latency of a command is hidden behind the
  // beats of the one before, which are more than the latency, except on the 16-beat encoder
  // read, which has one burst open
  task automatic test_pipelined();
    bit ok;
    rd_cmd_t reads[4];
    wr_cmd_t writes[4];
    start_test("pipelined");
    for (int unsigned phase = 0; phase < RD_STREAMS + WR_STREAMS; phase++) begin
      int unsigned r = phase;
      int unsigned w = phase - RD_STREAMS;
      reset_begin();
      model.set_fast();
      model.set_latency(64, 64);
      set_clients(100, 0);
      for (int unsigned i = 0; i < 4; i++) begin
        if (phase < RD_STREAMS) begin
          reads[i] = rd[r].add(rd_base(r) + 5000 * i + 3 * i, 1300 + 97 * i);
        end else begin
          writes[i] = wr[w].add(wr_base(w) + 5000 * i + 5 * i, 1300 + 89 * i);
        end
      end
      reset_end(2);
      wait_idle(ok);
      check_all_clean();
      for (int unsigned i = 1; i < 4; i++) begin
        if (phase < RD_STREAMS) begin
          int unsigned beats = beats_of(reads[i].addr, reads[i].bytes);
          check(reads[i].accept_cycle < reads[i-1].done_cycle, $sformatf(
                "read %0d command %0d accepted after the done before it", r, i));
          check(r == 2 || reads[i].done_cycle - reads[i-1].done_cycle <= beats + 4, $sformatf(
                "read %0d command %0d of %0d beats done %0d cycles after the one before", r, i,
                beats, reads[i].done_cycle - reads[i-1].done_cycle));
        end else begin
          int unsigned beats = beats_of(writes[i].addr, writes[i].bytes);
          check(writes[i].accept_cycle < writes[i-1].done_cycle, $sformatf(
                "write %0d command %0d accepted after the done before it", w, i));
          check(writes[i].done_cycle - writes[i-1].done_cycle <= beats + 4, $sformatf(
                "write %0d command %0d of %0d beats done %0d cycles after the one before", w, i,
                beats, writes[i].done_cycle - writes[i-1].done_cycle));
        end
      end
      if (phase < RD_STREAMS) begin
        check(rd[r].overlaps == 3, $sformatf("read %0d held two commands %0d times", r,
                                             rd[r].overlaps));
      end else begin
        check(wr[w].overlaps == 3, $sformatf("write %0d held two commands %0d times", w,
                                             wr[w].overlaps));
      end
    end
    end_test("pipelined");
  endtask

  // An error response ends only the command that it answers, the first or the second of two held
  task automatic test_pipelined_error();
    bit ok;
    rd_cmd_t rd_first[2];
    rd_cmd_t rd_second[2];
    wr_cmd_t wr_first[2];
    wr_cmd_t wr_second[2];
    start_test("pipelined_error");
    reset_begin();
    model.set_fast();
    model.set_latency(64, 64);
    set_clients(100, 0);
    for (int i = 0; i < 2; i++) begin
      rd_first[i]  = rd[i].add(rd_base(i) + 8, 800);
      rd_second[i] = rd[i].add(rd_base(i) + 9000, 800);
      void'(rd[i].add(rd_base(i) + 20000, 300));
      wr_first[i]  = wr[i].add(wr_base(i) + 8, 800);
      wr_second[i] = wr[i].add(wr_base(i) + 9000, 800);
      void'(wr[i].add(wr_base(i) + 20000, 300));
    end
    reset_end(2);
    // Stream 0 fails in its first command, stream 1 in its second (the first has 100 beats in
    // seven bursts)
    model.r_err_beat[RD_ID[0]]  = 37;
    model.r_err_resp[RD_ID[0]]  = RESP_SLVERR;
    model.r_err_beat[RD_ID[1]]  = 105;
    model.r_err_resp[RD_ID[1]]  = RESP_DECERR;
    model.b_err_index[WR_ID[0]] = 1;
    model.b_err_resp[WR_ID[0]]  = RESP_SLVERR;
    model.b_err_index[WR_ID[1]] = 8;
    model.b_err_resp[WR_ID[1]]  = RESP_DECERR;
    wait_idle(ok);
    for (int i = 0; i < 2; i++) begin
      check(rd[i].overlaps != 0, $sformatf("read %0d never held two commands", i));
      check(wr[i].overlaps != 0, $sformatf("write %0d never held two commands", i));
      check(rd[i].finished.size() == 3 && wr[i].finished.size() == 3, "commands missing");
      if (rd[i].finished.size() == 3 && wr[i].finished.size() == 3) begin
        check(rd[i].finished[2].beats == beats_of(rd[i].finished[2].addr, rd[i].finished[2].bytes)
              && !rd[i].finished[2].err, $sformatf("read %0d did not recover", i));
        check(wr[i].finished[2].finished && !wr[i].finished[2].err, $sformatf(
              "write %0d did not recover", i));
      end
    end
    check(rd_first[0].err && !rd_second[0].err, "read 0: the error ended the wrong command");
    check(rd_first[0].beats <= 37, $sformatf("read 0 delivered %0d beats", rd_first[0].beats));
    check(rd_second[0].beats == 100, "read 0: the second command lost beats");
    check(!rd_first[1].err && rd_second[1].err, "read 1: the error ended the wrong command");
    check(rd_first[1].beats == 100, "read 1: the first command lost beats");
    check(rd_second[1].beats <= 5, $sformatf("read 1 delivered %0d beats of the failing command",
                                             rd_second[1].beats));
    check(wr_first[0].err && !wr_second[0].err, "write 0: the error ended the wrong command");
    check(!wr_first[1].err && wr_second[1].err, "write 1: the error ended the wrong command");
    end_test("pipelined_error");
  endtask

  // An abort ends both commands held, and a command after them runs clean
  task automatic test_pipelined_abort();
    bit ok;
    rd_cmd_t rd_pair[2];
    wr_cmd_t wr_pair[2];
    start_test("pipelined_abort");
    reset_begin();
    model.set_fast();
    model.set_latency(64, 64);
    set_clients(100, 0);
    rd_pair[0] = rd[0].add(rd_base(0) + 16, 400, 40);
    rd_pair[1] = rd[0].add(rd_base(0) + 9000, 2000);
    void'(rd[0].add(rd_base(0) + 20000, 300));
    wr_pair[0] = wr[0].add(wr_base(0) + 16, 400);
    wr_pair[1] = wr[0].add(wr_base(0) + 9000, 2000, 10);
    void'(wr[0].add(wr_base(0) + 20000, 300));
    reset_end(2);
    wait_idle(ok);
    check(rd[0].overlaps != 0 && wr[0].overlaps != 0, "no stream held two commands");
    check(rd[0].finished.size() == 3 && wr[0].finished.size() == 3, "commands missing");
    foreach (rd_pair[i]) check(rd_pair[i].finished && !rd_pair[i].err, "aborted read with err");
    foreach (wr_pair[i]) check(wr_pair[i].finished && !wr_pair[i].err, "aborted write with err");
    check(rd_pair[0].beats <= 41, $sformatf("aborted read delivered %0d beats",
                                            rd_pair[0].beats));
    check(rd_pair[1].aborted && rd_pair[1].beats == 0, "the second read was not aborted");
    check(wr_pair[0].aborted, "the first write was not held at the abort");
    check_all_clean();
    end_test("pipelined_abort");
  endtask

  task automatic test_reset(int unsigned reset_cycles, bit stall_w);
    bit ok;
    start_test($sformatf("reset_hold_%0d", reset_cycles));
    reset_begin();
    model.set_random();
    set_clients(70, 2);
    for (int i = 0; i < 6; i++) begin
      foreach (rd[r]) void'(rd[r].add(rd_base(r) + $urandom_range(32'hF_FFFF, 0), 700));
      foreach (wr[w]) void'(wr[w].add(wr_base(w) + 64 + $urandom_range(32'hF_FFFF, 0), 700));
    end
    reset_end(2);
    repeat (700) @(posedge clk);

    // Channels are stalled first, so their VALIDs are high when the reset comes. A stalled W
    // channel also stops write addresses, because their data never leaves the buffers.
    model.ar_ready_pct = 0;
    if (stall_w) begin
      model.w_ready_pct = 0;
    end else begin
      model.aw_ready_pct = 0;
    end
    for (int unsigned i = 0; i < 400; i++) begin
      @(posedge clk);
      #1;
      if (i >= 20 && vif.arvalid && (stall_w ? vif.wvalid : vif.awvalid)) break;
    end
    check(!all_idle(), "traffic finished before the reset");
    check(model.reads_outstanding != 0, "no read outstanding at the reset");
    check(vif.arvalid && (stall_w ? vif.wvalid : vif.awvalid), $sformatf(
          "a stalled channel idle at the reset (AR %0d AW %0d W %0d)",
          vif.arvalid,
          vif.awvalid,
          vif.wvalid
          ));

    // Reset in mid-traffic, then new commands in the first cycle after it
    reset_begin();
    model.set_random();
    foreach (rd[r]) void'(rd[r].add(rd_base(r) + 8 * r + 1, 900));
    foreach (wr[w]) void'(wr[w].add(wr_base(w) + 32'h20_0000 + 3 * w, 900));
    reset_end(reset_cycles);
    wait_idle(ok);
    check_all_clean();
    foreach (rd[r]) begin
      check(rd[r].finished.size() == 1, "read command after reset missing");
      if (rd[r].finished.size() != 0) begin
        check(rd[r].finished[0].accept_cycle == release_cycle, $sformatf(
              "read %0d not accepted in the first cycle after reset", r));
      end
    end
    foreach (wr[w]) begin
      check(wr[w].finished.size() == 1, "write command after reset missing");
      if (wr[w].finished.size() != 0) begin
        check(wr[w].finished[0].accept_cycle == release_cycle, $sformatf(
              "write %0d not accepted in the first cycle after reset", w));
      end
    end
    end_test($sformatf("reset_hold_%0d", reset_cycles));
  endtask

  // Whether an error response answered one of the command's bursts while it was held, from the
  // model's log, because a later command may cover the same addresses
  function automatic bit answered_with_error(int unsigned err_addrs[$], int unsigned err_at[$],
                                             int unsigned addr, int unsigned bytes,
                                             int unsigned accept_cycle, int unsigned done_cycle);
    foreach (err_addrs[i]) begin
      if (in_command(err_addrs[i], addr, bytes) && err_at[i] >= accept_cycle &&
          err_at[i] <= done_cycle) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Every command ended with err exactly when an error response answered one of its bursts,
  // and every command that was neither aborted nor failed moved all its beats
  function automatic void check_errors_own();
    foreach (rd[r]) begin
      foreach (rd[r].finished[i]) begin
        rd_cmd_t c = rd[r].finished[i];
        bit hit = answered_with_error(model.r_err_addr[RD_ID[r]], model.r_err_at[RD_ID[r]],
                                      c.addr, c.bytes, c.accept_cycle, c.done_cycle);
        check(c.err == hit, $sformatf("read %0d at %h ended with err %0d, error response %0d", r,
                                      c.addr, c.err, hit));
        if (!hit && !c.aborted) begin
          check(c.beats == beats_of(c.addr, c.bytes), $sformatf(
                "read %0d at %h delivered %0d beats", r, c.addr, c.beats));
        end
      end
    end
    foreach (wr[w]) begin
      foreach (wr[w].finished[i]) begin
        wr_cmd_t c = wr[w].finished[i];
        bit hit = answered_with_error(model.b_err_addr[WR_ID[w]], model.b_err_at[WR_ID[w]],
                                      c.addr, c.bytes, c.accept_cycle, c.done_cycle);
        check(c.err == hit, $sformatf("write %0d at %h ended with err %0d, error response %0d", w,
                                      c.addr, c.err, hit));
      end
    end
  endfunction

  // Arms the next error response of every ID some beats or responses after the last one
  task automatic rearm_errors(int unsigned r_gap_max, int unsigned b_gap_max);
    while (rearm) begin
      @(posedge clk);
      foreach (RD_ID[r]) begin
        if (model.r_err_beat[RD_ID[r]] < int'(model.r_beats[RD_ID[r]])) begin
          model.r_err_beat[RD_ID[r]] = int'(model.r_beats[RD_ID[r]] + $urandom_range(r_gap_max, 1));
          model.r_err_resp[RD_ID[r]] = percent(50) ? RESP_SLVERR : RESP_DECERR;
        end
      end
      foreach (WR_ID[w]) begin
        if (model.b_err_index[WR_ID[w]] < int'(model.b_count[WR_ID[w]])) begin
          model.b_err_index[WR_ID[w]] = int'(model.b_count[WR_ID[w]] +
                                             $urandom_range(b_gap_max, 1));
          model.b_err_resp[WR_ID[w]] = percent(50) ? RESP_SLVERR : RESP_DECERR;
        end
      end
    end
  endtask

  // Random pipelined traffic with error responses on every ID and aborts, some of them in the
  // cycle the next command is accepted
  task automatic test_random_faults(string name, int unsigned commands);
    bit ok;
    int unsigned overlaps = 0;
    int unsigned aborts = 0;
    int unsigned responses = 0;  // error responses
    start_test(name);
    reset_begin();
    model.set_random();
    set_clients(60, 4);
    for (int unsigned i = 0; i < commands; i++) begin
      foreach (rd[r]) begin
        int unsigned bytes = percent(10) ? $urandom_range(5000, 1) : $urandom_range(900, 1);
        rd_cmd_t c = rd[r].add(rd_base(r) + $urandom_range(32'h7_FFFF, 0), bytes);
        if (percent(8)) c.abort_after = $urandom_range(beats_of(c.addr, bytes), 0);
        c.abort_at_next = percent(8);
      end
      foreach (wr[w]) begin
        int unsigned bytes = percent(10) ? $urandom_range(5000, 1) : $urandom_range(900, 1);
        wr_cmd_t c = wr[w].add(wr_base(w) + 64 + $urandom_range(32'h7_FFFF, 0), bytes);
        if (percent(8)) c.abort_after = $urandom_range(beats_of(c.addr, bytes), 0);
        c.abort_at_next = percent(8);
      end
    end
    reset_end(2);
    // The loop ends on a flag, because a disable fork changed the random sequence of every
    // earlier test in this simulator
    rearm = 1'b1;
    fork
      rearm_errors(600, 40);
    join_none
    wait_idle(ok);
    rearm = 1'b0;
    check_errors_own();
    foreach (rd[r]) begin
      check(rd[r].finished.size() == commands, "read commands missing");
      overlaps += rd[r].overlaps;
      responses += model.r_err_addr[RD_ID[r]].size();
      foreach (rd[r].finished[i]) aborts += rd[r].finished[i].aborted;
    end
    foreach (wr[w]) begin
      check(wr[w].finished.size() == commands, "write commands missing");
      overlaps += wr[w].overlaps;
      responses += model.b_err_addr[WR_ID[w]].size();
      foreach (wr[w].finished[i]) aborts += wr[w].finished[i].aborted;
    end
    check(model.reads_outstanding_max <= READS_OUTSTANDING, $sformatf(
          "%0d reads outstanding", model.reads_outstanding_max));
    $display("[%0d]   %0d commands taken with another held, %0d aborted, %0d error responses",
             vif.cycle, overlaps, aborts, responses);
    end_test(name);
  endtask

  // Errors at the boundary of two held commands with a slow client, so the beats of one read
  // command wait in the buffer while the other one ends: the error on the last beat or response
  // of the first command and on the first beat of the second
  task automatic test_error_at_boundary();
    bit ok;
    rd_cmd_t rd_first[2];
    rd_cmd_t rd_second[2];
    wr_cmd_t wr_first;
    wr_cmd_t wr_second;
    start_test("error_at_boundary");
    reset_begin();
    model.set_fast();
    model.set_latency(30, 30);
    set_clients(25, 0);
    for (int i = 0; i < 2; i++) begin
      rd_first[i]  = rd[i].add(rd_base(i) + 8, 800);
      rd_second[i] = rd[i].add(rd_base(i) + 9000, 800);
      void'(rd[i].add(rd_base(i) + 20000, 300));
    end
    wr_first  = wr[0].add(wr_base(0) + 8, 800);
    wr_second = wr[0].add(wr_base(0) + 9000, 800);
    void'(wr[0].add(wr_base(0) + 20000, 300));
    reset_end(2);
    // Each first command has 100 beats in seven bursts
    model.r_err_beat[RD_ID[0]]  = 99;
    model.r_err_resp[RD_ID[0]]  = RESP_SLVERR;
    model.r_err_beat[RD_ID[1]]  = 100;
    model.r_err_resp[RD_ID[1]]  = RESP_DECERR;
    model.b_err_index[WR_ID[0]] = 6;
    model.b_err_resp[WR_ID[0]]  = RESP_SLVERR;
    wait_idle(ok);
    check_errors_own();
    for (int i = 0; i < 2; i++) begin
      check(rd[i].overlaps != 0, $sformatf("read %0d never held two commands", i));
      check(rd[i].finished.size() == 3, "read commands missing");
    end
    check(wr[0].overlaps != 0 && wr[0].finished.size() == 3, "write commands missing");
    check(rd_first[0].err && !rd_second[0].err && rd_second[0].beats == 100,
          "read 0: the error on the last beat of the first command reached the second");
    check(!rd_first[1].err && rd_first[1].beats == 100 && rd_second[1].err &&
          rd_second[1].beats == 0,
          "read 1: the error on the first beat of the second command reached the first");
    check(wr_first.err && !wr_second.err, "write 0: the error ended the wrong command");

    // The other command was held when each error came
    check(rd_second[0].accept_cycle < model.r_err_cycle[RD_ID[0]] &&
          model.r_err_cycle[RD_ID[1]] < rd_first[1].done_cycle &&
          wr_second.accept_cycle < model.b_err_cycle[WR_ID[0]],
          "an error came with one command held");
    end_test("error_at_boundary");
  endtask

  // Write responses held back and then returned back to back, so an error on the first response
  // of the second command comes in the cycle after the last response of the first one, which is
  // still held
  task automatic test_write_error_at_boundary();
    bit ok;
    wr_cmd_t first;
    wr_cmd_t second;
    start_test("write_error_at_boundary");
    reset_begin();
    model.set_fast();
    model.b_valid_pct = 0;
    set_clients(100, 0);
    first  = wr[1].add(wr_base(1) + 8, 800);
    second = wr[1].add(wr_base(1) + 3 * PAGE_BYTES - 8, 800);
    void'(wr[1].add(wr_base(1) + 20000, 300));
    reset_end(2);
    // Seven bursts of the first command, then a one-beat burst of the second
    model.b_err_index[WR_ID[1]] = 7;
    model.b_err_resp[WR_ID[1]]  = RESP_DECERR;
    for (int unsigned i = 0; i < 5000 && model.b_count[WR_ID[1]] < 8; i++) @(posedge clk);
    check(model.b_count[WR_ID[1]] >= 8, "the second command's first burst was not written");
    model.b_valid_pct = 100;
    wait_idle(ok);
    check_errors_own();
    check(wr[1].overlaps != 0 && wr[1].finished.size() == 3, "write commands missing");
    check(!first.err && second.err, "the error on the second command reached the first");
    check(model.b_err_cycle[WR_ID[1]] < first.done_cycle,
          "the error came after the first command had ended");
    end_test("write_error_at_boundary");
  endtask

  // An abort in the cycle the second command is accepted ends only the first
  task automatic test_abort_at_accept();
    bit ok;
    rd_cmd_t rd_pair[RD_STREAMS][2];
    wr_cmd_t wr_pair[WR_STREAMS][2];
    start_test("abort_at_accept");
    reset_begin();
    model.set_fast();
    model.set_latency(40, 40);
    set_clients(100, 0);
    foreach (rd[r]) begin
      rd_pair[r][0] = rd[r].add(rd_base(r) + 24, 100 + 300 * r);
      rd_pair[r][1] = rd[r].add(rd_base(r) + 9000, 700);
      rd_pair[r][0].abort_at_next = 1;
    end
    foreach (wr[w]) begin
      wr_pair[w][0] = wr[w].add(wr_base(w) + 24, 100 + 300 * w);
      wr_pair[w][1] = wr[w].add(wr_base(w) + 9000, 700);
      wr_pair[w][0].abort_at_next = 1;
    end
    reset_end(2);
    wait_idle(ok);
    check_all_clean();
    foreach (rd[r]) begin
      check(rd[r].finished.size() == 2 && rd[r].overlaps == 1, $sformatf(
            "read %0d: %0d commands, %0d overlaps", r, rd[r].finished.size(), rd[r].overlaps));
      check(rd_pair[r][0].aborted && !rd_pair[r][1].aborted, $sformatf(
            "read %0d: the abort did not meet the accept", r));
      check(!rd_pair[r][1].err && rd_pair[r][1].beats == beats_of(rd_pair[r][1].addr, 700),
            $sformatf("read %0d: the command accepted with the abort was ended", r));
    end
    foreach (wr[w]) begin
      check(wr[w].finished.size() == 2 && wr[w].overlaps == 1, $sformatf(
            "write %0d: %0d commands, %0d overlaps", w, wr[w].finished.size(), wr[w].overlaps));
      check(wr_pair[w][0].aborted && !wr_pair[w][1].aborted, $sformatf(
            "write %0d: the abort did not meet the accept", w));
      check(!wr_pair[w][1].err, $sformatf("write %0d: the command accepted with the abort failed",
                                          w));
    end
    end_test("abort_at_accept");
  endtask

  // An abort while the second write command takes beats and the first one's bursts wait for a
  // stalled W channel. The first command's granted bursts are still written, and nothing of the
  // second, whose beats never filled a burst.
  task automatic test_abort_open_write();
    bit ok;
    wr_cmd_t pair[2];
    wr_cmd_t after;
    byte unsigned second_before[];
    start_test("abort_open_write");
    reset_begin();
    model.set_fast();
    model.set_latency(2, 40);
    model.w_ready_pct = 0;
    set_clients(100, 0);
    pair[0] = wr[0].add(wr_base(0) + 16, 200);
    pair[1] = wr[0].add(wr_base(0) + 9000, 2000, 4);
    after   = wr[0].add(wr_base(0) + 20000, 300);
    second_before = new[pair[1].bytes + 2 * GUARD_BYTES];
    foreach (second_before[a]) second_before[a] = model.read_byte(pair[1].addr - GUARD_BYTES + a);
    reset_end(2);
    repeat (150) @(posedge clk);
    check(pair[1].aborted && !pair[0].finished, "the abort did not come while W was stalled");
    model.w_ready_pct = 100;
    wait_idle(ok);
    check(wr[0].finished.size() == 3, "commands missing");
    check(pair[0].aborted && pair[1].aborted, "the abort did not find both commands held");
    check(!pair[0].err && !pair[1].err && !after.err, "err without an error response");
    check(after.beats == beats_of(after.addr, after.bytes),
          "the command after the abort lost beats");
    for (int unsigned i = 0; i < pair[0].bytes; i++) begin
      if (model.read_byte(pair[0].addr + i) !== pair[0].payload[i]) begin
        check(0, $sformatf("byte %h of a granted burst of the first command not written",
                           pair[0].addr + i));
        break;
      end
    end
    foreach (second_before[a]) begin
      if (model.read_byte(pair[1].addr - GUARD_BYTES + a) !== second_before[a]) begin
        check(0, $sformatf("byte %h of the aborted second command written",
                           pair[1].addr - GUARD_BYTES + a));
        break;
      end
    end
    end_test("abort_open_write");
  endtask

  // A slow B channel: one stream keeps its 15 write bursts open, and the counts do not wrap
  task automatic test_write_responses();
    bit ok;
    start_test("write_responses");
    reset_begin();
    model.set_fast();
    model.set_latency(2, 600);
    set_clients(100, 0);
    void'(wr[0].add(wr_base(0) + 3, 6000));
    void'(wr[0].add(wr_base(0) + 9000, 3000));
    void'(wr[1].add(wr_base(1), 4096));
    reset_end(2);
    wait_idle(ok);
    check_all_clean();
    check(wr[0].finished.size() == 2 && wr[1].finished.size() == 1, "write commands missing");
    check(model.writes_outstanding_max[WR_ID[0]] == WRITES_OUTSTANDING &&
          model.writes_outstanding_max[WR_ID[1]] == WRITES_OUTSTANDING, $sformatf(
          "%0d and %0d writes outstanding at most, expected %0d",
          model.writes_outstanding_max[WR_ID[0]], model.writes_outstanding_max[WR_ID[1]],
          WRITES_OUTSTANDING));
    end_test("write_responses");
  endtask

  // The largest command, 65,535 bytes from the last byte of a word, is 8,193 beats
  task automatic test_largest_command();
    bit ok;
    start_test("largest_command");
    reset_begin();
    model.set_fast();
    set_clients(90, 0);
    void'(rd[0].add(rd_base(0) + 7, 65535));
    void'(rd[2].add(rd_base(2) + 4095, 65535));
    void'(wr[0].add(wr_base(0) + 7, 65535));
    void'(wr[2].add(wr_base(2) + 4095, 65535));
    reset_end(2);
    wait_idle(ok);
    check_all_clean();
    check(rd[0].finished.size() == 1 && rd[2].finished.size() == 1, "read commands missing");
    check(wr[0].finished.size() == 1 && wr[2].finished.size() == 1, "write commands missing");
    foreach (rd[r]) begin
      if (rd[r].finished.size() != 0) begin
        check(rd[r].finished[0].beats == 8193, $sformatf("read %0d delivered %0d beats", r,
                                                         rd[r].finished[0].beats));
      end
    end
    end_test("largest_command");
  endtask

  // The first burst of a command that finds its stream empty is on the bus two cycles after the
  // command is accepted (DMA note, section "Read path")
  task automatic test_first_burst();
    bit ok;
    rd_cmd_t first;
    start_test("first_burst");
    reset_begin();
    model.set_fast();
    set_clients(100, 0);
    first = rd[0].add(rd_base(0) + 40, 64);
    reset_end(2);
    wait_idle(ok);
    check_all_clean();
    check(model.ar_log[RD_ID[0]].size() == 1, "read bursts missing");
    if (model.ar_log[RD_ID[0]].size() != 0) begin
      check(model.ar_log[RD_ID[0]][0].accept_cycle == first.accept_cycle + 2, $sformatf(
            "command taken at edge %0d, its burst taken on AR at edge %0d, expected %0d",
            first.accept_cycle, model.ar_log[RD_ID[0]][0].accept_cycle, first.accept_cycle + 2));
    end
    end_test("first_burst");
  endtask

  // SEQUENCE
  initial begin
    random_commands = 40;
    rearm = 1'b0;
    void'($value$plusargs("commands=%d", random_commands));
    vif.rst_n = 1'b0;
    model = new(vif);
    foreach (rd[r]) rd[r] = new(vif, model, r);
    foreach (wr[w]) wr[w] = new(vif, model, w);
    fork
      model.run();
      for (int r = 0; r < RD_STREAMS; r++) begin
        automatic int k = r;
        fork
          rd[k].run();
        join_none
      end
      for (int w = 0; w < WR_STREAMS; w++) begin
        automatic int k = w;
        fork
          wr[k].run();
        join_none
      end
    join_none

    test_basic();
    test_split_4k();
    test_outstanding();
    test_stream_rate();
    test_random("random", random_commands, 70, 1'b0);
    test_random("random_slow_clients", random_commands / 4, 15, 1'b0);
    test_random("random_slow_memory", random_commands / 4, 90, 1'b1);
    test_read_error();
    test_write_error();
    test_abort();
    test_one_stream(0);
    test_one_stream(1);
    test_pipelined();
    test_pipelined_error();
    test_pipelined_abort();
    test_reset(3, 1'b0);
    test_reset(1, 1'b1);
    test_error_at_boundary();
    test_abort_at_accept();
    test_abort_open_write();
    test_write_responses();
    test_largest_command();
    test_random_faults("random_faults", random_commands);
    test_first_burst();
    test_write_error_at_boundary();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
