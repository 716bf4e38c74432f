// DIRECTED AND RANDOM TESTS
class stn_tb_tests;
  localparam int OKAY = stn_tb_axil_host::RESP_OKAY;
  localparam int SLVERR = stn_tb_axil_host::RESP_SLVERR;
  localparam int ABORT = stn_tb_axil_host::RESP_ABORT;

  // Decoder note, sections "Conventions" and "Branch metrics"
  localparam int LIMIT = 88;  // of Ls + La
  localparam int CHANNEL_LIMIT = 31;
  localparam int FLOOR = -128;  // start vector of engine 0

  stn_tb_env env;
  int        jobs;  // job count of the random parts
  string     latency_file;

  function new(stn_tb_env env, int jobs, string latency_file);
    this.env = env;
    this.jobs = jobs;
    this.latency_file = latency_file;
  endfunction

  virtual task run(string name);
    case (name)
      "k40": k40();
      "crc_both_buffers": crc_both_buffers();
      "reset_queue_full": reset_queue_full();
      "reset_axil": reset_axil();
      "axi_err_llr": axi_err_llr();
      "axi_err_sbwr": axi_err_sbwr();
      "param_errors": param_errors();
      "halt_several": halt_several();
      "strong_channel": strong_channel();
      "retransmit": retransmit();
      "reset_axi": reset_axi();
      "ring_rules": ring_rules();
      "random": random_jobs();
      "latency": latency();
      "stop_queue_full": begin
        stn_tb_stop_tests stop = new(env, jobs);
        stop.queue_full();
      end
      "sign_successor": begin
        stn_tb_stop_tests stop = new(env, jobs);
        stop.sign_successor();
      end
      "spec_cycles_ar_wait": begin
        stn_tb_cycles_tests cycles = new(env, jobs);
        cycles.ar_wait();
      end
      default: stn_tb_report::fail(-1, "+TEST", "a known test", name);
    endcase
  endtask

  // HELPERS
  function stn_tb_job valid_job(int k);
    stn_tb_job j = env.gen.make(k);
    env.prepare(j);
    return j;
  endfunction

  // Draws jobs until the model ends one by CRC on the wanted half-iteration parity
  function stn_tb_job crc_job(int k, bit odd, int tries);
    for (int t = 0; t < tries; t++) begin
      stn_tb_job j = env.gen.make(k);
      real eb_n0 = env.range(5, 60) / 10.0;
      j.d.f = '0;
      j.d.crc_len = CRC_LEN_W'(24);
      j.d.crc_poly = CRC_MAX'('h864CFB);
      j.d.crc_stop = 1'b1;
      j.d.sign_count = '0;
      j.d.iter_limit = ITER_W'(ITER_MAX);
      j.d.sb_write = 1'b0;
      j.d.ncb = CB_W'(stn_rm_model::kw(k));
      j.d.e = CB_W'(stn_rm_model::max_e(k, 0, stn_rm_model::kw(k)));
      j.es_n0 = eb_n0 + 10.0 * $log10(real'(k) / real'(j.d.e));
      env.gen.make_llr(j);
      env.expect_result(j);
      if (j.exp.stop == STOP_CRC && j.exp.half_iters % 2 == int'(odd)) begin
        j.what = odd ? "CRC stop, odd half-iteration" : "CRC stop, even half-iteration";
        env.place(j);
        env.load(j);
        return j;
      end
    end
    stn_tb_report::fail(-1, "job search", $sformatf("K=%0d ending by CRC on an %s half-iteration",
                        k, odd ? "odd" : "even"), $sformatf("none in %0d draws", tries));
    return null;
  endfunction

  // Ready and valid rates of the memory model drawn for one test
  function void random_handshakes();
    env.mem.cfg.aw_ready_pct = env.range(30, 100);
    env.mem.cfg.w_ready_pct = env.range(30, 100);
    env.mem.cfg.ar_ready_pct = env.range(30, 100);
    env.mem.cfg.r_valid_pct = env.range(40, 100);
    env.mem.cfg.b_valid_pct = env.range(40, 100);
  endfunction

  task submit_all(stn_tb_job list[$]);
    foreach (list[i]) if (list[i] != null) env.submit(list[i], env.gen.chance(60));
    env.advance_pi();
  endtask

  task finish_jobs(int max_cycles);
    env.advance_pi();
    env.drain(max_cycles);
    env.final_checks();
  endtask

  task wait_cq_pi(int target, int max_cycles);
    bit [31:0] data;
    longint deadline = env.vif.cycle + longint'(max_cycles);
    do begin
      env.cycles(10);
      env.host.read_ok(REG_CQ_PI, data);
    end while (int'(data[4:0]) != target % 32 && env.vif.cycle < deadline);
    if (int'(data[4:0]) != target % 32) begin
      stn_tb_report::fail(-1, "CQ_PI", $sformatf("%0d", target % 32), $sformatf("%0d", data[4:0]));
    end
  endtask

  task check_fault_fired(stn_tb_job j);
    foreach (env.mem.faults[i]) begin
      if (!env.mem.faults[i].fired) begin
        stn_tb_report::fail(j.num, "injected error", "answered", $sformatf(
                            "no access of ID %0d at 0x%08h", env.mem.faults[i].id,
                            env.mem.faults[i].addr));
      end
    end
    env.mem.faults.delete();
  endtask

  // K = 40
  // One window longer than the ten-stage segments, across modes and stop rules
  task k40();
    stn_tb_job list[$];
    int scales[3] = '{16, 12, 5};
    for (int i = 0; i < jobs; i++) begin
      stn_tb_job j = env.gen.make(K_MIN);
      j.d.mode = (i % 2 == 0) ? MODE_LOG_MAP : MODE_MAX_LOG;
      j.d.ext_scale = SCALE_W'(scales[(i/2)%3]);
      j.d.crc_stop = i % 4 != 3;
      j.d.sign_count = SIGN_W'(i % 5 == 4 ? 1 : 0);
      j.d.iter_limit = ITER_W'(1 + i % ITER_MAX);
      j.what = "K=40";
      env.prepare(j);
      list.push_back(j);
    end
    submit_all(list);
    finish_jobs(200000);
  endtask

  // CRC STOP ON EITHER HARD-DECISION BUFFER
  task crc_both_buffers();
    stn_tb_job list[$];
    env.mem.cfg.set_write_backpressure();
    list.push_back(crc_job(K_MAX, 1'b1, 16));
    list.push_back(crc_job(K_MIN, 1'b0, 200));
    list.push_back(crc_job(K_MIN, 1'b1, 200));
    list.push_back(crc_job(K_MAX, 1'b0, 16));
    list.push_back(crc_job(K_MIN, 1'b1, 200));
    list.push_back(crc_job(K_MIN, 1'b0, 200));
    for (int i = 0; i < jobs; i++) begin
      int k = env.gen.chance(30) ? env.gen.pick_k(20) : K_MIN;
      list.push_back(crc_job(k, i % 2 == 0, 200));
    end
    foreach (list[i]) if (list[i] != null) env.submit(list[i], 1'b1);
    finish_jobs(1500000);
  endtask

  // RESET WITH A FULL RING
  task check_reset_state();
    env.host.read_expect(REG_RING_PI, 0, 32'h1F, "RING_PI after reset");
    env.host.read_expect(REG_CQ_PI, 0, 32'h1F, "CQ_PI after reset");
    env.host.read_expect(REG_CQ_CI, 0, 32'h1F, "CQ_CI after reset");
    env.host.read_expect(REG_DISPATCH_IDX, 0, 32'h1F, "DISPATCH_IDX after reset");
    env.host.read_expect(REG_STATUS, 0, 32'h3, "STATUS after reset");
    env.host.read_expect(REG_HALT, 0, 32'h1, "HALT after reset");
    env.host.read_expect(REG_IRQ_STATUS, 0, 32'h1, "IRQ_STATUS after reset");
    for (int i = 0; i < 32; i++) begin
      env.host.read_expect(REG_PERM_BASE + 12'(4 * i), 32'(stn_tb_jobgen::STANDARD_PERM[i]),
                           32'h1F, $sformatf("PERM[%0d] after reset", i));
    end
    if (env.vif.irq) stn_tb_report::fail(-1, "o_irq after reset", "0", "1");
  endtask

  // Write and read presented together in the first cycle out of reset
  task first_cycle_access(bit [11:0] write_addr, bit [31:0] write_data, bit [11:0] read_addr,
                          bit [31:0] read_expected, string what);
    int        write_resp;
    int        read_resp;
    bit [31:0] data;
    int        saved_delay = env.host.max_delay;
    env.host.max_delay = 0;
    fork
      env.host.write(write_addr, write_data, write_resp, 4'hF, 0, 0);
      env.host.read(read_addr, data, read_resp);
    join
    env.host.max_delay = saved_delay;
    stn_tb_report::check_int(-1, {"BRESP of the first write after ", what}, OKAY, write_resp);
    stn_tb_report::check_int(-1, {"RRESP of the first read after ", what}, OKAY, read_resp);
    stn_tb_report::check_hex(-1, {"first read after ", what}, read_expected, data);
    stn_tb_cover::hit("reset_first_cycle_access");
  endtask

  // A write and a read presented at one clock edge. The test fails as a test precondition
  // when AW, W and AR were not all valid at that edge.
  task write_beside_read(bit [11:0] write_addr, bit [31:0] write_data, bit [3:0] strb,
                         bit [11:0] read_addr, string what, output int write_resp,
                         output int read_resp, output bit [31:0] data);
    bit together;
    int saved = env.host.max_delay;
    env.host.max_delay = 0;
    fork
      env.host.write(write_addr, write_data, write_resp, strb, 0, 0);
      env.host.read(read_addr, data, read_resp);
      begin
        @(posedge env.vif.i_clk);
        together = env.vif.awvalid && env.vif.wvalid && env.vif.arvalid;
      end
    join
    env.host.max_delay = saved;
    if (!together) begin
      stn_tb_report::fail(-1, {"test precondition: AW, W and AR at one edge, ", what}, "presented",
                          "not together");
    end
  endtask

  task reset_queue_full();
    stn_tb_job list[$];
    int        custom[32];
    longint    reset_cycle;
    int        last_word;

    // Non-default state that reset must clear
    env.set_irq_enable(1'b1);
    custom = stn_tb_jobgen::STANDARD_PERM;
    custom.reverse();
    for (int i = 0; i < 32; i++) env.host.write_ok(REG_PERM_BASE + 12'(4 * i), 32'(custom[i]));
    env.perm = custom;
    env.host.read_expect(REG_IRQ_ENABLE, 1, 32'h1, "IRQ_ENABLE before the reset");
    for (int i = 0; i < 32; i++) begin
      env.host.read_expect(REG_PERM_BASE + 12'(4 * i), 32'(custom[i]), 32'h1F,
                           $sformatf("PERM[%0d] before the reset", i));
    end

    list.push_back(env.gen.make(K_MAX));
    list[0].d.iter_limit = ITER_W'(ITER_MAX);
    list[0].d.crc_stop = 1'b0;
    list[0].d.sign_count = '0;
    env.prepare(list[0]);
    for (int i = 1; i < RING_SLOTS; i++) list.push_back(valid_job(env.gen.pick_k(10)));
    env.consumer_paused = 1'b1;
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();

    // Reset once the first job has been read in and is decoding
    last_word = (int'(list[0].d.e) - 1) / 8 * 8;
    while (env.mem.count_bursts(1'b1, STREAM_LLR_RD, list[0].d.llr_addr + 32'(last_word - 8 * 15),
                                list[0].d.llr_addr + 32'(last_word + 1), 0) == 0
           && env.vif.cycle < 400000) begin
      env.cycles(16);
    end
    env.cycles(env.range(200, 4000));
    stn_tb_cover::hit("reset_during_decode");
    env.reset_dut(env.range(1, 4));
    reset_cycle = env.vif.cycle;
    first_cycle_access(REG_IRQ_ENABLE, 32'h1, REG_RING_PI, 32'h0, "reset with a full ring");
    env.host.read_expect(REG_IRQ_ENABLE, 1, 32'h1, "IRQ_ENABLE written in the first cycle");
    env.host.write_ok(REG_IRQ_ENABLE, 0);
    check_reset_state();

    // Nothing moves on the bus until new jobs arrive
    env.cycles(500);
    stn_tb_report::check_int(-1, "AXI4 reads after reset", 0, env.mem.count_bursts(1'b1,
                             STREAM_LLR_RD, 0, '1, reset_cycle));
    stn_tb_report::check_int(-1, "AXI4 writes after reset", 0,
                             env.mem.count_bursts(1'b0, STREAM_DEC_WR, 0, '1, reset_cycle)
                             + env.mem.count_bursts(1'b0, STREAM_SB_WR, 0, '1, reset_cycle));

    // A fresh set must pass
    env.consumer_paused = 1'b0;
    list.delete();
    for (int i = 0; i < jobs; i++) list.push_back(valid_job(env.gen.pick_k(15)));
    submit_all(list);
    finish_jobs(1000000);
  endtask

  // RESET AGAINST AXI4-LITE TRAFFIC
  // One sample of the host port per clock edge
  typedef struct {
    longint cycle;
    bit     rst_n;
    bit     awvalid;
    bit     awready;
    bit     wvalid;
    bit     wready;
    bit     bvalid;
    bit     bready;
    bit     arvalid;
    bit     arready;
    bit     rvalid;
    bit     rready;
  } axil_edge_t;

  localparam int AXIL_AW = 0;
  localparam int AXIL_W = 1;
  localparam int AXIL_B = 2;
  localparam int AXIL_AR = 3;
  localparam int AXIL_R = 4;

  axil_edge_t axil_edges[$];
  bit         axil_recording;

  task record_axil_edges();
    axil_edge_t sample;
    forever begin
      @(posedge env.vif.i_clk);
      if (!axil_recording) continue;
      sample.cycle = longint'(env.vif.cycle);
      sample.rst_n = env.vif.rst_n;
      sample.awvalid = env.vif.awvalid;
      sample.awready = env.vif.awready;
      sample.wvalid = env.vif.wvalid;
      sample.wready = env.vif.wready;
      sample.bvalid = env.vif.bvalid;
      sample.bready = env.vif.bready;
      sample.arvalid = env.vif.arvalid;
      sample.arready = env.vif.arready;
      sample.rvalid = env.vif.rvalid;
      sample.rready = env.vif.rready;
      axil_edges.push_back(sample);
    end
  endtask

  // First handshake edge of a channel in [from, to), -1 if none
  function int axil_handshake(int channel, int from, int to);
    for (int i = from; i < to && i < axil_edges.size(); i++) begin
      case (channel)
        AXIL_AW: if (axil_edges[i].awvalid && axil_edges[i].awready) return i;
        AXIL_W: if (axil_edges[i].wvalid && axil_edges[i].wready) return i;
        AXIL_B: if (axil_edges[i].bvalid && axil_edges[i].bready) return i;
        AXIL_AR: if (axil_edges[i].arvalid && axil_edges[i].arready) return i;
        default: if (axil_edges[i].rvalid && axil_edges[i].rready) return i;
      endcase
    end
    return -1;
  endfunction

  // Last handshake edge of a channel in [from, to), -1 if none
  function int axil_last_handshake(int channel, int from, int to);
    int found = -1;
    for (int i = axil_handshake(channel, from, to); i >= 0; i = axil_handshake(channel, i + 1, to)) begin
      found = i;
    end
    return found;
  endfunction

  // VALID of the host on AW, W or AR
  function bit axil_valid(int channel, int i);
    case (channel)
      AXIL_AW: return axil_edges[i].awvalid;
      AXIL_W: return axil_edges[i].wvalid;
      default: return axil_edges[i].arvalid;
    endcase
  endfunction

  // The access presented at the first edge out of reset must be held there until its
  // handshake, which must come
  function void check_first_access(int reset_num, int first, bit [2:0] channels);
    string names[3] = '{"AWVALID", "WVALID", "ARVALID"};
    int    channel_of[3] = '{AXIL_AW, AXIL_W, AXIL_AR};
    for (int c = 0; c < 3; c++) begin
      int taken;
      if (!channels[c]) continue;
      if (!axil_valid(channel_of[c], first)) begin
        stn_tb_report::fail(-1, $sformatf("%s in the first cycle after reset %0d", names[c],
                            reset_num), "1", $sformatf("0 at cycle %0d", axil_edges[first].cycle));
        continue;
      end
      taken = axil_handshake(channel_of[c], first, axil_edges.size());
      for (int i = first; taken >= 0 && i < taken; i++) begin
        if (!axil_valid(channel_of[c], i)) begin
          stn_tb_report::fail(-1, $sformatf("%s held from the first cycle after reset %0d",
                              names[c], reset_num), "held until taken",
                              $sformatf("dropped at cycle %0d", axil_edges[i].cycle));
          break;
        end
      end
      if (taken < 0) begin
        stn_tb_report::fail(-1, $sformatf("%s of the first access after reset %0d taken",
                            names[c], reset_num), "taken", "never");
      end else begin
        $display("RESET_AXIL reset %0d: %s from cycle %0d taken at cycle %0d", reset_num,
                 names[c], axil_edges[first].cycle, axil_edges[taken].cycle);
      end
    end
  endfunction

  // The four resets of reset_axil against the port samples. Every READY and every VALID of
  // the block must be low at each edge that samples reset asserted.
  function void check_axil_reset_cycles();
    int starts[$];
    int ends[$];
    int handshake;
    foreach (axil_edges[i]) begin
      axil_edge_t e = axil_edges[i];
      if (!e.rst_n && (i == 0 || axil_edges[i - 1].rst_n)) starts.push_back(i);
      if (e.rst_n && i > 0 && !axil_edges[i - 1].rst_n) ends.push_back(i);
      if (!e.rst_n && (e.awready || e.wready || e.arready || e.bvalid || e.rvalid)) begin
        stn_tb_report::fail(-1, $sformatf("AXI4-Lite outputs at cycle %0d in reset", e.cycle),
                            "AWREADY, WREADY, ARREADY, BVALID and RVALID low",
                            $sformatf("%0b%0b%0b%0b%0b", e.awready, e.wready, e.arready, e.bvalid,
                                      e.rvalid));
      end
    end
    if (starts.size() != 4 || ends.size() != 4 || starts[0] == 0) begin
      stn_tb_report::fail(-1, "test precondition: resets seen at the host port", "4 after idle",
                          $sformatf("%0d started, %0d ended", starts.size(), ends.size()));
      return;
    end

    // Reset alone, then a write and a read in the first cycle
    if (axil_edges[starts[0] - 1].awvalid || axil_edges[starts[0] - 1].wvalid
        || axil_edges[starts[0] - 1].arvalid) begin
      stn_tb_report::fail(-1, "test precondition: no access at the first reset", "idle",
                          "an access presented");
    end
    check_first_access(1, ends[0], 3'b111);

    // AW taken, W not, before the second reset, and W alone in the first cycle after it
    handshake = axil_last_handshake(AXIL_AW, ends[0], starts[1]);
    if (handshake < 0 || axil_handshake(AXIL_W, handshake + 1, starts[1]) >= 0
        || axil_edges[handshake].wvalid) begin
      stn_tb_report::fail(-1, "test precondition: AW taken without its W before reset 2",
                          "AW alone", handshake < 0 ? "no AW" : "W taken as well");
    end
    check_first_access(2, ends[1], 3'b010);
    if (axil_edges[ends[1]].awvalid) begin
      stn_tb_report::fail(-1, "test precondition: AWVALID in the first cycle after reset 2", "0",
                          "1");
    end

    // AR taken and its data still owed when the third reset comes, AR again at once after
    handshake = axil_last_handshake(AXIL_AR, ends[1], starts[2]);
    if (handshake < 0 || axil_handshake(AXIL_R, handshake, starts[2]) >= 0) begin
      stn_tb_report::fail(-1, "test precondition: read waiting for its data at reset 3",
                          "AR taken, no R", handshake < 0 ? "no AR" : "R taken");
    end
    check_first_access(3, ends[2], 3'b100);

    // Write and read first presented at the edge that first samples the fourth reset
    if (axil_edges[starts[3] - 1].awvalid || axil_edges[starts[3] - 1].wvalid
        || axil_edges[starts[3] - 1].arvalid) begin
      stn_tb_report::fail(-1, $sformatf("write and read before reset 4 (cycle %0d)",
                          axil_edges[starts[3] - 1].cycle), "not presented", "presented");
    end
    if (!(axil_edges[starts[3]].awvalid && axil_edges[starts[3]].wvalid
          && axil_edges[starts[3]].arvalid)) begin
      stn_tb_report::fail(-1, $sformatf("AW, W and AR at the first edge of reset 4 (cycle %0d)",
                          axil_edges[starts[3]].cycle), "presented", "not all");
    end
    check_first_access(4, ends[3], 3'b111);
    $display("RESET_AXIL resets at cycles %0d, %0d, %0d and %0d", axil_edges[starts[0]].cycle,
             axil_edges[starts[1]].cycle, axil_edges[starts[2]].cycle,
             axil_edges[starts[3]].cycle);
  endfunction

  task reset_axil();
    int        resp;
    bit [31:0] data;
    stn_tb_job list[$];

    fork
      record_axil_edges();
    join_none
    axil_recording = 1'b1;

    // Reset alone, then an access in the first cycle
    env.reset_dut(env.range(1, 3));
    stn_tb_cover::hit("reset_alone");
    first_cycle_access(REG_PERM_BASE + 12'(4 * 3), 32'h5, REG_ID, BLOCK_ID, "a reset alone");
    env.host.read_expect(REG_PERM_BASE + 12'(4 * 3), 5, 32'h1F, "PERM[3] written in the first cycle");
    check_reset_state_except_perm();

    // Reset between AW and W of a write to IRQ_ENABLE
    env.host.write_address_only(REG_IRQ_ENABLE);
    env.reset_dut(env.range(1, 3));
    stn_tb_cover::hit("reset_between_aw_and_w");

    // The data phase comes first after reset. A block that kept the old address would
    // complete the write to IRQ_ENABLE with it.
    env.host.write(REG_PERM_BASE + 12'(4 * 7), 32'h1, resp, 4'hF, 6, 0);
    stn_tb_report::check_int(-1, "BRESP after reset between AW and W", OKAY, resp);
    env.host.read_expect(REG_IRQ_ENABLE, 0, 32'h1, "IRQ_ENABLE after reset between AW and W");
    env.host.read_expect(REG_PERM_BASE + 12'(4 * 7), 1, 32'h1F, "PERM[7] after reset between AW and W");
    if (env.vif.irq) stn_tb_report::fail(-1, "o_irq", "0", "1");

    // Reset while a read waits for its data, then a read in the first cycle. RREADY is held
    // low so the data cannot be taken before the reset.
    begin
      int saved_delay = env.host.max_delay;
      env.host.max_delay = 0;
      env.host.hold_rready = 1'b1;
      fork
        env.host.read(REG_ID, data, resp);
        begin
          env.cycles(1);
          env.reset_dut(2);
        end
      join
      env.host.hold_rready = 1'b0;
      env.host.read_expect(REG_VERSION, BLOCK_VERSION, '1, "VERSION after reset during a read");
      env.host.max_delay = saved_delay;
    end

    // A write and a read first presented in the cycle reset is asserted. The reset assertion
    // of the protocol checker fails if either is taken.
    begin
      int write_resp;
      int read_resp;
      int saved_delay = env.host.max_delay;
      env.host.max_delay = 0;
      fork
        begin
          @(posedge env.vif.i_clk);
          fork
            env.host.write(REG_IRQ_ENABLE, 32'h1, write_resp, 4'hF, 0, 0);
            env.host.read(REG_RING_PI, data, read_resp);
          join
        end
        env.reset_dut(2);
      join
      env.host.max_delay = saved_delay;
    end
    first_cycle_access(REG_CQ_CI, 32'h0, REG_IRQ_ENABLE, 32'h0, "accesses presented in reset");
    axil_recording = 1'b0;
    check_axil_reset_cycles();

    for (int i = 0; i < jobs; i++) list.push_back(valid_job(env.gen.pick_k(5)));
    submit_all(list);
    finish_jobs(600000);
  endtask

  task check_reset_state_except_perm();
    env.host.read_expect(REG_RING_PI, 0, 32'h1F, "RING_PI after reset");
    env.host.read_expect(REG_CQ_PI, 0, 32'h1F, "CQ_PI after reset");
    env.host.read_expect(REG_STATUS, 0, 32'h3, "STATUS after reset");
    env.host.read_expect(REG_IRQ_ENABLE, 0, 32'h1, "IRQ_ENABLE after reset");
  endtask

  // DISPATCH HALT
  // The halting job and every job dispatched before the halt must be in within max_cycles,
  // or the test fails naming job num (-1 for none)
  task wait_halt_noted(int max_cycles, int num);
    longint deadline = env.vif.cycle + longint'(max_cycles);
    while (!halt_reached() && env.vif.cycle < deadline) env.cycles(10);
    if (!halt_reached()) begin
      stn_tb_report::fail(num, "halt", "halting job and the jobs dispatched before it in",
                          $sformatf("%0d of %0d jobs in", env.consumed, env.advanced));
    end
  endtask

  function bit halt_reached();
    return env.halt_dispatch >= 0 && env.consumed == env.halt_dispatch;
  endfunction

  // AXI ERRORS
  // Dispatch stays halted until every job dispatched before the halt is in and a hold has
  // passed, with no read, write or completion of the jobs behind. Then one RESUME.
  task hold_then_resume(stn_tb_job halting, int hold_cycles);
    wait_halt_noted(1500000, halting.num);
    if (!halt_reached()) return;
    if (env.halts.size() == 0 || env.halts[0] != halting.seq) begin
      stn_tb_report::fail(halting.num, "earliest halting job", $sformatf("index %0d", halting.index),
                          env.halts.size() == 0 ? "none" : $sformatf("index %0d",
                          env.jobs[env.halts[0]].index));
    end
    env.cycles(hold_cycles);
    env.resume();
  endtask

  task axi_err_llr();
    stn_tb_job a;
    stn_tb_job list[$];
    bit [31:0] fault_addr;

    // SLVERR part-way through the walk of a job that writes the soft buffer
    env.auto_resume = 1'b0;
    a = env.gen.make(env.gen.chance(50) ? K_MAX : stn_qpp_table::k_at(env.range(124, 187)));
    a.d.sb_write = 1'b1;
    env.prepare(a);
    fault_addr = a.d.llr_addr + 32'((int'(a.d.e) * env.range(25, 75) / 100) / 8 * 8);
    env.inject(a, STREAM_LLR_RD, fault_addr, 1'b0);
    a.what = "LLR read SLVERR";
    list.push_back(a);
    for (int i = 0; i < 3; i++) begin
      stn_tb_job b = env.gen.make(env.gen.pick_k(20));
      b.d.sb_write = i == 0;
      env.prepare(b);
      list.push_back(b);
    end
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    hold_then_resume(a, 4000);
    env.drain(1500000);
    check_fault_fired(a);

    // DECERR on the first and on the last beat, without a soft-buffer write: no halt
    env.auto_resume = 1'b1;
    list.delete();
    for (int i = 0; i < 2; i++) begin
      a = env.gen.make(env.gen.pick_k(30));
      a.d.sb_write = 1'b0;
      env.prepare(a);
      fault_addr = a.d.llr_addr + (i == 0 ? 0 : 32'((int'(a.d.e) - 1) / 8 * 8));
      env.inject(a, STREAM_LLR_RD, fault_addr, 1'b1);
      a.what = i == 0 ? "LLR read DECERR, first beat" : "LLR read DECERR, last beat";
      list.push_back(a);
      list.push_back(valid_job(env.gen.pick_k(10)));
    end
    foreach (list[i]) env.submit(list[i], 1'b1);
    env.drain(1500000);
    check_fault_fired(a);
    list.delete();
    for (int i = 0; i < jobs; i++) list.push_back(valid_job(env.gen.pick_k(10)));
    submit_all(list);
    finish_jobs(1000000);
  endtask

  task axi_err_sbwr();
    stn_tb_job a;
    stn_tb_job list[$];
    bit [31:0] fault_addr;

    // SLVERR in the middle of the soft-buffer write-back, dependent jobs behind
    env.auto_resume = 1'b0;
    a = env.gen.make(env.gen.chance(50) ? K_MAX : stn_qpp_table::k_at(env.range(124, 187)));
    a.d.sb_write = 1'b1;
    env.prepare(a);
    fault_addr = a.d.sb_out_addr + 32'((int'(a.d.ncb) * env.range(30, 70) / 100) / 8 * 8);
    env.inject(a, STREAM_SB_WR, fault_addr, 1'b0);
    a.what = "soft-buffer write SLVERR";
    list.push_back(a);
    for (int i = 0; i < 3; i++) begin
      stn_tb_job b = env.gen.make(env.gen.pick_k(20));
      b.d.sb_write = 1'b1;
      env.prepare(b);
      list.push_back(b);
    end
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    hold_then_resume(a, 4000);
    env.drain(1500000);
    check_fault_fired(a);

    // Decoded-bit write error: status only, the next job runs without RESUME
    env.auto_resume = 1'b1;
    list.delete();
    a = env.gen.make(K_MAX);
    a.d.sb_write = 1'b1;
    env.prepare(a);
    fault_addr = a.d.out_addr + 32'(env.range(1, a.out_bytes() / 8 - 1) * 8);
    // DECERR on odd seeds and SLVERR on even ones, with no draw, so the jobs stay the same
    env.inject(a, STREAM_DEC_WR, fault_addr, stn_tb_report::seed % 2 == 1);
    a.what = stn_tb_report::seed % 2 == 1 ? "decoded-bit write DECERR" : "decoded-bit write SLVERR";
    list.push_back(a);
    for (int i = 0; i < jobs; i++) list.push_back(valid_job(env.gen.pick_k(10)));
    submit_all(list);
    env.drain(1500000);
    check_fault_fired(a);
    finish_jobs(100000);
  endtask

  // PARAMETER ERRORS
  function stn_tb_job bad_job(string what);
    stn_tb_job j = env.gen.make(env.gen.pick_k(5));
    j.d.sb_write = 1'b0;
    j.what = what;
    return j;
  endfunction

  function stn_tb_job bad_qpp(int k, int f1, int f2);
    stn_tb_job j = env.gen.make(k);
    j.d.sb_write = 1'b0;
    j.d.f1 = QPP_F_W'(f1);
    j.d.f2 = QPP_F_W'(f2);
    j.what = $sformatf("K=%0d f1=%0d f2=%0d", k, f1, f2);
    return j;
  endfunction

  task param_errors();
    stn_tb_job bad[$];
    stn_tb_job j;
    int        k;
    int        sizes[6] = '{44, 0, 520, 1072, 6208, 8000};
    int        limits[3] = '{0, 9, 15};

    // (f1, f2) pairs that are not permutations
    bad.push_back(bad_qpp(40, 3, 2));
    bad.push_back(bad_qpp(40, 2, 10));
    bad.push_back(bad_qpp(40, 3, 15));
    bad.push_back(bad_qpp(104, 13, 26));
    bad.push_back(bad_qpp(1008, 21, 84));
    bad.push_back(bad_qpp(6144, 263, 481));
    bad.push_back(bad_qpp(6144, 262, 480));
    for (int i = 0; i < 4; i++) begin
      int f1;
      int f2;
      k = env.gen.pick_k(20);
      do begin
        f1 = env.range(1, k - 1);
        f2 = env.range(0, k - 1);
      end while (stn_qpp_table::is_permutation(k, f1, f2));
      bad.push_back(bad_qpp(k, f1, f2));
    end

    // Encode job with E zero, early state decision from iteration 0
    j = bad_job("encode job with E zero");
    j.d.job_type = JOB_ENCODE;
    j.d.e = '0;
    bad.push_back(j);
    j = bad_job("early state decision from iteration 0");
    j.d.esd_en = 1'b1;
    j.d.esd_start = '0;
    bad.push_back(j);

    // Block size and filler
    foreach (sizes[i]) begin
      j = bad_job($sformatf("K=%0d not in the table", sizes[i]));
      j.d.k = K_W'(sizes[i]);
      bad.push_back(j);
    end
    j = bad_job("F equal to K");
    j.d.f = j.d.k;
    bad.push_back(j);
    j = bad_job("F above K");
    j.d.f = j.d.k + 5;
    bad.push_back(j);

    // QPP coefficient ranges
    j = bad_job("f1 zero");
    j.d.f1 = '0;
    bad.push_back(j);
    j = bad_job("f1 equal to K");
    j.d.f1 = QPP_F_W'(j.d.k);
    bad.push_back(j);
    j = bad_job("f2 equal to K");
    j.d.f2 = QPP_F_W'(j.d.k);
    bad.push_back(j);

    // Iterations, CRC length, scale
    foreach (limits[i]) begin
      j = bad_job($sformatf("iteration limit %0d", limits[i]));
      j.d.iter_limit = ITER_W'(limits[i]);
      bad.push_back(j);
    end
    j = bad_job("CRC length 25");
    j.d.crc_len = CRC_LEN_W'(25);
    bad.push_back(j);
    j = bad_job("CRC length 31");
    j.d.crc_len = CRC_LEN_W'(31);
    bad.push_back(j);
    j = bad_job("scale 0, max-log");
    j.d.mode = MODE_MAX_LOG;
    j.d.ext_scale = '0;
    bad.push_back(j);
    j = bad_job("scale 0, log-MAP");
    j.d.mode = MODE_LOG_MAP;
    j.d.ext_scale = '0;
    bad.push_back(j);
    j = bad_job("scale 17");
    j.d.ext_scale = SCALE_W'(17);
    bad.push_back(j);

    // Circular buffer
    j = bad_job("Ncb below KPI");
    j.d.ncb = CB_W'(stn_rm_model::kpi(int'(j.d.k)) - 1);
    bad.push_back(j);
    j = bad_job("Ncb above KW");
    j.d.ncb = CB_W'(stn_rm_model::kw(int'(j.d.k)) + 1);
    bad.push_back(j);
    j = bad_job("E zero");
    j.d.e = '0;
    bad.push_back(j);
    j = bad_job("E above one walk");
    j.d.e = CB_W'(stn_rm_model::max_e(int'(j.d.k), int'(j.d.f), int'(j.d.ncb)) + 1);
    bad.push_back(j);

    foreach (bad[i]) begin
      env.prepare_invalid(bad[i]);
      env.expect_result(bad[i]);
    end

    // Alignment, set after placement
    j = bad_job("LLR address not aligned");
    env.place(j);
    j.d.llr_addr += 4;
    env.load_invalid(j);
    bad.push_back(j);
    j = bad_job("output address not aligned");
    env.place(j);
    j.d.out_addr += 2;
    env.load_invalid(j);
    bad.push_back(j);
    j = bad_job("soft-buffer output not aligned, with SB_WRITE");
    j.d.sb_write = 1'b1;
    env.place(j);
    j.d.sb_out_addr += 1;
    env.load_invalid(j);
    bad.push_back(j);
    j = bad_job("soft-buffer input not aligned, with HARQ");
    j.d.harq = 1'b1;
    env.place(j);
    j.d.sb_in_addr += 4;
    env.load_invalid(j);
    bad.push_back(j);
    j = bad_job("K not in the table, with SB_WRITE");
    j.d.sb_write = 1'b1;
    j.d.k = K_W'(44);
    env.prepare_invalid(j);
    bad.push_back(j);
    for (int i = bad.size() - 5; i < bad.size(); i++) env.expect_result(bad[i]);

    // Each case must be an error for the model as well
    foreach (bad[i]) begin
      if (!bad[i].dispatch_error()) begin
        stn_tb_report::fail(bad[i].num, {"parameter case ", bad[i].what}, "PARAM or QPP",
                            bad[i].exp.status.name());
      end
      stn_tb_cover::hit($sformatf("param_%s", bad[i].exp.status.name()));
    end

    // Valid jobs between the bad ones, and an unaligned soft-buffer output that is not used
    j = valid_job(env.gen.pick_k(5));
    j.d.sb_write = 1'b0;
    j.d.sb_out_addr = 32'h4000_0003;
    env.expect_result(j);
    bad.push_back(j);
    bad.shuffle();
    foreach (bad[i]) begin
      env.submit(bad[i], 1'b1);
      if (env.gen.chance(40)) env.submit(valid_job(env.gen.pick_k(5)), 1'b1);
    end
    finish_jobs(1500000);
  endtask

  // RING RULES
  task ring_rules();
    stn_tb_job long_job;
    stn_tb_job j;
    bit [31:0] data;
    int        resp;
    bit [11:0] read_only[7] = '{REG_ID, REG_VERSION, REG_STATUS, REG_IRQ_STATUS,
                                REG_DISPATCH_IDX, REG_CQ_PI, REG_HALT};
    bit [11:0] holes[4] = '{12'h02C, 12'h07C, 12'h100, 12'h3FC};

    // Identity, unlisted and read-only addresses
    env.host.read_expect(REG_ID, BLOCK_ID, '1, "ID");
    env.host.read_expect(REG_VERSION, BLOCK_VERSION, '1, "VERSION");
    foreach (read_only[i]) begin
      env.host.write_expect(read_only[i], 32'h1, SLVERR, "read-only register");
    end
    foreach (holes[i]) begin
      env.host.read(holes[i], data, resp);
      stn_tb_report::check_int(-1, $sformatf("RRESP of unlisted 0x%03h", holes[i]), SLVERR, resp);
      env.host.write_expect(holes[i], 32'h1, SLVERR, "unlisted address");
    end
    env.host.write_expect(REG_CMPL_BASE + 12'(64 * 3 + 8), 32'h1, SLVERR, "completion word");
    stn_tb_cover::hit("refused_access");

    // Byte strobes on a free descriptor slot
    env.host.write_ok(REG_DESC_BASE + 12'(64 * 2 + 4 * 7), 32'h1122_3344);
    env.host.write_expect(REG_DESC_BASE + 12'(64 * 2 + 4 * 7), 32'hAABB_CCDD, OKAY, "strobed",
                          4'b0101);
    env.host.read_expect(REG_DESC_BASE + 12'(64 * 2 + 4 * 7), 32'h11BB_33DD, '1,
                         "descriptor word after a strobed write");

    // RESUME while not halted
    env.host.write_ok(REG_RESUME, 32'h1);
    env.host.read_expect(REG_STATUS, 0, 32'h3, "STATUS after RESUME while running");

    // PERM while idle, then a job that uses the new table
    env.perm = stn_tb_jobgen::STANDARD_PERM;
    env.perm.shuffle();
    for (int i = 0; i < 32; i++) env.host.write_ok(REG_PERM_BASE + 12'(4 * i), 32'(env.perm[i]));
    env.host.read_expect(REG_PERM_BASE + 12'(4 * 9), 32'(env.perm[9]), 32'h1F, "PERM[9]");
    stn_tb_cover::hit("perm_custom");

    // While a long job is in flight
    env.consumer_paused = 1'b1;
    long_job = env.gen.make(K_MAX);
    long_job.d.iter_limit = ITER_W'(ITER_MAX);
    long_job.d.crc_stop = 1'b0;
    long_job.d.sign_count = '0;
    long_job.d.irq = 1'b1;
    env.prepare(long_job);
    env.submit(long_job);
    env.host.read_expect(REG_STATUS, 1, 32'h1, "STATUS busy");
    env.host.write_expect(REG_PERM_BASE + 12'(4 * 9), 32'(env.perm[9] ^ 1), SLVERR, "PERM busy");
    env.host.read_expect(REG_PERM_BASE + 12'(4 * 9), 32'(env.perm[9]), 32'h1F,
                         "PERM[9] after a refused write");
    env.host.write_expect(REG_DESC_BASE + 12'(4 * DESC_TAG), 32'hDEAD_BEEF, SLVERR, "owned slot");
    env.host.read_expect(REG_DESC_BASE + 12'(4 * DESC_TAG), long_job.d.tag, '1,
                         "owned descriptor after a refused write");
    env.host.write_expect(REG_DESC_BASE + 12'(64 * 5 + 4 * 13), 32'h5A5A_0000, OKAY, "free slot");
    env.host.write_expect(REG_RING_PI, 32'h0, SLVERR, "RING_PI moved back");
    env.host.write_expect(REG_RING_PI, 32'd17, SLVERR, "RING_PI beyond CQ_CI + 16");
    env.host.write_expect(REG_CQ_CI, 32'h1, SLVERR, "CQ_CI beyond CQ_PI");
    env.host.read_expect(REG_RING_PI, 1, 32'h1F, "RING_PI after refused writes");
    env.host.read_expect(REG_CQ_CI, 0, 32'h1F, "CQ_CI after a refused write");
    stn_tb_cover::hit("ring_refusals");

    // Interrupt disabled: pending but no o_irq, then enabled
    wait_cq_pi(1, 1000000);
    env.cycles(4);
    env.host.read_expect(REG_IRQ_STATUS, 1, 32'h1, "IRQ_STATUS with IRQ_ENABLE clear");
    if (env.vif.irq) stn_tb_report::fail(long_job.num, "o_irq with IRQ_ENABLE clear", "0", "1");
    env.set_irq_enable(1'b1);
    env.cycles(4);
    if (!env.vif.irq) stn_tb_report::fail(long_job.num, "o_irq once enabled", "1", "0");
    env.consume_once();
    env.cycles(4);
    env.host.read_expect(REG_IRQ_STATUS, 0, 32'h1, "IRQ_STATUS after consuming");
    if (env.vif.irq) stn_tb_report::fail(long_job.num, "o_irq after consuming", "0", "1");
    stn_tb_cover::hit("irq_enable_toggle");

    // A completion without its IRQ bit raises nothing
    j = env.gen.make(K_MIN);
    j.d.irq = 1'b0;
    env.prepare(j);
    env.submit(j);
    wait_cq_pi(2, 200000);
    env.cycles(4);
    env.host.read_expect(REG_IRQ_STATUS, 0, 32'h1, "IRQ_STATUS for a job without IRQ");
    if (env.vif.irq) stn_tb_report::fail(j.num, "o_irq for a job without IRQ", "0", "1");
    env.consume_once();
    stn_tb_cover::hit("irq_bit_clear");

    // Full ring: CQ_CI + 16 is accepted, one more is not
    for (int i = 0; i < RING_SLOTS; i++) env.submit(valid_job(K_MIN), 1'b0);
    env.host.write_expect(REG_RING_PI, 32'((env.consumed + RING_SLOTS + 1) % 32), SLVERR,
                          "RING_PI 17 past CQ_CI");
    env.advance_pi();
    stn_tb_cover::hit("ring_full");
    env.consumer_paused = 1'b0;
    env.drain(800000);

    // Write served first when both are pending
    for (int value = 1; value >= 0; value--) begin
      write_beside_read(REG_IRQ_ENABLE, 32'(value), 4'hF, REG_IRQ_ENABLE,
                        "IRQ_ENABLE read beside a write", resp, resp, data);
      stn_tb_report::check_int(-1, "IRQ_ENABLE read beside a write", value, data[0]);
    end
    env.irq_enabled = 1'b0;

    // Long run of small jobs, so indices wrap modulo 32
    for (int i = 0; i < jobs; i++) begin
      j = valid_job(env.gen.chance(80) ? K_MIN : env.gen.pick_k(0));
      env.submit(j, env.gen.chance(50));
    end
    finish_jobs(1500000);
  endtask

  // RANDOM JOBS
  task random_jobs();
    int large_pct = env.range(3, 10);
    bit perm_changed = 1'b0;
    random_handshakes();
    env.mem.cfg.rd_lat_max = env.range(8, 160);
    env.mem.cfg.wr_lat_max = env.range(4, 120);
    env.host.max_delay = env.range(0, 4);
    if (env.gen.chance(50)) env.set_irq_enable(1'b1);
    for (int i = 0; i < jobs; i++) begin
      stn_tb_job j = valid_job(env.gen.pick_k(large_pct));
      env.submit(j, env.gen.chance(50));

      // A new column permutation once the ring has drained, at least once a run
      if (env.gen.chance(5) || (!perm_changed && i == jobs / 2)) begin
        perm_changed = 1'b1;
        env.advance_pi();
        env.drain(1500000);
        env.perm.shuffle();
        for (int p = 0; p < 32; p++) env.host.write_ok(REG_PERM_BASE + 12'(4 * p), 32'(env.perm[p]));
        stn_tb_cover::hit("perm_custom");
      end
    end
    finish_jobs(3000000);
  endtask

  // LATENCY
  task latency();
    stn_tb_job list[$];
    int        fd;
    longint    span;
    int        worst = 0;
    env.mem.cfg.set_fast();
    env.host.max_delay = 0;
    env.poll_gap = 0;
    for (int i = 0; i < jobs; i++) begin
      stn_tb_job j = env.gen.make(K_MAX);
      j.d.f = '0;
      j.d.ncb = CB_W'(stn_rm_model::kw(K_MAX));
      j.d.e = CB_W'(stn_rm_model::max_e(K_MAX, 0, int'(j.d.ncb)));
      j.d.iter_limit = ITER_W'(6);
      j.d.crc_stop = 1'b0;
      j.d.sign_count = '0;
      j.d.mode = MODE_LOG_MAP;
      j.d.sb_write = 1'b0;
      j.d.irq = 1'b0;
      j.es_n0 = 1.0 + 10.0 * $log10(real'(K_MAX) / real'(j.d.e));
      env.prepare(j);
      list.push_back(j);
    end
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    env.drain(2000000);

    fd = latency_file == "" ? 0 : $fopen(latency_file, "w");
    foreach (list[i]) begin
      string line = $sformatf("job %0d CYCLES %0d completed at cycle %0d", i,
                              list[i].cmpl[CMPL_CYCLES], list[i].done_cycle - list[0].submit_cycle);
      $display("%s", line);
      if (fd != 0) $fdisplay(fd, "%s", line);
      if (int'(list[i].cmpl[CMPL_CYCLES]) > worst) worst = int'(list[i].cmpl[CMPL_CYCLES]);
    end
    if (list.size() > 2) begin
      span = list[$].done_cycle - list[1].done_cycle;
      $display("steady state %0d cycles per job", span / (list.size() - 2));
      if (fd != 0) $fdisplay(fd, "steady state %0d cycles per job", span / (list.size() - 2));
    end
    if (fd != 0) $fclose(fd);
    if (worst > 26000) stn_tb_report::fail(-1, "CYCLES, K=6144 six iterations", "at most 26000",
                                           $sformatf("%0d", worst));
    env.final_checks();
  endtask
  // SEVERAL HALTS BEFORE ONE RESUME
  function stn_tb_job halting_param(int variant);
    stn_tb_job j = env.gen.make(env.gen.pick_k(10));
    j.d.sb_write = 1'b1;
    case (variant % 3)
      0: begin
        j.d.k = K_W'(44);
        j.what = "K not in the table, SB_WRITE";
      end
      1: begin
        j.d.iter_limit = '0;
        j.what = "iteration limit 0, SB_WRITE";
      end
      default: begin
        j.d.f2 = j.d.f2 + 1'b1;
        j.what = "(f1, f2) not a permutation, SB_WRITE";
      end
    endcase
    env.prepare_invalid(j);
    env.expect_result(j);
    if (!j.exp.halt) stn_tb_report::fail(j.num, {"model halt for ", j.what}, "1", "0");
    return j;
  endfunction

  // An LLR read error late in the walk, so later jobs have time to be dispatched
  function stn_tb_job halting_llr_error();
    stn_tb_job j = env.gen.make(K_MAX);
    bit [31:0] fault_addr;
    j.d.sb_write = 1'b1;
    env.prepare(j);
    fault_addr = j.d.llr_addr + 32'((int'(j.d.e) - 1) / 8 * 8 - 8 * env.range(0, 20));
    env.inject(j, STREAM_LLR_RD, fault_addr, env.gen.chance(50));
    j.what = "LLR read error near the end";
    return j;
  endfunction

  function stn_tb_job halting_sbwr_error();
    stn_tb_job j = env.gen.make(K_MAX);
    bit [31:0] fault_addr;
    j.d.sb_write = 1'b1;
    env.prepare(j);
    fault_addr = j.d.sb_out_addr + 32'((int'(j.d.ncb) * env.range(50, 95) / 100) / 8 * 8);
    env.inject(j, STREAM_SB_WR, fault_addr, env.gen.chance(50));
    j.what = "soft-buffer write error";
    return j;
  endfunction

  // Submits a group with one RING_PI write. Each RESUME waits for the jobs dispatched before
  // its halt and a hold, and serves every halting job among them.
  task halt_group(stn_tb_job group[$]);
    int expected = 0;
    int resumes = 0;
    for (int i = 0; i < 3; i++) group.push_back(valid_job(env.gen.pick_k(10)));
    foreach (group[i]) begin
      env.submit(group[i], 1'b0);
      if (group[i].exp.halt) expected++;
    end
    env.advance_pi();
    while (env.halts.size() != 0 && resumes < expected) begin
      hold_then_resume(env.jobs[env.halts[0]], env.range(500, 3000));
      resumes++;
    end
    env.drain(1500000);
    check_fault_fired(group[0]);
    $display("%0d halting jobs served by %0d RESUME writes", expected, resumes);
  endtask

  task halt_several();
    stn_tb_job group[$];
    env.auto_resume = 1'b0;

    // Two parameter errors one after the other
    group.push_back(halting_param(env.range(0, 2)));
    group.push_back(halting_param(env.range(0, 2)));
    halt_group(group);

    // An LLR read error, then a parameter error
    group.delete();
    group.push_back(halting_llr_error());
    group.push_back(halting_param(env.range(0, 2)));
    halt_group(group);

    // A soft-buffer write error, then a valid job and a parameter error
    group.delete();
    group.push_back(halting_sbwr_error());
    group.push_back(valid_job(K_MIN));
    group.push_back(halting_param(env.range(0, 2)));
    halt_group(group);

    finish_jobs(100000);
  endtask

  // NOISELESS CHANNEL
  // Rate 1/3 with every channel value saturated and no early stop, so the a-priori values
  // saturate in the later half-iterations. The decoded bits must be the transmitted ones.
  function stn_tb_job strong_job(int k, dec_mode_e mode, bit zero_block);
    stn_tb_job j = env.gen.make(k);
    j.d.f = '0;
    j.d.ncb = CB_W'(stn_rm_model::kw(k));
    j.d.e = CB_W'(3 * (k + 4));
    j.d.crc_stop = 1'b0;
    j.d.sign_count = '0;
    j.d.iter_limit = ITER_W'(ITER_MAX);
    j.d.mode = mode;
    j.noiseless = 1'b1;
    j.check_info = 1'b1;
    j.what = zero_block ? "noiseless, all-zero block" : "noiseless";
    if (zero_block) begin
      j.info = new[k];
      env.gen.send(j);
    end else begin
      env.gen.make_llr(j);
    end
    env.prepare_sent(j);
    return j;
  endfunction

  // A noiseless block whose parity-2 values are those of the block with the bits at
  // decoder-2 stages j and j + 7 flipped. That weight-2 input ends in the trellis after seven
  // stages, because the feedback is 1 + D^2 + D^3, so parity 2 differs in a few places only.
  // Decoder 1 and the systematic values still back the block, so at those two bits the
  // last half-iteration sees Ls + La = 158, cut to 88. The differing parity values of
  // decoder 2 then outweigh the cut sum and decide both bits, which they could not do
  // against 158. The expected bits come from the model as for every job.
  function stn_tb_job limit_job(int k, dec_mode_e mode);
    stn_tb_job j = strong_job(k, mode, 1'b0);
    int        d0[];
    int        d1[];
    int        d2[];
    int        flip0[];
    int        flip1[];
    int        flip2[];
    bit        flipped[];
    bit        once[];
    bit        e_bits[];
    int        stage = env.range(0, k - 20);
    int        n = stn_tb_jobgen::non_null(k, 0, int'(j.d.ncb), j.perm);
    j.d.esd_en = 1'b0;
    flipped = j.info;
    flipped[stn_qpp_table::pi(k, int'(j.d.f1), int'(j.d.f2), stage)] ^= 1'b1;
    flipped[stn_qpp_table::pi(k, int'(j.d.f1), int'(j.d.f2), stage + 7)] ^= 1'b1;
    stn_channel::encode(k, 0, int'(j.d.f1), int'(j.d.f2), j.info, d0, d1, d2);
    stn_channel::encode(k, 0, int'(j.d.f1), int'(j.d.f2), flipped, flip0, flip1, flip2);

    // Parity 2 and the decoder-2 tail of the flipped block
    for (int i = 0; i < k; i++) d2[i] = flip2[i];
    for (int i = k + 2; i < k + 4; i++) begin
      d0[i] = flip0[i];
      d1[i] = flip1[i];
      d2[i] = flip2[i];
    end
    stn_channel::rate_match(k, 0, int'(j.d.e) < n ? int'(j.d.e) : n, int'(j.d.ncb), int'(j.d.rv),
                            j.perm, d0, d1, d2, once);
    e_bits = new[int'(j.d.e)];
    foreach (e_bits[i]) e_bits[i] = once[i%n];
    env.gen.noiseless(e_bits, j.seed, j.llr);
    j.check_info = 1'b0;
    j.what = $sformatf("noiseless, parity 2 of the block with decoder-2 stages %0d and %0d flipped",
                       stage, stage + 7);
    env.prepare_sent(j);
    return j;
  endfunction

  // METRIC SPREAD AT THE LIMIT
  // The last half-iteration of the model is run again on its own inputs through the forward
  // recursion of the decoder note, in exact integers, once with Ls + La limited to 88 and
  // once without. The spread is the largest difference between the two candidates of one
  // add-compare-select, which the modular comparison must resolve. With the limit it is at
  // most 3 (88 + 31) = 357. Returns the spread without the limit and counts the stages
  // whose decoded bit goes against an Ls + La beyond the limit.
  function int limit_spread(stn_tb_job j, output int spread_limited, output int against);
    int               k = int'(j.d.k);
    int               d0[];
    int               d1[];
    int               d2[];
    byte              none[];
    byte              soft_buffer[];
    bit               hard[];
    stop_reason_e     stop;
    crc_result_e      crc;
    int               half;
    stn_decode_trace  trace = new();
    stn_half_record   last;
    stn_half_record   previous;
    int               spread[2] = '{0, 0};
    int               alpha[2][8];
    int               next_state[8][2];
    int               parity[8][2];
    bit               max_log = j.d.mode == MODE_MAX_LOG;
    trace.detail = 1'b1;
    against = 0;
    stn_rm_model::recover(k, int'(j.d.f), int'(j.d.e), int'(j.d.ncb), int'(j.d.rv), j.perm, j.llr,
                          none, d0, d1, d2, soft_buffer);
    stn_turbo_model::decode(j.d, d0, d1, d2, hard, stop, crc, half, trace);
    if (trace.half.size() < 2) begin
      spread_limited = 0;
      return 0;
    end
    last = trace.half[trace.half.size() - 1];
    previous = trace.half[trace.half.size() - 2];

    // Trellis of the decoder note
    for (int s = 0; s < 8; s++) begin
      for (int u = 0; u < 2; u++) begin
        int a = u ^ ((s >> 1) & 1) ^ (s & 1);
        next_state[s][u] = 4 * a + (s >> 1);
        parity[s][u] = a ^ ((s >> 2) & 1) ^ (s & 1);
      end
    end
    for (int v = 0; v < 2; v++) for (int s = 0; s < 8; s++) alpha[v][s] = (s == 0) ? 0 : FLOOR;

    for (int stage = 0; stage < k; stage++) begin
      int position = last.dec == 0 ? stage
                     : stn_qpp_table::pi(k, int'(j.d.f1), int'(j.d.f2), stage);
      int ls = d0[position];
      int lp = last.dec == 0 ? d1[stage] : d2[stage];
      int la = previous.ext[position];
      if ((ls + la > LIMIT && last.hard[position])
          || (ls + la < -LIMIT && !last.hard[position])) begin
        against++;
      end
      for (int v = 0; v < 2; v++) begin
        int g = v == 0 ? ((ls + la > LIMIT) ? LIMIT : (ls + la < -LIMIT)
                          ? -LIMIT : ls + la) : ls + la;
        int c[8];
        int best;
        for (int s = 0; s < 8; s++) c[s] = -100000;
        for (int s = 0; s < 8; s++) begin
          for (int u = 0; u < 2; u++) begin
            int sn = next_state[s][u];
            int candidate = alpha[v][s] + (u == 0 ? g : 0) + (parity[s][u] == 0 ? lp : 0);
            if (c[sn] == -100000) begin
              c[sn] = candidate;
            end else begin
              int d = c[sn] - candidate;
              int magnitude = d < 0 ? -d : d;
              if (magnitude > spread[v]) spread[v] = magnitude;
              c[sn] = (d >= 0 ? c[sn] : candidate) + (max_log ? 0 : stn_siso_model::correction(d));
            end
          end
        end
        best = c[0];
        for (int s = 1; s < 8; s++) if (c[s] > best) best = c[s];
        for (int s = 0; s < 8; s++) alpha[v][s] = c[s] - best;
      end
    end
    spread_limited = spread[0];
    return spread[1];
  endfunction

  // The spread the limit guards: without it the same inputs would exceed 357
  function void check_limit_spread(stn_tb_job j, bit required);
    int spread_limited;
    int against;
    int spread_free = limit_spread(j, spread_limited, against);
    $display("STRONG job %0d: spread %0d at the limit, %0d without it, %0d bits against Ls + La beyond it",
             j.num, spread_limited, spread_free, against);
    if (spread_free > 3 * (LIMIT + CHANNEL_LIMIT)) stn_tb_cover::hit("strong_limit_spread");
    if (against > 0) stn_tb_cover::hit("strong_limit_decides");
    if (!required) return;
    if (spread_free <= 3 * (LIMIT + CHANNEL_LIMIT)) begin
      stn_tb_report::fail(j.num, "test precondition: spread without the limit in the last half-iteration",
                          $sformatf("above %0d", 3 * (LIMIT + CHANNEL_LIMIT)),
                          $sformatf("%0d", spread_free));
    end
    if (against == 0) begin
      stn_tb_report::fail(j.num, "test precondition: decoded bit against Ls + La beyond the limit",
                          "at least one", "none");
    end
  endfunction

  task strong_channel();
    int        sizes[3] = '{40, 1056, 6144};
    stn_tb_job list[$];
    foreach (sizes[s]) begin
      for (int m = 0; m < 2; m++) begin
        for (int zero = 0; zero < 2; zero++) begin
          list.push_back(strong_job(sizes[s], m == 0 ? MODE_LOG_MAP : MODE_MAX_LOG, zero == 1));
        end
        list.push_back(limit_job(sizes[s], m == 0 ? MODE_LOG_MAP : MODE_MAX_LOG));
        check_limit_spread(list[list.size() - 1], 1'b1);
      end
    end
    for (int i = 0; i < jobs; i++) begin
      list.push_back(strong_job(env.gen.pick_k(5), env.gen.chance(50) ? MODE_MAX_LOG : MODE_LOG_MAP,
                                env.gen.chance(20)));
    end
    foreach (list[i]) if (list[i].check_info) check_limit_spread(list[i], 1'b0);
    list.shuffle();
    submit_all(list);
    finish_jobs(2000000);
  endtask

  // RETRANSMISSIONS WITHOUT COMBINING
  // One block sent as rv 0, 2, 3 and 1, each a first transmission with its own soft buffer
  task rv_sequence();
    int        rvs[4] = '{0, 2, 3, 1};
    stn_tb_job first = env.gen.make(env.gen.pick_k(10));
    first.d.sb_write = 1'b1;
    env.gen.make_llr(first);
    foreach (rvs[i]) begin
      stn_tb_job j = env.gen.copy(first);
      j.d.rv = 2'(rvs[i]);
      j.d.e = CB_W'(env.range(int'(j.d.k) / 3,
                              stn_rm_model::max_e(int'(j.d.k), int'(j.d.f), int'(j.d.ncb))));
      j.es_n0 = env.range(0, 40) / 10.0
                + 10.0 * $log10(real'(int'(j.d.k) - int'(j.d.f)) / real'(j.d.e));
      j.what = $sformatf("block of job %0d, rv %0d", first.num, rvs[i]);
      env.gen.send(j);
      env.prepare_sent(j);
      env.submit(j, env.gen.chance(50));
    end
    stn_tb_cover::hit("rv_sequence");
  endtask

  // Two jobs of one block back to back, the first running its full limit, so the second
  // starts on a memory full of the first one's extrinsics, hard bits and boundaries
  task same_block_pair();
    stn_tb_job first = env.gen.make(env.gen.pick_k(10));
    stn_tb_job second;
    first.d.iter_limit = ITER_W'(ITER_MAX);
    first.d.crc_stop = 1'b0;
    first.d.sign_count = '0;
    first.what = "first of a pair";
    env.prepare(first);
    second = env.gen.copy(first);
    second.d.iter_limit = ITER_W'(env.range(1, 3));
    second.d.sign_count = SIGN_W'(env.range(0, 1));
    second.d.crc_stop = env.gen.chance(50);
    if (env.gen.chance(30)) second.d.mode = second.d.mode == MODE_LOG_MAP ? MODE_MAX_LOG : MODE_LOG_MAP;
    if (env.gen.chance(50)) begin
      second.llr = first.llr;
      second.what = $sformatf("bytes of job %0d again", first.num);
    end else begin
      second.d.rv = 2'(env.range(0, 3));
      second.what = $sformatf("block of job %0d, new noise", first.num);
      env.gen.send(second);
    end
    env.prepare_sent(second);
    env.submit(first, 1'b0);
    env.submit(second, 1'b1);
    stn_tb_cover::hit("same_block_pair");
  endtask

  task retransmit();
    random_handshakes();
    env.host.max_delay = env.range(0, 4);
    for (int i = 0; i < jobs; i++) begin
      if (i % 2 == 0) rv_sequence();
      else same_block_pair();
    end
    finish_jobs(3000000);
  endtask

  // RESET AGAINST AXI4 TRAFFIC
  // Pauses the consumer so the host is free for an access in the first cycle out of reset
  task quiet_host();
    env.consumer_paused = 1'b1;
    while (env.consumer_busy) env.cycles(1);
  endtask

  // Submits one job with its first descriptor word in the first cycle out of reset, then lets
  // it and the jobs after it finish
  task submit_after_reset(string what);
    stn_tb_job list[$];
    stn_tb_job j = env.gen.make(env.gen.pick_k(10));
    j.d.sb_write = 1'b1;
    env.prepare(j);
    j.what = {"first job after ", what};
    env.submit(j, 1'b1, 1'b1);
    env.consumer_paused = 1'b0;
    for (int i = 0; i < 3; i++) list.push_back(valid_job(env.gen.pick_k(10)));
    submit_all(list);
    env.drain(1500000);
  endtask

  task reset_with_open(bit reads, int reads_wanted, string what);
    stn_tb_job list[$];
    longint    deadline;
    for (int i = 0; i < 6; i++) begin
      stn_tb_job j = env.gen.make(env.gen.chance(50) ? K_MAX : env.gen.pick_k(30));
      j.d.sb_write = 1'b1;
      env.prepare(j);
      list.push_back(j);
    end
    submit_all(list);
    quiet_host();
    deadline = env.vif.cycle + 400000;
    while (env.vif.cycle < deadline && (reads ? env.mem.reads_open < 2 : env.mem.w_q.size() == 0)) begin
      @(posedge env.vif.i_clk);
    end
    env.mem.reset_reads_open = 0;
    env.mem.reset_writes_open = 0;
    env.reset_dut(env.range(1, 4));
    $display("RESET %s: %0d read and %0d write bursts open", what, env.mem.reset_reads_open,
             env.mem.reset_writes_open);
    stn_tb_report::check_int(-1, {"open at ", what}, 1, reads ? env.mem.reset_reads_open > 0
                             : env.mem.reset_writes_open > 0);
    if (reads && env.mem.reset_reads_open < reads_wanted) begin
      stn_tb_report::fail(-1, {"test precondition: read bursts open at ", what},
                          $sformatf("at least %0d", reads_wanted),
                          $sformatf("%0d", env.mem.reset_reads_open));
    end
    stn_tb_cover::hit(reads ? "reset_reads_open" : "reset_writes_open");
    submit_after_reset(what);
  endtask

  task reset_axi();
    env.mem.cfg.rd_lat_min = 40;
    env.mem.cfg.rd_lat_max = 120;
    env.mem.cfg.r_valid_pct = 30;
    reset_with_open(1'b1, 2, "a reset with read bursts open");
    env.mem.cfg = new();
    env.mem.cfg.set_write_backpressure();
    reset_with_open(1'b0, 0, "a reset with a write burst open");
    env.mem.cfg = new();
    reset_with_open(env.gen.chance(50), 1, "a reset under ordinary traffic");
    finish_jobs(100000);
  endtask

endclass
