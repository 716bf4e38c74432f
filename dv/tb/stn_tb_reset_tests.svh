// RESETS IN MID-TRAFFIC
class stn_tb_reset_tests extends stn_tb_limit_tests;
  localparam int IDS = 1 << AXI_ID_W;
  localparam int QUIET_CYCLES = 300;  // bus watched after a reset before new jobs

  // STATE AT THE LAST RESET
  int     open_reads[IDS];  // read bursts with beats still to come
  int     open_writes[IDS];  // write bursts with an address or response to move
  int     reads_open;
  int     w_ahead;  // W beats taken ahead of their address
  bit     axil_r_held;  // AXI4-Lite RVALID waiting for RREADY
  bit     axil_b_held;
  bit     axil_w_alone;  // the W of a write taken without its AW
  longint reset_mem_cycle;  // memory-model cycle of the first cycle out of reset
  int     resets;

  // HOST ACCESS OPEN AT A RESET
  bit     aw_taken;
  bit     w_taken;
  bit     b_seen;
  bit     r_seen;

  function new(stn_tb_env env, int jobs, string latency_file);
    super.new(env, jobs, latency_file);
  endfunction

  virtual task run(string name);
    case (name)
      "reset_phases": reset_phases();
      "reset_random": reset_random();
      "reset_host": reset_host();
      default: super.run(name);
    endcase
  endtask

  // RESET AND WHAT IT CUT
  // The memory model is read half a cycle after reset is driven low, before the edge that
  // samples it, so the state is the one the block had at the reset
  task reset_block(int hold_cycles, string what);
    fork
      env.reset_dut(hold_cycles);
      begin
        @(posedge env.vif.i_clk);
        @(negedge env.vif.i_clk);
        snapshot();
      end
    join
    reset_mem_cycle = env.mem.cycle;
    resets++;
    $display("RESET %0d at cycle %0d for %0d cycles, %s: %s", resets, env.vif.cycle, hold_cycles,
             what, describe_snapshot());
    cover_snapshot();
    fork
      first_cycle_rready();
    join_none
    aw_taken = 1'b0;
    w_taken = 1'b0;
    b_seen = 1'b0;
    r_seen = 1'b0;
  endtask

  // The interface note has RREADY high while the block is out of reset, and the protocol
  // checker holds it from the second cycle on. What the first cycle shows is counted only.
  task first_cycle_rready();
    @(posedge env.vif.i_clk);
    stn_tb_cover::hit(env.mem.vif.rready ? "reset_rready_first_cycle_high"
                                         : "reset_rready_first_cycle_low");
  endtask

  function string describe_snapshot();
    string text = "";
    for (int id = 0; id < IDS; id++) begin
      if (open_reads[id] != 0) text = {text, $sformatf(" AR ID %0d x%0d", id, open_reads[id])};
      if (open_writes[id] != 0) text = {text, $sformatf(" AW ID %0d x%0d", id, open_writes[id])};
    end
    if (w_ahead != 0) text = {text, $sformatf(" W ahead x%0d", w_ahead)};
    if (axil_r_held) text = {text, " AXI4-Lite R held"};
    if (axil_b_held) text = {text, " AXI4-Lite B held"};
    if (aw_taken && !w_taken) text = {text, " AXI4-Lite AW alone"};
    if (w_taken && !aw_taken) text = {text, " AXI4-Lite W alone"};
    return text == "" ? "nothing open" : {"open", text};
  endfunction

  function void snapshot();
    foreach (open_reads[id]) begin
      open_reads[id] = env.mem.r_q[id].size();
      open_writes[id] = env.mem.b_q[id].size();
    end
    foreach (env.mem.aw_q[i]) open_writes[env.mem.aw_q[i].id]++;
    reads_open = env.mem.reads_open;
    w_ahead = env.mem.w_q.size() - env.mem.aw_beats();
    if (w_ahead < 0) w_ahead = 0;
    axil_r_held = r_seen;
    axil_b_held = b_seen;
    axil_w_alone = w_taken && !aw_taken;
  endfunction

  function void cover_snapshot();
    for (int id = 0; id < IDS; id++) begin
      if (open_reads[id] != 0) stn_tb_cover::hit($sformatf("reset_open_ar_id%0d", id));
      if (open_writes[id] != 0) stn_tb_cover::hit($sformatf("reset_open_aw_id%0d", id));
    end
    if (reads_open == READS_OUTSTANDING) stn_tb_cover::hit("reset_reads_open8");
    if (w_ahead != 0) stn_tb_cover::hit("reset_w_ahead_of_aw");
    if (axil_r_held) stn_tb_cover::hit("reset_axil_r_held");
    if (axil_b_held) stn_tb_cover::hit("reset_axil_b_held");
    if (aw_taken && !w_taken) stn_tb_cover::hit("reset_axil_aw_alone");
    if (w_taken && !aw_taken) stn_tb_cover::hit("reset_axil_w_alone");
  endfunction

  function int open_total();
    int count = w_ahead;
    foreach (open_reads[id]) count += open_reads[id] + open_writes[id];
    return count;
  endfunction

  // Bursts the block started since the last reset
  function int bursts_since_reset();
    int count = 0;
    foreach (env.mem.ar_log[i]) if (env.mem.ar_log[i].cycle >= reset_mem_cycle) count++;
    foreach (env.mem.aw_log[i]) if (env.mem.aw_log[i].cycle >= reset_mem_cycle) count++;
    return count;
  endfunction

  // Write bursts of one ID with an address or response still to move
  function int writes_open(int id);
    int count = env.mem.b_q[id].size();
    foreach (env.mem.aw_q[i]) if (env.mem.aw_q[i].id == id) count++;
    return count;
  endfunction

  // RESET STATE
  // Every register of the table against its reset value. Only the fields the table names
  // are compared, because it gives no value for the other bits.
  task check_registers(string what, bit irq_enable = 1'b0, int perm_index = -1,
                       int perm_value = 0);
    bit [31:0] data;
    int        resp;
    env.host.read_expect(REG_ID, BLOCK_ID, '1, {"ID after ", what});
    env.host.read_expect(REG_VERSION, BLOCK_VERSION, '1, {"VERSION after ", what});
    env.host.read_expect(REG_STATUS, 0, 32'h3, {"STATUS after ", what});
    env.host.read_expect(REG_IRQ_ENABLE, 32'(irq_enable), 32'h1, {"IRQ_ENABLE after ", what});
    env.host.read_expect(REG_IRQ_STATUS, 0, 32'h1, {"IRQ_STATUS after ", what});
    env.host.read_expect(REG_RING_PI, 0, 32'h1F, {"RING_PI after ", what});
    env.host.read_expect(REG_DISPATCH_IDX, 0, 32'h1F, {"DISPATCH_IDX after ", what});
    env.host.read_expect(REG_CQ_PI, 0, 32'h1F, {"CQ_PI after ", what});
    env.host.read_expect(REG_CQ_CI, 0, 32'h1F, {"CQ_CI after ", what});
    env.host.read_expect(REG_HALT, 0, 32'h1F01, {"HALT after ", what});
    env.host.read(REG_RESUME, data, resp);
    stn_tb_report::check_hex(-1, {"read of RESUME after ", what}, 0, data);
    for (int i = 0; i < 32; i++) begin
      int expected = i == perm_index ? perm_value : stn_tb_jobgen::STANDARD_PERM[i];
      env.host.read_expect(REG_PERM_BASE + 12'(4 * i), 32'(expected), 32'h1F,
                           $sformatf("PERM[%0d] after %s", i, what));
    end
    if (env.vif.irq) stn_tb_report::fail(-1, {"o_irq after ", what}, "0", "1");
  endtask

  // An empty ring gives every slot to the host, and the indices refuse what they must
  task check_ring_empty(string what);
    bit [31:0] data;
    int        resp;
    for (int slot = 0; slot < RING_SLOTS; slot++) begin
      bit [31:0] value = env.rng.next32();
      env.host.write_expect(desc_addr(slot, DESC_WORDS - 1), value, OKAY,
                            $sformatf("slot %0d after %s", slot, what));
      env.host.read_expect(desc_addr(slot, DESC_WORDS - 1), value, '1,
                           $sformatf("descriptor word of slot %0d written after %s", slot, what));
    end
    env.host.write_expect(REG_CQ_CI, 32'h1, SLVERR, {"CQ_CI past CQ_PI after ", what});
    env.host.write_expect(REG_RING_PI, 32'(RING_SLOTS + 1), SLVERR,
                          {"RING_PI of 17 with CQ_CI at 0 after ", what});
    env.host.read(REG_CMPL_BASE + 12'(64 * env.range(0, RING_SLOTS - 1)), data, resp);
    stn_tb_report::check_int(-1, {"RRESP of a completion word after ", what}, OKAY, resp);
    env.host.read_expect(REG_RING_PI, 0, 32'h1F, {"RING_PI after refused writes after ", what});
    env.host.read_expect(REG_CQ_CI, 0, 32'h1F, {"CQ_CI after refused writes after ", what});
    stn_tb_cover::hit("reset_ring_empty_checked");
  endtask

  // No burst until new jobs arrive
  task check_bus_quiet(string what);
    env.cycles(QUIET_CYCLES);
    stn_tb_report::check_int(-1, {"AXI4 bursts in the cycles after ", what}, 0,
                             bursts_since_reset());
    if (!env.mem.idle()) stn_tb_report::fail(-1, {"AXI4 after ", what}, "idle", "transfers open");
  endtask

  // FIRST CYCLE OUT OF RESET
  // One of four accesses is presented in the first cycle. A job's first descriptor word
  // makes the block busy at once, so the register check runs after the others only.
  task first_access(string what, bit allow_job = 1'b1, int chosen = -1);
    int kind = chosen >= 0 ? chosen : env.range(0, allow_job ? 3 : 2);
    case (kind)
      0: begin
        first_cycle_access(REG_IRQ_ENABLE, 32'h1, REG_RING_PI, 32'h0, what);
        env.irq_enabled = 1'b1;
        env.cycles(4);
        if (env.vif.irq) begin
          stn_tb_report::fail(-1, {"o_irq with IRQ_ENABLE set after ", what}, "0", "1");
        end
        check_registers(what, 1'b1);
        env.set_irq_enable(1'b0);
      end
      1: begin
        int index = env.range(0, 31);
        int value = (stn_tb_jobgen::STANDARD_PERM[index] + env.range(1, 31)) % 32;
        first_cycle_access(REG_PERM_BASE + 12'(4 * index), 32'(value), REG_ID, BLOCK_ID, what);
        check_registers(what, 1'b0, index, value);
        env.host.write_ok(REG_PERM_BASE + 12'(4 * index), 32'(stn_tb_jobgen::STANDARD_PERM[index]));
      end
      2: begin
        int        slot = env.range(0, RING_SLOTS - 1);
        bit [31:0] value = env.rng.next32();
        first_cycle_access(desc_addr(slot, DESC_TAG), value, REG_CQ_PI, 32'h0, what);
        env.host.read_expect(desc_addr(slot, DESC_TAG), value, '1,
                             {"descriptor word written in the first cycle after ", what});
        check_registers(what);
        check_ring_empty(what);
      end
      default: begin
        stn_tb_job j = valid_job(env.gen.pick_k(0));
        j.what = {"first job after ", what};
        env.submit(j, 1'b1, 1'b1);
        stn_tb_cover::hit("reset_first_cycle_descriptor");
      end
    endcase
    if (kind != 3) check_bus_quiet(what);
  endtask

  // HOST ACCESSES CUT BY A RESET
  // Each runs until the reset and leaves the port idle. The flags say how far it got.
  task write_until_reset(bit [11:0] addr, bit [31:0] data, bit send_aw, bit send_w);
    env.host.write_lock.get();
    aw_taken = 1'b0;
    w_taken = 1'b0;
    b_seen = 1'b0;
    env.vif.awaddr <= addr;
    env.vif.awprot <= '0;
    env.vif.wdata <= data;
    env.vif.wstrb <= 4'hF;
    env.vif.awvalid <= send_aw;
    env.vif.wvalid <= send_w;
    env.vif.bready <= 1'b0;
    forever begin
      @(posedge env.vif.i_clk);
      if (!env.vif.rst_n) break;
      if (env.vif.awvalid && env.vif.awready) begin
        aw_taken = 1'b1;
        env.vif.awvalid <= 1'b0;
      end
      if (env.vif.wvalid && env.vif.wready) begin
        w_taken = 1'b1;
        env.vif.wvalid <= 1'b0;
      end
      if (env.vif.bvalid) b_seen = 1'b1;
    end
    env.vif.awvalid <= 1'b0;
    env.vif.wvalid <= 1'b0;
    env.host.write_lock.put();
  endtask

  task read_until_reset(bit [11:0] addr);
    env.host.read_lock.get();
    r_seen = 1'b0;
    env.vif.araddr <= addr;
    env.vif.arprot <= '0;
    env.vif.arvalid <= 1'b1;
    env.vif.rready <= 1'b0;
    forever begin
      @(posedge env.vif.i_clk);
      if (!env.vif.rst_n) break;
      if (env.vif.arvalid && env.vif.arready) env.vif.arvalid <= 1'b0;
      if (env.vif.rvalid) r_seen = 1'b1;
    end
    env.vif.arvalid <= 1'b0;
    env.host.read_lock.put();
  endtask

  // A write and a read presented in the cycle reset is asserted and held through it. The
  // protocol checker fails if the block takes either in reset. Both must be served after.
  task access_across_reset(bit [11:0] write_addr, bit [31:0] write_data, bit [11:0] read_addr,
                           output int write_resp, output int read_resp, output bit [31:0] data);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit ar_done = 1'b0;
    bit b_done = 1'b0;
    bit r_done = 1'b0;
    env.host.write_lock.get();
    env.host.read_lock.get();
    write_resp = ABORT;
    read_resp = ABORT;
    data = '0;
    env.vif.awaddr <= write_addr;
    env.vif.wdata <= write_data;
    env.vif.wstrb <= 4'hF;
    env.vif.araddr <= read_addr;
    env.vif.awvalid <= 1'b1;
    env.vif.wvalid <= 1'b1;
    env.vif.arvalid <= 1'b1;
    env.vif.bready <= 1'b1;
    env.vif.rready <= 1'b1;
    while (!(b_done && r_done)) begin
      @(posedge env.vif.i_clk);
      if (!env.vif.rst_n) continue;
      if (env.vif.awvalid && env.vif.awready) aw_done = 1'b1;
      if (env.vif.wvalid && env.vif.wready) w_done = 1'b1;
      if (env.vif.arvalid && env.vif.arready) ar_done = 1'b1;
      if (env.vif.bvalid && env.vif.bready) begin
        b_done = 1'b1;
        write_resp = int'(env.vif.bresp);
      end
      if (env.vif.rvalid && env.vif.rready) begin
        r_done = 1'b1;
        read_resp = int'(env.vif.rresp);
        data = env.vif.rdata;
      end
      env.vif.awvalid <= !aw_done;
      env.vif.wvalid <= !w_done;
      env.vif.arvalid <= !ar_done;
      env.vif.bready <= !b_done;
      env.vif.rready <= !r_done;
    end
    env.vif.awvalid <= 1'b0;
    env.vif.wvalid <= 1'b0;
    env.vif.arvalid <= 1'b0;
    env.vif.bready <= 1'b0;
    env.vif.rready <= 1'b0;
    env.host.read_lock.put();
    env.host.write_lock.put();
  endtask

  // Waits for the response of an access left open, RVALID when read is set, else BVALID
  task wait_response(bit read, string what);
    longint deadline = env.vif.cycle + 200;
    while (!(read ? r_seen : b_seen) && env.vif.cycle < deadline) @(posedge env.vif.i_clk);
    if (!(read ? r_seen : b_seen)) begin
      stn_tb_report::fail(-1, {"test precondition: ", what}, "reached", "not reached");
    end
  endtask

  // RESET AGAINST THE HOST PORT
  task reset_host();
    int        saved_delay;
    int        write_resp;
    int        read_resp;
    bit [31:0] data;
    stn_tb_job list[$];

    // Reset alone, the longest hold first
    env.reset_dut(env.range(12, 20));
    stn_tb_cover::hit("reset_alone");
    first_access("a long reset alone", 1'b0);

    // W alone, then AW alone after the reset. A block that kept the old data would answer
    // the new address at once and write 1 into IRQ_ENABLE.
    fork
      write_until_reset(REG_IRQ_ENABLE, 32'h1, 1'b0, 1'b1);
      begin
        env.cycles(env.range(2, 6));
        reset_block(env.range(1, 3), "W presented alone");
      end
    join
    if (!axil_w_alone) begin
      stn_tb_report::fail(-1, "test precondition: W taken alone before the reset", "taken",
                          "not taken");
    end
    env.host.write(REG_IRQ_ENABLE, 32'h0, write_resp, 4'hF, 0, 6);
    stn_tb_report::check_int(-1, "BRESP of AW alone after a reset with W open", OKAY, write_resp);
    check_registers("a reset with W open");

    // A read answered and held by RREADY low, then a read of another register in the first
    // cycle. The checker fails on R data with no read open after the reset.
    fork
      read_until_reset(REG_ID);
      begin
        wait_response(1'b1, "AXI4-Lite R waiting at the reset");
        env.cycles(env.range(0, 3));
        reset_block(env.range(1, 3), "R held by RREADY");
      end
    join
    first_cycle_access(REG_IRQ_ENABLE, 32'h0, REG_VERSION, BLOCK_VERSION, "a reset with R held");
    check_registers("a reset with R held");

    // A write answered and held by BREADY low
    env.set_irq_enable(1'b1);
    fork
      write_until_reset(REG_IRQ_ENABLE, 32'h0, 1'b1, 1'b1);
      begin
        wait_response(1'b0, "AXI4-Lite B waiting at the reset");
        env.cycles(env.range(0, 3));
        reset_block(env.range(1, 3), "B held by BREADY");
      end
    join
    first_cycle_access(REG_CQ_CI, 32'h0, REG_IRQ_ENABLE, 32'h0, "a reset with B held");
    check_registers("a reset with B held");

    // A write and a read presented in the first reset cycle and held through a reset of up
    // to eight cycles. IRQ_ENABLE is set before, so its read shows that it was served after.
    env.set_irq_enable(1'b1);
    fork
      begin
        @(posedge env.vif.i_clk);
        access_across_reset(REG_PERM_BASE + 12'(4 * 20), 32'h7, REG_IRQ_ENABLE, write_resp,
                            read_resp, data);
      end
      reset_block(env.range(1, 8), "a write and a read held through it");
    join
    stn_tb_report::check_int(-1, "BRESP of a write held through reset", OKAY, write_resp);
    stn_tb_report::check_int(-1, "RRESP of a read held through reset", OKAY, read_resp);
    stn_tb_report::check_hex(-1, "IRQ_ENABLE read held through reset", 0, data & 32'h1);
    stn_tb_cover::hit("reset_axil_held_through");
    check_registers("a reset with accesses held through it", 1'b0, 20, 7);
    env.host.write_ok(REG_PERM_BASE + 12'(4 * 20), 32'(stn_tb_jobgen::STANDARD_PERM[20]));

    // Two resets one cycle apart, a write and a read presented in the cycle between. They
    // may be taken or cut, but the state after the second reset is the reset state.
    env.set_irq_enable(1'b1);
    env.reset_dut(env.range(1, 3));
    saved_delay = env.host.max_delay;
    env.host.max_delay = 0;
    fork
      env.host.write(REG_PERM_BASE + 12'(4 * 4), 32'h9, write_resp, 4'hF, 0, 0);
      env.host.read(REG_IRQ_ENABLE, data, read_resp);
      reset_block(env.range(1, 3), "a reset in the first cycle after a reset");
    join
    env.host.max_delay = saved_delay;
    stn_tb_cover::hit("reset_back_to_back");
    first_access("two resets one cycle apart", 1'b0);
    check_ring_empty("two resets one cycle apart");

    // Jobs after all of it
    for (int i = 0; i < jobs; i++) list.push_back(valid_job(env.gen.pick_k(5)));
    submit_all(list);
    finish_jobs(600000);
  endtask

  // RESET IN EACH PHASE OF A JOB
  // Each round sets up one phase, resets once the ports show it, checks what the block
  // shows after the reset, and runs a fresh job against the model.
  task after_reset(string what, bit allow_job = 1'b1, stn_tb_job next = null);
    stn_tb_job j = next;
    env.mem.cfg = new();
    first_access(what, allow_job);
    quiet_host();
    env.consumer_paused = 1'b0;
    if (j == null) begin
      j = valid_job(env.gen.pick_k(10));
      j.what = {"fresh job after ", what};
    end
    env.submit(j, 1'b1);
    env.drain(1500000);
  endtask

  // The job a reset cut, sent again with the same channel bytes and soft buffers, as
  // firmware would retry it. Its SB_IN must still hold what the cut job read, and SB_OUT
  // keeps what the cut job wrote.
  function stn_tb_job retry(stn_tb_job cut);
    stn_tb_job j = env.gen.copy(cut);
    j.llr = cut.llr;
    j.sb_placed = 1'b1;
    j.sb_old = cut.sb_old;
    j.sb_in_init = cut.sb_in_init;
    j.sb_init = new[cut.sb_init.size()];
    foreach (j.sb_init[i]) j.sb_init[i] = env.mem.read_byte(cut.d.sb_out_addr + 32'(i));
    foreach (cut.sb_in_init[i]) begin
      if (env.mem.read_byte(cut.d.sb_in_addr + 32'(i)) != cut.sb_in_init[i]) begin
        stn_tb_report::fail(cut.num, $sformatf("SB_IN byte %0d after a reset in its job", i),
                            $sformatf("0x%02h", cut.sb_in_init[i]), $sformatf("0x%02h",
                            env.mem.read_byte(cut.d.sb_in_addr + 32'(i))));
        break;
      end
    end
    j.what = $sformatf("job %0d again after the reset that cut it", cut.num);
    env.prepare_sent(j);
    stn_tb_cover::hit("reset_retry");
    return j;
  endfunction

  function bit bursts_cover(int id, bit is_read, bit [31:0] addr);
    if (is_read) begin
      foreach (env.mem.ar_log[i]) begin
        if (env.mem.ar_log[i].id == id && addr >= env.mem.ar_log[i].addr
            && addr < env.mem.ar_log[i].addr + 32'(8 * env.mem.ar_log[i].beats))
          return 1'b1;
      end
    end else begin
      foreach (env.mem.aw_log[i]) begin
        if (env.mem.aw_log[i].id == id && addr >= env.mem.aw_log[i].addr
            && addr < env.mem.aw_log[i].addr + 32'(8 * env.mem.aw_log[i].beats))
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task wait_until_open(int id, bit is_read, int max_cycles);
    longint deadline = env.vif.cycle + longint'(max_cycles);
    while ((is_read ? env.mem.r_q[id].size() : writes_open(id)) == 0
           && env.vif.cycle < deadline) begin
      @(posedge env.vif.i_clk);
    end
  endtask

  task phase_dispatch();
    stn_tb_job j = valid_job(env.gen.pick_k(30));
    j.what = "reset right after RING_PI";
    quiet_host();
    env.submit(j, 1'b1);
    env.cycles(env.range(0, 3));
    reset_block(env.range(1, 4), "right after the RING_PI write");
    if (open_total() == 0 && env.mem.count_bursts(1'b1, STREAM_LLR_RD, j.d.llr_addr,
                                                  j.d.llr_addr + 32'(j.d.e), 0) == 0) begin
      stn_tb_cover::hit("reset_before_first_read");
    end

    // The next job's first descriptor word in the first cycle
    env.mem.cfg = new();
    first_access("a reset right after the RING_PI write", 1'b1, 3);
    env.consumer_paused = 1'b0;
    env.drain(1500000);
  endtask

  // An encode job and a combining load against slow reads fill every read slot
  task phase_reads_open8();
    stn_tb_job list[$];
    longint    deadline;
    slow_reads();
    list.push_back(combining_job(K_MAX));
    list.push_back(long_encode());
    if (env.gen.chance(50)) list.reverse();
    quiet_host();
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    deadline = env.vif.cycle + 400000;
    while (env.mem.reads_open != READS_OUTSTANDING && env.vif.cycle < deadline) begin
      @(posedge env.vif.i_clk);
    end
    reset_block(env.range(1, 4), "eight read bursts open");
    stn_tb_report::check_int(-1, "test precondition: read bursts open at the reset",
                             READS_OUTSTANDING, reads_open);
    after_reset("a reset with eight read bursts open");
  endtask

  task phase_stream(int id, bit is_read, string what);
    stn_tb_job list[$];
    stn_tb_job j;
    int        behind;
    case (id)
      STREAM_SB_RD: begin
        j = env.gen.make(env.gen.pick_k(50));
        j.d.harq = 1'b1;
        j.d.sb_write = env.gen.chance(50);
        env.prepare(j);
        env.mem.cfg.rd_lat_min = 40;
        env.mem.cfg.rd_lat_max = 120;
      end
      STREAM_SB_WR: begin
        j = env.gen.make(env.gen.pick_k(50));
        j.d.sb_write = 1'b1;
        env.prepare(j);
        slow_write_responses();
      end
      STREAM_DEC_WR: begin
        j = valid_job(env.gen.chance(50) ? K_MAX : env.gen.pick_k(40));
        env.mem.cfg.set_write_backpressure();
      end
      STREAM_ENC_RD: begin
        j = encode_job(env.gen.chance(50) ? K_MAX : env.gen.pick_k(50));
        env.mem.cfg.rd_lat_min = 40;
        env.mem.cfg.rd_lat_max = 120;
      end
      STREAM_ENC_WR: begin
        j = encode_job(env.gen.pick_k(50));
        env.mem.cfg.set_write_backpressure();
      end
      default: begin
        j = valid_job(env.gen.pick_k(50));
        env.mem.cfg.rd_lat_min = 40;
        env.mem.cfg.rd_lat_max = 120;
        env.mem.cfg.r_valid_pct = 30;
      end
    endcase
    j.what = {"reset with ", what};
    list.push_back(j);
    behind = env.range(0, 3);
    for (int i = 0; i < behind; i++) list.push_back(valid_job(env.gen.pick_k(10)));
    quiet_host();
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    wait_until_open(id, is_read, 1000000);
    env.cycles(env.range(0, 2));
    reset_block(env.range(1, 4), what);
    stn_tb_report::check_int(j.num, {"test precondition: ", what}, 1,
                             is_read ? open_reads[id] != 0 : open_writes[id] != 0);
    after_reset({"a reset with ", what});
  endtask

  // A large job alone, read in, reset before its output starts
  task phase_decode();
    stn_tb_job j = env.gen.make(stn_qpp_table::k_at(env.range(124, 187)));
    longint    deadline;
    bit [31:0] last_llr;
    j.d.iter_limit = ITER_W'(ITER_MAX);
    j.d.crc_stop = 1'b0;
    j.d.sign_count = '0;
    j.d.sb_write = 1'b0;
    if (env.gen.chance(50)) set_esd(j, env.range(10, 60), 1);
    j.what = "reset in the decode";
    env.prepare(j);
    quiet_host();
    env.submit(j, 1'b1);
    deadline = env.vif.cycle + 400000;
    last_llr = j.d.llr_addr + 32'(int'(j.d.e) - 1);
    while (!(bursts_cover(STREAM_LLR_RD, 1'b1, last_llr) && env.mem.reads_open == 0)
           && env.vif.cycle < deadline) begin
      @(posedge env.vif.i_clk);
    end
    env.cycles(env.range(100, 6000));
    reset_block(env.range(1, 4), "a decode");
    stn_tb_report::check_int(j.num, "test precondition: last LLR word read before the reset", 1,
                             bursts_cover(STREAM_LLR_RD, 1'b1, last_llr));
    stn_tb_report::check_int(j.num, "test precondition: no decoded-bit write at the reset", 0,
                             env.mem.count_bursts(1'b0, STREAM_DEC_WR, j.d.out_addr,
                                                  j.d.out_addr + 32'(j.out_bytes()), 0));
    stn_tb_report::check_int(j.num, "test precondition: bus idle at the reset", 0, open_total());
    stn_tb_cover::hit("reset_in_decode_bus_idle");
    if (j.d.esd_en) stn_tb_cover::hit("reset_during_esd_decode");
    after_reset("a reset in a decode", 1'b0, retry(j));
  endtask

  // A combining job with its own SB_IN cut in its soft-buffer write-back, then retried
  task phase_retry();
    stn_tb_job j = env.gen.make(env.gen.pick_k(50));
    j.d.harq = 1'b1;
    j.d.sb_write = 1'b1;
    j.what = "combining job cut in its write-back";
    env.prepare(j);
    slow_write_responses();
    quiet_host();
    env.submit(j, 1'b1);
    wait_until_open(STREAM_SB_WR, 1'b0, 1000000);
    env.cycles(env.range(0, 2));
    reset_block(env.range(1, 4), "a combining write-back before a retry");
    stn_tb_report::check_int(j.num, "test precondition: soft-buffer write bursts open", 1,
                             open_writes[STREAM_SB_WR] != 0);
    after_reset("a reset in a combining write-back", 1'b0, retry(j));
  endtask

  // The cycles from the last decoded-bit write response of a lone job to its interrupt are
  // measured once, then the same kind of job is reset around that point
  task wait_output_done(stn_tb_job j, int max_cycles);
    bit [31:0] last = j.d.out_addr + 32'(j.out_bytes() - 1);
    longint    deadline = env.vif.cycle + longint'(max_cycles);
    while (!(bursts_cover(STREAM_DEC_WR, 1'b0, last) && writes_open(STREAM_DEC_WR) == 0)
           && env.vif.cycle < deadline) begin
      @(posedge env.vif.i_clk);
    end
    if (env.vif.cycle >= deadline) stn_tb_report::fail(j.num, "test precondition: output written",
                                                   "within the wait", "not written");
  endtask

  function stn_tb_job posting_job();
    stn_tb_job j = env.gen.make(env.gen.pick_k(0));
    j.d.irq = 1'b1;
    j.what = "reset at its completion";
    env.prepare(j);
    return j;
  endfunction

  task phase_posting();
    stn_tb_job j;
    int        latency = -1;
    int        offset;
    bit        posted;
    quiet_host();
    env.set_irq_enable(1'b1);
    j = posting_job();
    env.submit(j, 1'b1);
    wait_output_done(j, 400000);
    for (int c = 0; c < 2000 && !env.vif.irq; c++) begin
      @(posedge env.vif.i_clk);
      latency = c + 1;
    end
    if (!env.vif.irq) begin
      stn_tb_report::fail(j.num, "o_irq after the output", "1 within 2000 cycles", "0");
    end
    $display("POSTING o_irq %0d cycles after the last decoded-bit write response", latency);
    env.consumer_paused = 1'b0;
    env.drain(100000);

    // Reset from three cycles before that point to one after
    for (int round = 0; round < 5; round++) begin
      quiet_host();
      env.set_irq_enable(1'b1);
      j = posting_job();
      env.submit(j, 1'b1);
      wait_output_done(j, 400000);
      offset = latency - 3 + (round < 4 ? round : env.range(0, 4));
      if (offset < 0) offset = 0;
      posted = 1'b0;
      repeat (offset) begin
        @(posedge env.vif.i_clk);
        posted |= env.vif.irq;
      end
      reset_block(env.range(1, 4), $sformatf("%0d cycles after the last output response", offset));
      stn_tb_cover::hit(posted ? "reset_after_posting" : "reset_before_posting");
      after_reset("a reset at a completion", 1'b0);
    end
  endtask

  task reset_phases();
    stn_tb_job list[$];
    phase_dispatch();
    phase_reads_open8();
    phase_stream(STREAM_LLR_RD, 1'b1, "LLR read bursts open");
    phase_stream(STREAM_SB_RD, 1'b1, "soft-buffer read bursts open");
    phase_decode();
    phase_stream(STREAM_SB_WR, 1'b0, "soft-buffer write bursts open");
    phase_retry();
    phase_stream(STREAM_DEC_WR, 1'b0, "decoded-bit write bursts open");
    phase_stream(STREAM_ENC_RD, 1'b1, "encoder read bursts open");
    phase_stream(STREAM_ENC_WR, 1'b0, "encoder write bursts open");
    phase_posting();
    for (int i = 0; i < jobs; i++) list.push_back(valid_job(env.gen.pick_k(10)));
    submit_all(list);
    finish_jobs(1000000);
  endtask

  // RANDOM RESETS
  // Each round queues a random mix of jobs on a random bus, waits until the first has been
  // checked, then resets at a random cycle with a host access sometimes left open
  function stn_tb_job random_job(bit short_first);
    stn_tb_job j;
    int        kind = short_first ? 0 : env.range(0, 10);
    int        k = env.gen.pick_k(short_first ? 0 : 25);
    if (kind == 7 || kind == 8) return encode_job(k);
    if (kind == 10) return halting_param(env.range(0, 2));
    j = env.gen.make(k);
    if (kind == 5 || kind == 6) begin
      j.d.harq = 1'b1;
      j.d.sb_write = env.gen.chance(70);
    end
    if (kind == 9) set_esd(j, env.range(10, 80), env.range(1, 3));
    env.prepare(j);
    return j;
  endfunction

  function int job_cycles(stn_tb_job j);
    return 2000 + 5 * int'(j.d.k);
  endfunction

  // Reads held long enough that every read slot fills
  function void slow_reads();
    env.mem.cfg.ar_ready_pct = 100;
    env.mem.cfg.r_valid_pct = 100;
    env.mem.cfg.rd_lat_min = 150;
    env.mem.cfg.rd_lat_max = 450;
  endfunction

  // Write responses held back, so write bursts stay open
  function void slow_write_responses();
    env.mem.cfg.b_valid_pct = 20;
    env.mem.cfg.wr_lat_min = 20;
    env.mem.cfg.wr_lat_max = 120;
  endfunction

  function void bus_profile(int profile);
    env.mem.cfg = new();
    case (profile)
      1: env.mem.cfg.set_write_backpressure();
      2: slow_reads();
      3: env.mem.cfg.set_fast();
      4: slow_write_responses();
      default: ;
    endcase
  endfunction

  task host_open_at_reset(int kind);
    case (kind)
      1: read_until_reset(REG_PERM_BASE + 12'(4 * env.range(0, 31)));
      2: write_until_reset(REG_RESUME, 32'h0, 1'b1, 1'b0);
      3: write_until_reset(REG_RESUME, 32'h0, 1'b0, 1'b1);
      4: write_until_reset(12'h03C, 32'h1, 1'b1, 1'b1);
      default: ;
    endcase
  endtask

  task reset_random();
    stn_tb_job list[$];
    int        rounds = jobs > 0 ? jobs : 4;
    int        span;
    int        host_kind;
    int        count;
    int        timing;
    bit        full;  // a full ring and no completion read
    bit        jobs_open;  // some job not yet consumed at the reset
    longint    deadline;
    for (int round = 0; round < rounds; round++) begin
      // A fifth of the rounds fill the ring and read no completion before the reset
      full = env.gen.chance(20);
      bus_profile(env.range(0, 4));
      list.delete();
      list.push_back(random_job(1'b1));
      count = full ? RING_SLOTS - 1 - (env.submitted - env.released) : env.range(1, RING_SLOTS - 1);
      for (int i = 0; i < count; i++) list.push_back(random_job(1'b0));
      env.consumer_paused = full;
      submit_all(list);

      // The first job checked, then a reset anywhere in the rest
      deadline = env.vif.cycle + 2000000;
      while (!full && env.consumed == 0 && env.vif.cycle < deadline) @(posedge env.vif.i_clk);
      if (!full && env.consumed == 0) begin
        stn_tb_report::fail(list[0].num, "first job of a round", "completed", "not completed");
      end

      // A third of the resets come a little after a chosen completion, a third while a
      // burst is open and the rest at any cycle
      timing = env.range(full ? 1 : 0, 2);
      if (timing == 0 && env.submitted > 2) begin
        count = env.range(1, env.submitted - 1);
        while (env.consumed < count && env.vif.cycle < deadline) @(posedge env.vif.i_clk);
        env.cycles(env.range(0, 3000));
      end else if (timing == 1) begin
        env.cycles(env.range(0, 2000));
        for (int c = 0; c < 20000 && env.mem.idle(); c++) @(posedge env.vif.i_clk);
      end else begin
        span = 0;
        for (int i = 1; i < list.size(); i++) span += job_cycles(list[i]);
        env.cycles(env.range(0, span / 3));
      end
      quiet_host();
      jobs_open = env.consumed != env.submitted;
      host_kind = env.range(0, 7);
      fork
        host_open_at_reset(host_kind);
        begin
          env.cycles(env.range(1, 4));
          reset_block(env.gen.chance(80) ? env.range(1, 4) : env.range(5, 40),
                      $sformatf("random round %0d, %0d of %0d jobs consumed", round,
                                env.consumed, env.submitted));
        end
      join
      stn_tb_cover::hit(jobs_open ? "reset_random_jobs_open" : "reset_random_idle");
      if (open_total() != 0) stn_tb_cover::hit("reset_random_bus_open");
      env.mem.cfg = new();
      first_access($sformatf("random reset %0d", round));
      env.consumer_paused = 1'b0;
    end
    list.delete();
    for (int i = 0; i < 4; i++) list.push_back(random_job(1'b0));
    submit_all(list);
    finish_jobs(3000000);
  endtask
endclass
