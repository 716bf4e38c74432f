// TESTS OF THE INTERFACE RULES WHERE REQUESTS MEET
class stn_tb_spec_tests extends stn_tb_edge_tests;
  bit        irq_watch;  // o_irq is checked against IRQ_ENABLE while set
  longint    irq_quiet_from;  // o_irq low from this cycle on while IRQ_ENABLE is clear

  // PORT TIMES FOR CYCLES, by job number
  stn_tb_job timed[$];
  longint    first_request[int];  // first cycle with ARVALID for the job's input
  longint    first_accept[int];  // its first AR handshake
  longint    last_response[int];  // last write response of the job
  longint    seen_posted[int];  // CQ_PI read past the job
  bit [31:0] aw_open[3][$];  // write addresses awaiting B, for IDs 2, 3 and 5

  function new(stn_tb_env env, int jobs, string latency_file);
    super.new(env, jobs, latency_file);
  endfunction

  virtual task run(string name);
    case (name)
      "spec_slot_owner": spec_slot_owner();
      "spec_perm_busy": spec_perm_busy();
      "spec_same_cycle": spec_same_cycle();
      "spec_irq_race": spec_irq_race();
      "spec_reset_halted": spec_reset_halted();
      "spec_dropped_zero": spec_dropped_zero();
      "spec_shared_output": spec_shared_output();
      "spec_cycles": spec_cycles();
      default: super.run(name);
    endcase
  endtask

  // HELPERS
  function bit [11:0] desc_addr(int index, int word);
    return REG_DESC_BASE + 12'(64 * (index % RING_SLOTS) + 4 * word);
  endfunction

  // Every job consumed by the host's own reads, then the consumer takes over again
  task finish_consumed();
    if (env.consumed < jobs) begin
      stn_tb_report::fail(-1, "completions consumed", $sformatf("%0d", jobs),
                          $sformatf("%0d", env.consumed));
    end
    env.consumer_paused = 1'b0;
    finish_jobs(200000);
  endtask

  // Completions posted past CQ_CI for a CQ_PI value
  function int posted_count(bit [31:0] cq_pi);
    return (int'(cq_pi[4:0]) - env.released % 32 + 32) % 32;
  endfunction

  // Some completion from CQ_CI up to the CQ_PI value has its interrupt bit
  function bit irq_pending(bit [31:0] cq_pi);
    for (int i = env.released; i < env.released + posted_count(cq_pi) && i < env.jobs.size(); i++) begin
      if (env.jobs[i].d.irq) return 1'b1;
    end
    return 1'b0;
  endfunction

  task wait_posted(int count, int max_cycles);
    bit [31:0] data;
    longint deadline = env.vif.cycle + longint'(max_cycles);
    do begin
      env.cycles(8);
      env.host.read_ok(REG_CQ_PI, data);
    end while (posted_count(data) < count && env.vif.cycle < deadline);
    if (posted_count(data) < count) begin
      stn_tb_report::fail(env.consumed, "completions posted", $sformatf("at least %0d", count),
                          $sformatf("%0d after %0d cycles", posted_count(data), max_cycles));
    end
  endtask

  // Reads and checks the next completion. CQ_CI moves past it only when asked.
  task consume_next(bit advance);
    stn_tb_job j = env.jobs[env.consumed];
    bit [11:0] base = REG_CMPL_BASE + 12'(64 * (j.index % RING_SLOTS));
    for (int w = 0; w < CMPL_WORDS; w++) env.host.read_ok(base + 12'(4 * w), j.cmpl[w]);
    j.done_cycle = env.vif.cycle;
    j.consumed = 1'b1;
    env.sb.check_completion(j);
    env.sb.check_memory(j, env.windows);
    env.release_job(j);
    env.consumed++;
    if (advance) begin
      env.host.write_ok(REG_CQ_CI, 32'(env.consumed % 32));
      env.released = env.consumed;
    end
  endtask

  // A write and a read presented in the same cycle. The write is served first, so the read
  // returns the state the write left.
  task same_cycle(bit [11:0] write_addr, bit [31:0] write_data, bit [3:0] strb, int write_resp,
                  bit [11:0] read_addr, bit [31:0] read_value, bit [31:0] mask, string what,
                  output bit [31:0] data);
    int resp_w;
    int resp_r;
    write_beside_read(write_addr, write_data, strb, read_addr, what, resp_w, resp_r, data);
    stn_tb_report::check_int(-1, {"BRESP, ", what}, write_resp, resp_w);
    stn_tb_report::check_int(-1, {"RRESP, ", what}, OKAY, resp_r);
    if ((data & mask) != (read_value & mask)) begin
      stn_tb_report::fail(-1, what, $sformatf("0x%08h", read_value & mask),
                          $sformatf("0x%08h", data & mask));
    end
    stn_tb_cover::hit("spec_same_cycle_pair");
  endtask

  task pair(bit [11:0] write_addr, bit [31:0] write_data, bit [3:0] strb, int write_resp,
            bit [11:0] read_addr, bit [31:0] read_value, bit [31:0] mask, string what);
    bit [31:0] data;
    same_cycle(write_addr, write_data, strb, write_resp, read_addr, read_value, mask, what, data);
  endtask

  // RING_PI written beside a read, with the bookkeeping of advance_pi
  task advance_with_read(bit [11:0] read_addr, bit [31:0] read_value, bit [31:0] mask,
                         string what);
    for (int i = env.advanced; i < env.submitted; i++) env.jobs[i].submit_cycle = env.vif.cycle;
    pair(REG_RING_PI, 32'(env.submitted % 32), 4'hF, OKAY, read_addr, read_value, mask, what);
    env.advanced = env.submitted;
  endtask

  function void random_table(output int columns[32]);
    columns = stn_tb_jobgen::STANDARD_PERM;
    columns.shuffle();
  endfunction

  task write_table(input int columns[32], int expected, string what);
    for (int i = 0; i < 32; i++) begin
      env.host.write_expect(REG_PERM_BASE + 12'(4 * i), 32'(columns[i]), expected, what);
    end
  endtask

  task check_table(input int columns[32], string what);
    for (int i = 0; i < 32; i++) begin
      env.host.read_expect(REG_PERM_BASE + 12'(4 * i), 32'(columns[i]), 32'h1F,
                           $sformatf("PERM[%0d] %s", i, what));
    end
  endtask

  // SLOT OWNERSHIP AND INDEX LIMITS
  // Every word of every owned slot is refused and keeps its value, whether the job is
  // queued, running or posted, and a slot is free again in the first access after CQ_CI
  // passes it. The index limits are tried at CQ_CI = 0 and across the wrap of the indices.
  task refuse_slot_writes(stn_tb_job j);
    for (int w = 0; w < DESC_WORDS; w++) begin
      bit [3:0] strb = env.gen.chance(20) ? 4'h0 : 4'(env.gen.range(1, 15));
      env.host.write_expect(desc_addr(j.index, w), env.rng.next32(), SLVERR,
                            $sformatf("descriptor word %0d of an owned slot", w), strb);
      env.host.read_expect(desc_addr(j.index, w), j.word(w), '1,
                           $sformatf("descriptor word %0d after a refused write", w));
    end
  endtask

  task free_slot_write(int index, string what);
    bit [31:0] value = env.rng.next32();
    env.host.write_expect(desc_addr(index, 13), value, OKAY, what);
    env.host.read_expect(desc_addr(index, 13), value, '1, {what, ", read back"});
  endtask

  // Both host channels keep the descriptor RAM busy with refused writes and reads of owned
  // slots while the jobs are fetched and run. Every job must still be dispatched and posted.
  task hammer_ring(int max_cycles);
    bit     done = 1'b0;
    longint deadline = env.vif.cycle + longint'(max_cycles);
    int     saved = env.host.max_delay;
    env.host.max_delay = 0;
    fork
      while (!done) begin
        stn_tb_job j = env.jobs[env.released + env.range(0, env.advanced - env.released - 1)];
        int        w = env.range(0, DESC_WORDS - 1);
        env.host.write_expect(desc_addr(j.index, w), env.rng.next32(), SLVERR,
                              $sformatf("descriptor word %0d of an owned slot, both channels busy", w));
      end
      while (!done) begin
        stn_tb_job j = env.jobs[env.released + env.range(0, env.advanced - env.released - 1)];
        int        w = env.range(0, DESC_WORDS - 1);
        bit [31:0] data;
        env.host.read_expect(desc_addr(j.index, w), j.word(w), '1,
                             $sformatf("descriptor word %0d, both channels busy", w));
        if (env.gen.chance(10)) begin
          env.host.read_ok(REG_CQ_PI, data);
          if (posted_count(data) == env.advanced - env.released || env.vif.cycle > deadline) done = 1'b1;
        end
      end
    join
    env.host.max_delay = saved;
    if (env.vif.cycle > deadline) begin
      stn_tb_report::fail(-1, "jobs posted while the host hammers the descriptor slots",
                          $sformatf("%0d within %0d cycles", env.advanced - env.released, max_cycles),
                          "fewer");
    end
    stn_tb_cover::hit("spec_hammer_ring");
  endtask

  task spec_slot_owner();
    stn_tb_job list[$];
    stn_tb_job j;
    int        ci;

    // A long job ahead keeps the ring full while the rules are tried
    quiet_host();
    j = env.gen.make(K_MAX);
    j.d.iter_limit = ITER_W'(ITER_MAX);
    j.d.crc_stop = 1'b0;
    j.d.sign_count = '0;
    j.what = "long job ahead";
    env.prepare(j);
    list.push_back(j);
    for (int i = 1; i < RING_SLOTS; i++) begin
      list.push_back(valid_job(env.gen.chance(70) ? K_MIN : env.gen.pick_k(5)));
    end
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();

    foreach (list[i]) refuse_slot_writes(list[i]);
    env.host.write_expect(REG_RING_PI, 32'd16, OKAY, "RING_PI rewritten, 16 after CQ_CI");
    env.host.write_expect(REG_RING_PI, 32'd17, SLVERR, "RING_PI 17 after CQ_CI");
    env.host.write_expect(REG_RING_PI, 32'd15, SLVERR, "RING_PI moved back");
    // Without strobes the value stays, so the write is taken and changes nothing
    env.host.write_expect(REG_RING_PI, 32'd31, OKAY, "RING_PI without strobes", 4'h0);
    env.host.write_expect(REG_RING_PI, 32'd3, OKAY, "RING_PI without strobes", 4'h0);
    env.host.write_expect(REG_CQ_CI, 32'd0, OKAY, "CQ_CI rewritten");
    env.host.write_expect(REG_CQ_CI, 32'd1, SLVERR, "CQ_CI past CQ_PI");
    env.host.write_expect(REG_CQ_CI, 32'd31, SLVERR, "CQ_CI moved back");
    env.host.read_expect(REG_RING_PI, 16, 32'h1F, "RING_PI after the limit writes");
    env.host.read_expect(REG_CQ_CI, 0, 32'h1F, "CQ_CI after the limit writes");
    stn_tb_cover::hit("spec_owned_slot_words");

    // Posted but not consumed: still owned. Consumed: free at once.
    wait_posted(1, 1000000);
    refuse_slot_writes(list[0]);
    for (int i = 0; i < RING_SLOTS; i++) begin
      wait_posted(1, 400000);
      consume_next(1'b1);
      free_slot_write(list[i].index, "descriptor word of a slot CQ_CI has just passed");
    end

    // Round up to CQ_CI = 25, then a full ring across the wrap of the indices
    list.delete();
    for (int i = 0; i < 9; i++) begin
      j = valid_job(env.gen.chance(80) ? K_MIN : env.gen.pick_k(0));
      env.submit(j, 1'b1);
      wait_posted(1, 400000);
      consume_next(1'b1);
    end
    ci = env.released;
    for (int i = 0; i < RING_SLOTS; i++) begin
      j = valid_job(env.gen.chance(80) ? K_MIN : env.gen.pick_k(0));
      list.push_back(j);
      env.submit(j, 1'b0);
    end
    env.host.write_expect(REG_RING_PI, 32'((ci + 17) % 32), SLVERR, "RING_PI 17 after CQ_CI, wrapped");
    env.host.write_expect(REG_RING_PI, 32'((ci + 15) % 32), OKAY, "RING_PI 15 after CQ_CI, wrapped");
    for (int i = env.advanced; i < env.submitted - 1; i++) env.jobs[i].submit_cycle = env.vif.cycle;
    env.advanced = env.submitted - 1;
    env.host.write_expect(REG_RING_PI, 32'((ci + 14) % 32), SLVERR, "RING_PI moved back, wrapped");
    env.advance_pi();
    env.host.write_expect(REG_RING_PI, 32'((ci + 16) % 32), OKAY, "RING_PI rewritten at a full ring, wrapped", 4'h0);
    env.host.write_expect(REG_CQ_CI, 32'((ci + 31) % 32), SLVERR, "CQ_CI moved back, wrapped");
    env.host.write_expect(REG_CQ_CI, 32'(ci % 32), OKAY, "CQ_CI rewritten, wrapped");
    // The slot at RING_PI is the slot at CQ_CI when the ring is full
    env.host.write_expect(desc_addr(env.submitted, 13), 32'h0BAD_0BAD, SLVERR,
                          "slot at RING_PI with a full ring");
    refuse_slot_writes(list[0]);
    refuse_slot_writes(list[$]);
    wait_posted(1, 400000);
    consume_next(1'b1);
    free_slot_write(list[0].index, "slot at RING_PI once CQ_CI has moved");
    stn_tb_cover::hit("spec_ring_full_wrapped");
    for (int i = 1; i < RING_SLOTS; i++) begin
      wait_posted(1, 400000);
      consume_next(1'b1);
    end

    // A full ring of short jobs under a busy host
    for (int i = 0; i < RING_SLOTS; i++) env.submit(valid_job(K_MIN), 1'b0);
    env.advance_pi();
    hammer_ring(400000);
    for (int i = 0; i < RING_SLOTS; i++) consume_next(1'b1);

    env.consumer_paused = 1'b0;
    for (int i = 0; i < jobs; i++) begin
      env.submit(valid_job(env.gen.chance(80) ? K_MIN : env.gen.pick_k(5)), env.gen.chance(50));
    end
    finish_jobs(1500000);
  endtask

  // COLUMN PERMUTATION WHILE BUSY
  // STATUS busy runs from the RING_PI write that submits a job to the posting of its
  // completion, and PERM is refused in that time, also while dispatch is halted. Once every
  // job is posted PERM is taken, whether or not the host has consumed the completions.
  // An encode job comes prepared on the table in force, a decode job unprepared
  function stn_tb_job table_job(bit encode, bit sb_write);
    stn_tb_job j;
    if (encode) begin
      j = encode_job(env.gen.chance(50) ? K_MIN : env.gen.pick_k(20));
      j.what = "encode job on the table in force";
    end else begin
      j = env.gen.make(env.gen.pick_k(20));
      j.d.sb_write = sb_write;
      j.what = "decode job on the table in force";
    end
    return j;
  endfunction

  task spec_perm_busy();
    stn_tb_job list[$];
    stn_tb_job j;
    int        columns[32];
    int        other[32];
    int        entry;

    quiet_host();
    random_table(columns);
    write_table(columns, OKAY, "PERM while idle");
    env.perm = columns;
    check_table(columns, "written while idle");

    // Refused from the RING_PI write on
    for (int i = 0; i < 4; i++) begin
      j = table_job(i % 2 == 1, 1'b0);
      if (!j.is_encode()) env.prepare(j);
      list.push_back(j);
      env.submit(j, 1'b0);
    end
    env.advance_pi();
    entry = env.range(0, 31);
    env.host.write_expect(REG_PERM_BASE + 12'(4 * entry), 32'(columns[entry] ^ 1), SLVERR,
                          "PERM right after the RING_PI write");
    env.host.write_expect(REG_PERM_BASE + 12'(4 * entry), 32'(columns[entry] ^ 2), SLVERR,
                          "PERM without strobes while busy", 4'h0);
    random_table(other);
    write_table(other, SLVERR, "PERM while busy");
    env.host.read_expect(REG_STATUS, 1, 32'h3, "STATUS busy while jobs are in flight");
    check_table(columns, "after refused writes");

    // Posted, not consumed: no longer busy
    wait_posted(list.size(), 1500000);
    env.host.read_expect(REG_STATUS, 0, 32'h3, "STATUS with every completion posted, none consumed");
    random_table(columns);
    write_table(columns, OKAY, "PERM with completions posted and not consumed");
    env.perm = columns;
    check_table(columns, "written with completions pending");
    stn_tb_cover::hit("spec_perm_after_posting");
    foreach (list[i]) consume_next(1'b1);

    // Jobs on the new table
    list.delete();
    for (int i = 0; i < 4; i++) begin
      j = table_job(i % 2 == 0, env.gen.chance(50));
      if (!j.is_encode()) env.prepare(j);
      list.push_back(j);
      env.submit(j, 1'b0);
    end
    env.advance_pi();
    wait_posted(list.size(), 1500000);
    foreach (list[i]) consume_next(1'b1);

    // A table that is not a permutation is taken while idle, and every job dispatched on it
    // ends with a parameter error. The one with SB_WRITE halts dispatch, and PERM stays
    // refused while the job behind it is held.
    list.delete();
    list.push_back(table_job(1'b1, 1'b0));
    list.push_back(table_job(1'b0, 1'b0));
    list.push_back(table_job(1'b0, 1'b1));
    list.push_back(table_job(1'b0, 1'b0));
    other = columns;
    other[env.range(0, 15)] = other[env.range(16, 31)];
    write_table(other, OKAY, "PERM with a repeated entry while idle");
    env.perm = other;
    foreach (list[i]) begin
      if (!list[i].is_encode()) env.prepare_invalid(list[i]);
      env.expect_result(list[i]);
      list[i].what = "on a column table that is not a permutation";
      if (list[i].exp.status != STATUS_PARAM) begin
        stn_tb_report::fail(list[i].num, "model status on a column table with a repeated entry",
                            "STATUS_PARAM", list[i].exp.status.name());
      end
    end
    if (!list[2].exp.halt) stn_tb_report::fail(list[2].num, "model halt", "1", "0");
    env.auto_resume = 1'b0;
    env.consumer_paused = 1'b0;
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    wait_halt_noted(400000, -1);
    quiet_host();
    env.host.read_expect(REG_STATUS, 3, 32'h3, "STATUS halted with a job held");
    env.host.write_expect(REG_PERM_BASE + 12'(4 * entry), 32'(columns[entry]), SLVERR,
                          "PERM while halted with a job held");
    env.resume();
    env.auto_resume = 1'b1;
    env.consumer_paused = 1'b0;
    env.drain(400000);
    quiet_host();
    stn_tb_cover::hit("spec_perm_invalid");

    // Back to the standard table, then a mixed set
    write_table(stn_tb_jobgen::STANDARD_PERM, OKAY, "standard PERM while idle");
    env.perm = stn_tb_jobgen::STANDARD_PERM;
    env.consumer_paused = 1'b0;
    for (int i = 0; i < jobs; i++) begin
      j = table_job(env.gen.chance(30), env.gen.chance(30));
      if (!j.is_encode()) env.prepare(j);
      env.submit(j, env.gen.chance(50));
    end
    finish_jobs(1500000);
  endtask

  // WRITE AND READ IN ONE CYCLE
  // Each pair reads a register that the write changes, or would change if it were not
  // refused
  task spec_same_cycle();
    stn_tb_job long_job;
    stn_tb_job j;
    stn_tb_job h;
    bit [31:0] data;
    int        entry = env.range(0, 31);
    int        columns[32];

    quiet_host();
    random_table(columns);
    pair(REG_PERM_BASE + 12'(4 * entry), 32'(columns[entry]), 4'hF, OKAY,
         REG_PERM_BASE + 12'(4 * entry), 32'(columns[entry]), 32'h1F, "PERM read beside its write");
    write_table(columns, OKAY, "PERM while idle");
    env.perm = columns;
    pair(desc_addr(3, 7), 32'h1234_5678, 4'hF, OKAY, desc_addr(3, 7), 32'h1234_5678, '1,
         "free descriptor word read beside its write");
    pair(desc_addr(3, 7), 32'hAABB_CCDD, 4'b1010, OKAY, desc_addr(3, 7), 32'hAA34_CC78, '1,
         "free descriptor word read beside a strobed write");
    pair(12'h02C, 32'h1, 4'hF, SLVERR, REG_ID, BLOCK_ID, '1, "ID read beside a write to a hole");
    pair(REG_STATUS, 32'h3, 4'hF, SLVERR, REG_STATUS, 32'h0, 32'h3,
         "STATUS read beside a refused write to it");
    pair(REG_RESUME, 32'h1, 4'hF, OKAY, REG_STATUS, 32'h0, 32'h3,
         "STATUS read beside RESUME while running");
    pair(REG_IRQ_ENABLE, 32'h1, 4'hF, OKAY, REG_IRQ_ENABLE, 32'h1, 32'h1,
         "IRQ_ENABLE read beside its write");
    env.host.write_expect(REG_IRQ_ENABLE, 32'h0, OKAY, "IRQ_ENABLE without strobes", 4'h0);
    env.host.read_expect(REG_IRQ_ENABLE, 32'h1, 32'h1, "IRQ_ENABLE after a write without strobes");
    pair(REG_IRQ_ENABLE, 32'h0, 4'hF, OKAY, REG_IRQ_ENABLE, 32'h0, 32'h1,
         "IRQ_ENABLE read beside its write");

    // Byte 0 not strobed, so the entry keeps its value
    env.host.write_expect(REG_PERM_BASE + 12'(4 * entry), 32'(columns[entry] ^ 1), OKAY,
                          "PERM with byte 0 not strobed", 4'b1110);
    env.host.read_expect(REG_PERM_BASE + 12'(4 * entry), 32'(columns[entry]), 32'h1F,
                         "PERM after a write with byte 0 not strobed");

    // The low two address bits of a write are ignored
    entry = (entry + 1) % 32;
    env.host.write_expect(REG_PERM_BASE + 12'(4 * entry + env.range(1, 3)), 32'(columns[entry]),
                          OKAY, "PERM at an unaligned address");
    env.host.read_expect(REG_PERM_BASE + 12'(4 * entry), 32'(columns[entry]), 32'h1F,
                         "PERM written at an unaligned address");

    // Submission: the read sees the job submitted
    long_job = env.gen.make(K_MAX);
    long_job.d.iter_limit = ITER_W'(ITER_MAX);
    long_job.d.crc_stop = 1'b0;
    long_job.d.sign_count = '0;
    long_job.d.irq = 1'b1;
    long_job.what = "long job, interrupt bit set";
    env.prepare(long_job);
    env.submit(long_job, 1'b0);
    advance_with_read(REG_STATUS, 32'h1, 32'h3, "STATUS read beside the RING_PI write");
    j = valid_job(env.gen.pick_k(5));
    j.d.irq = 1'b0;
    j.what = "job without interrupt bit";
    env.submit(j, 1'b0);
    advance_with_read(REG_RING_PI, 32'd2, 32'h1F, "RING_PI read beside its write");

    // Refused writes leave what the read sees
    pair(REG_PERM_BASE + 12'(4 * entry), 32'(columns[entry] ^ 1), 4'hF, SLVERR,
         REG_PERM_BASE + 12'(4 * entry), 32'(columns[entry]), 32'h1F,
         "PERM read beside a refused write while busy");
    pair(desc_addr(1, DESC_TAG), ~j.d.tag, 4'hF, SLVERR, desc_addr(1, DESC_TAG), j.d.tag, '1,
         "owned descriptor word read beside a refused write");
    pair(desc_addr(0, DESC_SIZE), 32'h0, 4'hF, SLVERR, desc_addr(0, DESC_SIZE),
         long_job.word(DESC_SIZE), '1, "running job's descriptor word read beside a refused write");
    pair(REG_CQ_CI, 32'h1, 4'hF, SLVERR, REG_CQ_CI, 32'h0, 32'h1F,
         "CQ_CI read beside a refused write past CQ_PI");
    pair(REG_RING_PI, 32'd19, 4'hF, SLVERR, REG_RING_PI, 32'd2, 32'h1F,
         "RING_PI read beside a refused write");

    // Both posted: IRQ_STATUS does not depend on IRQ_ENABLE, o_irq does
    wait_posted(2, 1000000);
    pair(REG_IRQ_ENABLE, 32'h1, 4'hF, OKAY, REG_IRQ_STATUS, 32'h1, 32'h1,
         "IRQ_STATUS read beside IRQ_ENABLE set");
    env.cycles(3);
    if (!env.vif.irq) stn_tb_report::fail(long_job.num, "o_irq after IRQ_ENABLE set", "1", "0");
    pair(REG_IRQ_ENABLE, 32'h0, 4'hF, OKAY, REG_IRQ_STATUS, 32'h1, 32'h1,
         "IRQ_STATUS read beside IRQ_ENABLE cleared");
    env.cycles(3);
    if (env.vif.irq) stn_tb_report::fail(long_job.num, "o_irq after IRQ_ENABLE cleared", "0", "1");

    // Consuming the interrupting completion clears IRQ_STATUS for the read beside it
    consume_next(1'b0);
    pair(REG_CQ_CI, 32'h1, 4'hF, OKAY, REG_IRQ_STATUS, 32'h0, 32'h1,
         "IRQ_STATUS read beside the CQ_CI write that consumes the only interrupting completion");
    env.released = env.consumed;
    consume_next(1'b0);
    pair(REG_CQ_CI, 32'h2, 4'hF, OKAY, REG_CQ_CI, 32'h2, 32'h1F, "CQ_CI read beside its write");
    env.released = env.consumed;
    pair(desc_addr(0, 13), 32'h600D_F00D, 4'hF, OKAY, desc_addr(0, 13), 32'h600D_F00D, '1,
         "descriptor word of a consumed slot read beside its write");

    // Halt, then RESUME beside a read of STATUS and of HALT
    env.auto_resume = 1'b0;
    for (int round = 0; round < 2; round++) begin
      h = halting_param(env.range(0, 2));
      env.submit(h, 1'b1);
      wait_posted(1, 400000);
      consume_next(1'b1);
      env.host.read_expect(REG_STATUS, 32'h2, 32'h3, "STATUS halted after a halting completion");
      if (round == 0) begin
        // Bit 0 not strobed is not written, so dispatch stays halted
        env.host.write_expect(REG_RESUME, 32'h1, OKAY, "RESUME without strobes", 4'h0);
        env.host.read_expect(REG_STATUS, 32'h2, 32'h3, "STATUS after RESUME without strobes");
        env.host.read_expect(REG_RESUME, 32'h0, '1, "RESUME read while halted");
        pair(REG_RESUME, 32'h1, 4'hF, OKAY, REG_STATUS, 32'h0, 32'h3, "STATUS read beside RESUME");
      end else begin
        pair(REG_RESUME, 32'h1, 4'hF, OKAY, REG_HALT, 32'h0, 32'h1, "HALT read beside RESUME");
      end
      env.halts.delete();
      env.host.read_expect(REG_STATUS, 32'h0, 32'h3, "STATUS after RESUME");
    end
    env.auto_resume = 1'b1;

    env.consumer_paused = 1'b0;
    for (int i = 0; i < jobs; i++) env.submit(valid_job(env.gen.pick_k(5)), env.gen.chance(50));
    finish_jobs(1500000);
  endtask

  // INTERRUPT AGAINST NEW COMPLETIONS
  // Completions keep arriving while the host consumes some of them and changes IRQ_ENABLE.
  // IRQ_STATUS is checked between two reads of CQ_PI, and o_irq where CQ_PI did not move.
  task irq_monitor();
    bit reported = 1'b0;
    while (irq_watch) begin
      @(posedge env.vif.i_clk);
      if (!reported && !env.irq_enabled && env.vif.cycle >= irq_quiet_from && env.vif.irq) begin
        stn_tb_report::fail(-1, "o_irq with IRQ_ENABLE clear", "0", $sformatf("1 at cycle %0d",
                            env.vif.cycle));
        reported = 1'b1;
      end
    end
  endtask

  function void judge_irq(bit [31:0] pi_before, bit [31:0] pi_after, bit status, bit irq_seen,
                          string what);
    bit low = irq_pending(pi_before);
    bit high = irq_pending(pi_after);
    if (status < low || status > high) begin
      stn_tb_report::fail(-1, {"IRQ_STATUS ", what}, low == high ? $sformatf("%0d", low) : "0 or 1",
                          $sformatf("%0d with CQ_CI %0d, CQ_PI %0d to %0d", status,
                          env.released % 32, pi_before[4:0], pi_after[4:0]));
    end
    if (pi_before[4:0] == pi_after[4:0] && irq_seen != (status & env.irq_enabled)) begin
      stn_tb_report::fail(-1, {"o_irq ", what}, $sformatf("%0d", status & env.irq_enabled),
                          $sformatf("%0d", irq_seen));
    end
    if (low && high && status) stn_tb_cover::hit("spec_irq_pending_seen");
  endfunction

  task irq_snapshot();
    bit [31:0] pi_before;
    bit [31:0] pi_after;
    bit [31:0] status;
    bit        irq_seen;
    env.host.read_ok(REG_CQ_PI, pi_before);
    env.host.read_ok(REG_IRQ_STATUS, status);
    env.cycles(2);
    irq_seen = env.vif.irq;
    env.host.read_ok(REG_CQ_PI, pi_after);
    judge_irq(pi_before, pi_after, status[0], irq_seen, "between two reads of CQ_PI");
  endtask

  task irq_toggle();
    bit [31:0] pi_before;
    bit [31:0] pi_after;
    bit [31:0] status;
    bit        irq_seen;
    bit        enable = !env.irq_enabled;
    env.host.read_ok(REG_CQ_PI, pi_before);
    if (enable) env.irq_enabled = 1'b1;
    same_cycle(REG_IRQ_ENABLE, 32'(enable), 4'hF, OKAY, REG_IRQ_STATUS, 32'h0, 32'h0,
               "IRQ_STATUS beside an IRQ_ENABLE write", status);
    env.cycles(2);
    if (!enable) begin
      env.irq_enabled = 1'b0;
      irq_quiet_from = env.vif.cycle;
    end
    irq_seen = env.vif.irq;
    env.host.read_ok(REG_CQ_PI, pi_after);
    judge_irq(pi_before, pi_after, status[0], irq_seen, "beside an IRQ_ENABLE write");
    stn_tb_cover::hit(enable ? "spec_irq_enable_set" : "spec_irq_enable_clear");
  endtask

  // Consumes some of the posted completions, reads two words of each again (a word below
  // CQ_PI is final), and moves CQ_CI beside a read of IRQ_STATUS
  task irq_consume();
    bit [31:0] pi_before;
    bit [31:0] pi_after;
    bit [31:0] status;
    bit [31:0] again;
    bit        irq_seen;
    int        count;
    int        first = env.consumed;
    env.host.read_ok(REG_CQ_PI, pi_before);
    if (posted_count(pi_before) == 0) return;
    count = env.range(1, posted_count(pi_before));
    for (int i = 0; i < count; i++) consume_next(1'b0);
    for (int i = first; i < env.consumed; i++) begin
      stn_tb_job j = env.jobs[i];
      bit [11:0] base = REG_CMPL_BASE + 12'(64 * (j.index % RING_SLOTS));
      env.host.read_ok(base + 12'(4 * CMPL_RESULT), again);
      stn_tb_report::check_hex(j.num, "RESULT read again before CQ_CI moves", j.cmpl[CMPL_RESULT], again);
      env.host.read_ok(base + 12'(4 * CMPL_TAG), again);
      stn_tb_report::check_hex(j.num, "TAG read again before CQ_CI moves", j.cmpl[CMPL_TAG], again);
    end
    if (posted_count(pi_before) == RING_SLOTS) stn_tb_cover::hit("spec_irq_consume_full");
    same_cycle(REG_CQ_CI, 32'(env.consumed % 32), 4'hF, OKAY, REG_IRQ_STATUS, 32'h0, 32'h0,
               "IRQ_STATUS beside a CQ_CI write", status);
    env.released = env.consumed;
    env.cycles(2);
    irq_seen = env.vif.irq;
    env.host.read_ok(REG_CQ_PI, pi_after);
    judge_irq(pi_before, pi_after, status[0], irq_seen, "beside a CQ_CI write");
    if (pi_before[4:0] != pi_after[4:0]) stn_tb_cover::hit("spec_irq_consume_raced");
  endtask

  task spec_irq_race();
    int     made = 0;
    longint deadline;
    quiet_host();
    env.irq_wait_max = 0;
    irq_quiet_from = 0;
    irq_watch = 1'b1;
    fork
      irq_monitor();
    join_none
    deadline = env.vif.cycle + 3000000;
    while (env.consumed < jobs && env.vif.cycle < deadline) begin
      while (made < jobs && env.submitted - env.released < RING_SLOTS && env.gen.chance(70)) begin
        stn_tb_job j;
        int        kind = env.range(0, 9);
        if (kind == 0) begin
          j = encode_job(K_MIN);
        end else begin
          j = env.gen.make(env.gen.chance(85) ? K_MIN : env.gen.pick_k(0));
          // Short jobs, so completions often meet the host's accesses
          j.d.iter_limit = ITER_W'(env.range(1, 2));
          j.d.sb_write = 1'b0;
          if (kind == 1) begin
            j.d.iter_limit = '0;
            j.what = "iteration limit 0";
            env.prepare_invalid(j);
            env.expect_result(j);
          end else begin
            env.prepare(j);
          end
        end
        // Every completion counts for IRQ_STATUS, whatever its type or status
        j.d.irq = env.gen.chance(40);
        env.submit(j, env.gen.chance(50));
        made++;
      end
      if (env.gen.chance(60) || made == jobs) env.advance_pi();
      case (env.range(0, 4))
        0: irq_toggle();
        1: irq_snapshot();
        default: irq_consume();
      endcase
      env.cycles(env.range(0, 60));
    end
    irq_watch = 1'b0;
    finish_consumed();
  endtask

  // RESET WHILE DISPATCH IS HALTED
  // Reset clears the halt along with the jobs held behind it, and the first access after it
  // is served. The second round also has an interrupting completion pending at the reset.
  task spec_reset_halted();
    stn_tb_job list[$];
    stn_tb_job h;
    for (int round = 0; round < 2; round++) begin
      list.delete();
      env.auto_resume = 1'b0;
      h = halting_param(env.range(0, 2));
      h.d.irq = 1'b1;
      list.push_back(h);
      for (int i = 0; i < 3; i++) list.push_back(valid_job(env.gen.pick_k(10)));
      if (round == 0) begin
        env.consumer_paused = 1'b0;
        foreach (list[i]) env.submit(list[i], 1'b0);
        env.advance_pi();
        wait_halt_noted(400000, -1);
        quiet_host();
        env.set_irq_enable(1'b1);
      end else begin
        quiet_host();
        env.set_irq_enable(1'b1);
        foreach (list[i]) env.submit(list[i], 1'b0);
        env.advance_pi();
        wait_posted(1, 400000);
        env.cycles(4);
        if (!env.vif.irq) stn_tb_report::fail(h.num, "o_irq before the reset", "1", "0");
      end
      env.host.read_expect(REG_STATUS, 3, 32'h3, "STATUS halted with jobs held");
      env.host.read_expect(REG_HALT, {19'b0, 5'(h.index), 7'b0, 1'b1}, 32'h1F01, "HALT before reset");
      env.cycles(env.range(0, 200));
      env.reset_dut(round == 0 ? 1 : env.range(1, 4));
      env.auto_resume = 1'b1;
      stn_tb_cover::hit("spec_reset_halted");
      if (round == 0) begin
        first_cycle_access(REG_IRQ_ENABLE, 32'h0, REG_HALT, 32'h0, "a reset while dispatch is halted");
        check_reset_state();
        submit_after_reset("a reset while dispatch is halted");
      end else begin
        // A descriptor word in the first cycle, and the job runs without RESUME
        submit_after_reset("a reset while halted with an interrupt pending");
        env.host.read_expect(REG_HALT, 0, 32'h1, "HALT after reset");
      end
    end
    finish_jobs(100000);
  endtask

  // DROPPED AT THE ITERATION LIMIT
  // The interface note gives DROPPED exactly only where no half-iteration can follow H: a
  // stop other than CRC, and a CRC stop at H = 2 x ITER. Jobs are drawn until the model
  // stops some by CRC at the limit and some by CRC below it.
  task spec_dropped_zero();
    stn_tb_job list[$];
    int        at_limit = 0;
    int        below = 0;
    for (int t = 0; t < 600 && (at_limit < 6 || below < 3); t++) begin
      stn_tb_job j = env.gen.make(env.gen.chance(70) ? K_MIN : env.gen.pick_k(0));
      int        k = int'(j.d.k);
      real       eb_n0 = env.range(0, 40) / 10.0;
      bit        keep;
      j.d.f = '0;
      j.d.crc_len = CRC_LEN_W'(24);
      j.d.crc_poly = CRC_MAX'('h864CFB);
      j.d.crc_stop = 1'b1;
      j.d.sign_count = SIGN_W'(env.gen.chance(30) ? 1 : 0);
      j.d.iter_limit = ITER_W'(env.range(1, 3));
      j.es_n0 = eb_n0 + 10.0 * $log10(real'(k) / real'(j.d.e));
      env.gen.make_llr(j);
      env.expect_result(j);
      if (j.exp.status != STATUS_OK || j.exp.stop != STOP_CRC) continue;
      if (j.exp.half_iters == 2 * int'(j.d.iter_limit)) begin
        keep = at_limit < 6;
        if (keep) at_limit++;
        j.what = "CRC stop at the limit, DROPPED 0";
        if (j.dropped_max != 0) stn_tb_report::fail(j.num, "DROPPED bound at the limit", "0",
                                                    $sformatf("%0d", j.dropped_max));
      end else begin
        keep = below < 3;
        if (keep) below++;
        j.what = "CRC stop below the limit";
      end
      if (!keep) continue;
      env.place(j);
      env.load(j);
      list.push_back(j);
    end
    if (at_limit < 6 || below < 3) begin
      stn_tb_report::fail(-1, "test precondition: CRC stops drawn",
                          "6 at the limit and 3 below it", $sformatf("%0d and %0d", at_limit, below));
    end
    for (int i = 0; i < at_limit; i++) stn_tb_cover::hit("spec_dropped_zero_at_limit");
    env.mem.cfg.set_write_backpressure();
    list.shuffle();
    foreach (list[i]) env.submit(list[i], env.gen.chance(50));
    finish_jobs(1500000);
  endtask

  // TWO JOBS WRITING ONE OUTPUT BUFFER
  // Outputs run one at a time in ring order, so memory ends with the second job's bytes
  // over the first one's. Each window takes the writes of its job in turn.
  function void expected_output(stn_tb_job j, output byte bytes[]);
    bytes = j.is_encode() ? j.enc_bytes : j.exp.decoded;
  endfunction

  task shared_output_pair(bit encode);
    stn_tb_job     first;
    stn_tb_job     second;
    stn_tb_window  w;
    byte           first_bytes[];
    byte           second_bytes[];
    byte           final_bytes[];
    int            id = encode ? STREAM_ENC_WR : STREAM_DEC_WR;
    quiet_host();
    if (encode) begin
      first = encode_job(env.gen.pick_k(20));
      do begin
        second = encode_job(env.gen.pick_k(10));
        second.d.e = CB_W'(env.range(1, int'(first.d.e)));
        env.prepare_encode(second);
      end while (second.out_bytes() > first.out_bytes());
    end else begin
      first = valid_job(stn_qpp_table::k_at(env.range(40, 187)));
      do second = valid_job(env.gen.pick_k(0));
      while (second.out_bytes() > first.out_bytes());
    end
    first.keep = 1'b1;
    first.what = "first writer of a shared output buffer";
    second.what = "second writer of a shared output buffer";
    expected_output(first, first_bytes);
    expected_output(second, second_bytes);
    second.d.out_addr = first.d.out_addr;
    second.out_init = new[first.out_init.size()];
    foreach (second.out_init[i]) begin
      second.out_init[i] = i < first_bytes.size() ? first_bytes[i] : first.out_init[i];
    end
    final_bytes = first_bytes;
    foreach (second_bytes[i]) final_bytes[i] = second_bytes[i];

    env.submit(first, 1'b0);
    w = env.windows.find_job(first.num, id);
    if (w != null) w.expected_strobes = first.out_bytes();
    env.submit(second, 1'b1);
    wait_posted(2, 1500000);

    // What the first job wrote, then memory as the second one left it
    if (w == null || !w.all_written()) begin
      stn_tb_report::fail(first.num, "output bytes of the first writer", "all strobed",
                          w == null ? "no window" : $sformatf("byte %0d not", w.first_unwritten()));
    end else begin
      foreach (first_bytes[i]) begin
        if (w.image[i] != first_bytes[i]) begin
          stn_tb_report::fail(first.num, $sformatf("byte %0d written by the first writer", i),
                              $sformatf("0x%02h", first_bytes[i]), $sformatf("0x%02h", w.image[i]));
          break;
        end
      end
    end
    if (encode) first.enc_bytes = final_bytes;
    else first.exp.decoded = final_bytes;
    consume_next(1'b1);
    consume_next(1'b1);
    env.mem.free(first.d.out_addr, first.out_init.size());
    stn_tb_cover::hit(encode ? "spec_shared_output_encode" : "spec_shared_output_decode");
  endtask

  // CYCLES AGAINST THE PORTS
  // CYCLES runs from the job's first LLR (or information-bit) read request to its
  // completion, which follows the job's last write response and comes no later than the
  // CQ_PI read that shows it. The request may count from ARVALID or from the handshake.
  function int write_slot(int id);
    return id == STREAM_SB_WR ? 0 : id == STREAM_DEC_WR ? 1 : 2;
  endfunction

  function stn_tb_job input_owner(int id, bit [31:0] addr);
    foreach (timed[i]) begin
      stn_tb_job j = timed[i];
      int        span = j.is_encode() ? j.in_bytes() : int'(j.d.e);
      if ((j.is_encode() ? STREAM_ENC_RD : STREAM_LLR_RD) != id) continue;
      if (addr >= j.d.llr_addr && addr < j.d.llr_addr + 32'((span + 7) / 8 * 8)) return j;
    end
    return null;
  endfunction

  function stn_tb_job output_owner(int id, bit [31:0] addr);
    foreach (timed[i]) begin
      stn_tb_job j = timed[i];
      if (id == STREAM_SB_WR && j.d.sb_write && !j.is_encode() && addr + 8 > j.d.sb_out_addr
          && addr < j.d.sb_out_addr + 32'(j.d.ncb)) begin
        return j;
      end
      if (id == (j.is_encode() ? STREAM_ENC_WR : STREAM_DEC_WR) && addr + 8 > j.d.out_addr
          && addr < j.d.out_addr + 32'(j.out_bytes())) begin
        return j;
      end
    end
    return null;
  endfunction

  task watch_cycles();
    virtual stn_tb_axi_if axi = env.mem.vif;
    forever begin
      longint    cycle;
      stn_tb_job j;
      @(posedge axi.i_clk);
      cycle = longint'(env.vif.cycle);
      if (!axi.rst_n) begin
        foreach (aw_open[i]) aw_open[i].delete();
        continue;
      end
      if (axi.arvalid && int'(axi.arid) inside {STREAM_LLR_RD, STREAM_ENC_RD}) begin
        j = input_owner(int'(axi.arid), axi.araddr);
        if (j != null && !first_request.exists(j.num)) first_request[j.num] = cycle;
        if (j != null && axi.arready && !first_accept.exists(j.num)) first_accept[j.num] = cycle;
      end
      if (axi.awvalid && axi.awready && int'(axi.awid) inside {STREAM_SB_WR, STREAM_DEC_WR,
                                                                STREAM_ENC_WR}) begin
        aw_open[write_slot(int'(axi.awid))].push_back(axi.awaddr);
      end
      if (axi.bvalid && axi.bready && int'(axi.bid) inside {STREAM_SB_WR, STREAM_DEC_WR,
                                                             STREAM_ENC_WR}) begin
        int slot = write_slot(int'(axi.bid));
        if (aw_open[slot].size() != 0) begin
          j = output_owner(int'(axi.bid), aw_open[slot].pop_front());
          if (j != null) last_response[j.num] = cycle;
        end
      end
    end
  endtask

  function void check_cycles(stn_tb_job j);
    longint cycles = longint'(j.cmpl[CMPL_CYCLES]);
    if (!first_request.exists(j.num) || !first_accept.exists(j.num)
        || !last_response.exists(j.num) || !seen_posted.exists(j.num)) begin
      stn_tb_report::fail(j.num, "port times for CYCLES", "first request, last response, posting",
                          "not all seen");
      return;
    end
    if (cycles < last_response[j.num] - first_accept[j.num] - 1
        || cycles > seen_posted[j.num] - first_request[j.num] + 1) begin
      stn_tb_report::fail(j.num, "CYCLES", $sformatf("%0d to %0d", last_response[j.num] -
                          first_accept[j.num] - 1, seen_posted[j.num] - first_request[j.num] + 1),
                          $sformatf("%0d", cycles));
    end
    $display("CYCLES job %0d: %0d, last write response at %0d, posted by %0d", j.num, cycles,
             last_response[j.num] - first_request[j.num], seen_posted[j.num] - first_request[j.num]);
  endfunction

  task spec_cycles();
    int        made = 0;
    int        count;
    longint    deadline;
    bit [31:0] data;
    quiet_host();
    env.host.max_delay = 0;
    env.mem.cfg.aw_ready_pct = env.range(40, 100);
    env.mem.cfg.w_ready_pct = env.range(40, 100);
    env.mem.cfg.ar_ready_pct = env.range(30, 100);
    env.mem.cfg.b_valid_pct = env.range(40, 100);
    fork
      watch_cycles();
    join_none
    deadline = env.vif.cycle + 3000000;
    while (env.consumed < jobs && env.vif.cycle < deadline) begin
      while (made < jobs && env.submitted - env.released < RING_SLOTS && env.gen.chance(50)) begin
        stn_tb_job j;
        if (env.gen.chance(25)) begin
          j = encode_job(env.gen.pick_k(10));
        end else begin
          j = env.gen.make(env.gen.pick_k(10));
          j.d.harq = env.gen.chance(30);
          env.prepare(j);
        end
        timed.push_back(j);
        env.submit(j, env.gen.chance(50));
        made++;
      end
      if (env.gen.chance(50) || made == jobs) env.advance_pi();

      // Poll CQ_PI, and now and then take what is posted
      env.host.read_ok(REG_CQ_PI, data);
      count = posted_count(data);
      for (int i = env.released; i < env.released + count; i++) begin
        if (!seen_posted.exists(env.jobs[i].num)) seen_posted[env.jobs[i].num] = env.vif.cycle;
      end
      if (count != 0 && env.gen.chance(30)) begin
        for (int i = 0; i < count; i++) begin
          stn_tb_job j = env.jobs[env.consumed];
          consume_next(1'b1);
          check_cycles(j);
        end
      end
    end
    finish_consumed();
  endtask

  task spec_shared_output();
    for (int i = 0; i < jobs; i++) shared_output_pair(i % 3 == 2);
    env.consumer_paused = 1'b0;
    finish_jobs(100000);
  endtask
endclass
