// Reference model, job plans, driver and scoreboard of the stn_stop testbench.
package stn_stop_tb_pkg;

  import stn_pkg::*;

  typedef virtual stn_stop_if stop_vif_t;

  localparam int unsigned FREE_LATENCY = 2;  // release to o_buf_free, our rule
  localparam int unsigned VERDICT_MARGIN = 16;  // sweep margin the scheduler estimate allows
  localparam longint PHASE_CYCLES_MAX = 600_000;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int NO_OFFSET = -1_000_000;

  typedef enum int {
    BUF_FREE,
    BUF_WRITE,
    BUF_SWEEP,
    BUF_OUTPUT
  } buf_state_e;

  typedef logic [AXI_DATA_W-1:0] beat_q_t[$];

  typedef enum int {
    RESET_NONE,
    RESET_MID_SWEEP,
    RESET_MID_OUTPUT
  } reset_when_e;

  // HELPERS
  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom_range(hi - lo, 0));
  endfunction

  function automatic bit percent(int pct);
    return int'($urandom_range(99, 0)) < pct;
  endfunction

  // Lane t of bank permutation p (0..23)
  function automatic int perm4(int p, int t);
    int pool[$];
    int pick;
    int index;
    pool = '{0, 1, 2, 3};
    index = p;
    for (int lane = 0; lane < LANES; lane++) begin
      pick = index % (LANES - lane);
      index = index / (LANES - lane);
      if (lane == t) return pool[pick];
      pool.delete(pick);
    end
    return 0;
  endfunction

  // REFERENCE MODEL
  // Bit-serial CRC of the decoder note over positions first..last-1, from a zero register
  function automatic int unsigned crc_register(input bit bits[], input int first, input int last,
                                               input int len, input int unsigned poly);
    int unsigned mask;
    int unsigned r;
    bit fb;
    if (len == 0) return 0;
    mask = (len == 32) ? 32'hFFFF_FFFF : ((32'd1 << len) - 1);
    r = 0;
    for (int n = first; n < last; n++) begin
      fb = bits[n] ^ r[len-1];
      r = (r << 1) & mask;
      if (fb) r = r ^ (poly & mask);
    end
    return r;
  endfunction

  // Decoded bytes of positions f..K-1, then 64-bit beats of eight byte lanes
  function automatic beat_q_t pack_output(input bit bits[], input int f);
    int nbits;
    int nbytes;
    byte unsigned bytes[];
    logic [AXI_DATA_W-1:0] beat;
    beat_q_t beats;
    nbits = bits.size() - f;
    nbytes = (nbits + 7) / 8;
    bytes = new[nbytes];
    foreach (bytes[i]) bytes[i] = 8'h00;
    for (int n = 0; n < nbits; n++) begin
      if (bits[f+n]) bytes[n/8] = bytes[n/8] | (8'h01 << (n % 8));
    end
    beats.delete();
    for (int first = 0; first < nbytes; first += AXI_STRB_W) begin
      beat = '0;
      for (int lane = 0; lane < AXI_STRB_W; lane++) begin
        if (first + lane < nbytes) beat[8*lane+:8] = bytes[first+lane];
      end
      beats.push_back(beat);
    end
    return beats;
  endfunction

  // JOB PLAN AND RULE STATE
  class stop_job;
    int id;
    string name;

    // Rules given with i_hi_done
    int k;
    int f;
    int crc_len;
    int unsigned crc_poly;  // as driven, bits above crc_len included
    bit crc_stop;
    int sign_count;
    int iter_limit;

    // Decisions of each half-iteration
    bit plan_pass[2*ITER_MAX+1];
    bit plan_changed[2*ITER_MAX+1];
    bit h1_flags_zero;  // drive no changed flag in h = 1
    int changed_max = 3;  // flags set in a changed half-iteration

    // Stimulus knobs
    int gap_pct = 0;
    int ready_pct = 100;
    int alloc_delay_max = 0;
    int start_delay_min = 0;
    int start_delay_max = 0;
    int done_delay_max = 0;
    int abort_delay_max = 3;
    int out_delay_max = 3;
    bit overlap;  // the next half-iteration may write before this one ends
    int done_offset = NO_OFFSET;  // hi_done of h + 1 relative to the measured sweep time
    bit natural_order;
    bit wait_free;  // start only when both buffers are free
    bit illegal_write;

    // Rule state and progress
    int counter;
    bit odd_unchanged;
    int next_h = 1;
    longint next_alloc_cycle;
    bit stopped;
    bit sign_holds;
    bit limit_holds;

    function new(int id, string name, int k, int f, int crc_len, int unsigned crc_poly);
      this.id = id;
      this.name = name;
      this.k = k;
      this.f = f;
      this.crc_len = crc_len;
      this.crc_poly = crc_poly;
      this.crc_stop = 1'b1;
      this.sign_count = 0;
      this.iter_limit = 1;
      foreach (plan_changed[h]) plan_changed[h] = 1'b1;
    endfunction

    function string key();
      return $sformatf("%0d/%0d/%0d", k, f, crc_len);
    endfunction

    function string describe();
      return $sformatf("job %0d %s (K %0d, F %0d, L %0d, P %06h, crc_stop %0d, sign %0d, limit %0d)",
                       id, name, k, f, crc_len, crc_poly, crc_stop, sign_count, iter_limit);
    endfunction

    // Stop rules of the decoder note, tried in order at the end of half-iteration h
    function stop_reason_e apply_rules(int h, bit crc_pass, bit changed);
      bit unchanged;
      unchanged = !changed && (h != 1);
      if (h == 1) counter = 0;
      if (h % 2 == 1) begin
        odd_unchanged = unchanged;
      end else begin
        counter = (odd_unchanged && unchanged) ? counter + 1 : 0;
      end
      sign_holds = (h % 2 == 0) && sign_count != 0 && counter >= sign_count;
      limit_holds = (h == 2 * iter_limit);
      if (crc_stop && crc_len > 0 && crc_pass) return STOP_CRC;
      if (sign_holds) return STOP_SIGN;
      if (limit_holds) return STOP_LIMIT;
      return STOP_NONE;
    endfunction
  endclass

  // ONE HALF-ITERATION ON ITS BUFFER
  class half_run;
    stop_job job;
    int h;
    bit buf_id;
    int w;
    int rows[];
    int perm[];
    bit bits[];
    bit flags[];
    int next_row;
    bit any_changed;
    longint alloc_cycle;
    longint start_cycle;
    longint last_write_cycle = -1;
    longint done_ready = NEVER;
    longint earliest_done;
    bit aborting;
    longint abort_cycle;

    function new(stop_job job, int h, bit buf_id, longint cycle);
      int j;
      int tmp;
      int info_end;
      int unsigned r;
      this.job = job;
      this.h = h;
      this.buf_id = buf_id;
      this.alloc_cycle = cycle;
      this.start_cycle = cycle + 1 + rnd(job.start_delay_min, job.start_delay_max);
      w = job.k / LANES;

      // Row order, as decoder 2 writes it unless natural
      rows = new[w];
      perm = new[w];
      foreach (rows[i]) rows[i] = i;
      if (!job.natural_order) begin
        for (int i = w - 1; i > 0; i--) begin
          j = rnd(0, i);
          tmp = rows[i];
          rows[i] = rows[j];
          rows[j] = tmp;
        end
      end
      foreach (perm[i]) perm[i] = job.natural_order ? 0 : rnd(0, 23);

      // Hard decisions, with a correct CRC in positions F..K-1 when planned
      bits = new[job.k];
      foreach (bits[n]) bits[n] = 1'($urandom);
      if (job.crc_len > 0) begin
        info_end = job.k - job.crc_len;
        if (info_end >= job.f) begin
          r = crc_register(bits, job.f, info_end, job.crc_len, job.crc_poly);
          for (int i = 0; i < job.crc_len; i++) bits[info_end+i] = r[job.crc_len-1-i];
        end else begin
          for (int n = job.f; n < job.k; n++) bits[n] = 1'b0;
        end
        if (!job.plan_pass[h]) begin
          j = rnd(job.f, job.k - 1);
          bits[j] = !bits[j];
        end
      end

      // Changed flags, all set in h = 1 as the engines force them
      flags = new[job.k];
      foreach (flags[n]) flags[n] = (h == 1 && !job.h1_flags_zero);
      if (h > 1 && job.plan_changed[h]) begin
        repeat (rnd(1, job.changed_max)) flags[rnd(0, job.k - 1)] = 1'b1;
      end
    endfunction

    function bit written();
      return next_row == w;
    endfunction
  endclass

  // EXPECTED VERDICT AND EXPECTED OUTPUT
  class verdict_exp;
    stop_job job;
    int h;
    bit buf_id;
    stop_reason_e stop;
    crc_result_e crc;
    bit sign_holds;
    bit limit_holds;
    bit bits[];
    longint done_cycle;
  endclass

  class out_exp;
    stop_job job;
    bit buf_id;
    int h;
    logic [AXI_DATA_W-1:0] beats[$];
    longint ready_cycle;
  endclass

  // DRIVER, MONITOR AND SCOREBOARD
  // One thread: inputs change at the falling edge, and outputs are read 1 ns later,
  // which is what the next rising edge will see.
  class stop_env;
    stop_vif_t vif;
    int unsigned seed;
    int unsigned passed;
    int unsigned failed;
    longint cycle;

    // Ownership model
    buf_state_e buf_state[2];
    longint free_since[2];
    bit free_late_reported[2];
    logic [1:0] free_seen;

    // Jobs and expectations
    stop_job pending[$];
    stop_job cur;
    half_run running[$];
    verdict_exp expected[$];
    longint head_since;
    out_exp out_queue[$];
    out_exp out_cur;
    int out_beat;
    longint out_start_cycle;
    bit prev_valid;
    bit prev_taken;
    logic [AXI_DATA_W-1:0] prev_data;
    bit prev_last;
    bit stray_valid_reported;
    bit illegal_done;

    // Events driven in this cycle
    half_run ev_alloc;
    half_run ev_done;
    half_run ev_abort;

    // Reset
    int reset_left;
    int reset_edges;
    bit after_reset;
    reset_when_e reset_when;

    // Measurements and coverage
    int reached[string];
    int latency[string];
    int sweep_max_6144;
    int sweep_count_6144;

    function new(stop_vif_t vif, int unsigned seed);
      this.vif = vif;
      this.seed = seed;
      foreach (buf_state[b]) buf_state[b] = BUF_FREE;
      free_seen = 2'b00;
      sweep_max_6144 = 0;
    endfunction

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 40) $display("[%0d] FAIL seed %0d: %s", cycle, seed, what);
      end
    endfunction

    function void hit(string name);
      if (reached.exists(name)) reached[name]++;
      else reached[name] = 1;
    endfunction

    // INPUTS
    // Every payload carries random values while its valid or pulse is low
    function void idle_inputs();
      vif.hd_valid = 1'b0;
      vif.hd_buf = 1'($urandom);
      vif.hd_row = ROW_W'($urandom);
      vif.hd_bank = (LANES * BANK_W)'($urandom);
      vif.hd_bit = LANES'($urandom);
      vif.hd_changed = LANES'($urandom);
      vif.alloc = 1'b0;
      vif.alloc_buf = 1'($urandom);
      vif.abort_done = 1'b0;
      vif.abort_buf = 1'($urandom);
      vif.hi_done = 1'b0;
      vif.hi_buf = 1'($urandom);
      vif.hi_h = HALF_W'($urandom);
      vif.k = K_W'($urandom);
      vif.f = K_W'($urandom);
      vif.crc_len = CRC_LEN_W'($urandom);
      vif.crc_poly = CRC_MAX'($urandom);
      vif.crc_stop = 1'($urandom);
      vif.sign_count = SIGN_W'($urandom);
      vif.iter_limit = ITER_W'($urandom);
      vif.out_start = 1'b0;
      vif.out_buf = 1'($urandom);
      vif.out_k = K_W'($urandom);
      vif.out_f = K_W'($urandom);
    endfunction

    task step();
      @(negedge vif.clk);
      drive();
      #1;
      sample();
      cycle++;
    endtask

    task drive();
      ev_alloc = null;
      ev_done = null;
      ev_abort = null;
      idle_inputs();
      if (reset_left == 0 && reset_due()) begin_reset(rnd(2, 5));
      if (reset_left > 0) begin
        vif.rst_n = 1'b0;
        vif.out_ready = 1'($urandom);
        reset_left--;
        if (reset_left == 0) after_reset = 1'b1;
        return;
      end
      vif.rst_n = 1'b1;
      next_job();
      drive_abort();
      drive_done();
      drive_alloc();
      drive_write();
      drive_output();
    endtask

    // RESET
    function bit reset_due();
      case (reset_when)
        RESET_MID_SWEEP: return expected.size() > 0 && cycle >= head_since + 20;
        RESET_MID_OUTPUT: return out_cur != null && out_beat >= 2;
        default: return 1'b0;
      endcase
    endfunction

    function void begin_reset(int cycles);
      if (reset_when == RESET_MID_SWEEP) hit("reset during a sweep");
      if (reset_when == RESET_MID_OUTPUT) hit("reset during an output");
      reset_when = RESET_NONE;
      reset_left = cycles;
      reset_edges = 0;
      running.delete();
      expected.delete();
      out_queue.delete();
      out_cur = null;
      cur = null;
      prev_valid = 1'b0;
      prev_taken = 1'b0;
      foreach (buf_state[b]) begin
        buf_state[b] = BUF_FREE;
        free_late_reported[b] = 1'b0;
      end
    endfunction

    // JOB SEQUENCE
    function bit job_busy(stop_job job);
      foreach (running[i]) if (running[i].job == job) return 1'b1;
      foreach (expected[i]) if (expected[i].job == job) return 1'b1;
      return 1'b0;
    endfunction

    function void next_job();
      if (cur != null && !job_busy(cur)) begin
        if (cur.stopped) begin
          cur = null;
        end else if (cur.next_h > 2 * cur.iter_limit) begin
          check(1'b0, $sformatf("%s: no stopping verdict by h = %0d", cur.describe(),
                                2 * cur.iter_limit));
          cur = null;
        end
      end
      if (cur == null && pending.size() > 0 &&
          !(pending[0].wait_free && (buf_state[0] != BUF_FREE || buf_state[1] != BUF_FREE))) begin
        cur = pending.pop_front();
        cur.next_alloc_cycle = cycle;
      end
    endfunction

    function int done_delta(stop_job job);
      if (job.done_offset != NO_OFFSET && latency.exists(job.key())) begin
        return (latency[job.key()] + job.done_offset < 1) ? 1 : latency[job.key()] + job.done_offset;
      end
      return rnd(1, 4);
    endfunction

    // A stopped job's half-iterations end with i_abort_done after their last write
    function void drive_abort();
      foreach (running[i]) begin
        if (running[i].aborting && cycle >= running[i].abort_cycle) begin
          ev_abort = running[i];
          vif.abort_done = 1'b1;
          vif.abort_buf = running[i].buf_id;
          running.delete(i);
          return;
        end
      end
    endfunction

    function void drive_done();
      half_run r;
      stop_job job;
      if (running.size() == 0) return;
      r = running[0];
      job = r.job;
      if (r.aborting || !r.written() || r.last_write_cycle >= cycle) return;
      if (cycle < r.done_ready || cycle < r.earliest_done) return;
      ev_done = r;
      vif.hi_done = 1'b1;
      vif.hi_buf = r.buf_id;
      vif.hi_h = HALF_W'(r.h);
      vif.k = K_W'(job.k);
      vif.f = K_W'(job.f);
      vif.crc_len = CRC_LEN_W'(job.crc_len);
      vif.crc_poly = CRC_MAX'(job.crc_poly);
      vif.crc_stop = job.crc_stop;
      vif.sign_count = SIGN_W'(job.sign_count);
      vif.iter_limit = ITER_W'(job.iter_limit);
      void'(running.pop_front());
      job.next_alloc_cycle = cycle + rnd(0, job.alloc_delay_max);
      if (running.size() > 0) running[0].earliest_done = cycle + done_delta(job);
    endfunction

    function void drive_alloc();
      stop_job job;
      int candidates[$];
      half_run r;
      job = cur;
      if (job == null || job.stopped || job.next_h > 2 * job.iter_limit) return;
      if (running.size() >= (job.overlap ? 2 : 1) || cycle < job.next_alloc_cycle) return;
      foreach (buf_state[b]) if (buf_state[b] == BUF_FREE && free_seen[b]) candidates.push_back(b);
      if (candidates.size() == 0) begin
        if (buf_state[0] == BUF_OUTPUT || buf_state[1] == BUF_OUTPUT) begin
          hit("allocation waits for an output buffer");
        end
        return;
      end
      r = new(job, job.next_h, 1'(candidates[rnd(0, candidates.size() - 1)]), cycle);
      job.next_h++;
      r.earliest_done = (running.size() > 0) ? NEVER : 0;
      running.push_back(r);
      ev_alloc = r;
      vif.alloc = 1'b1;
      vif.alloc_buf = r.buf_id;
      if (after_reset) hit("allocation in the first cycle after reset");
    endfunction

    function bit younger_unwritten(half_run r);
      bit seen;
      seen = 1'b0;
      foreach (running[i]) begin
        if (seen && !running[i].aborting && !running[i].written()) return 1'b1;
        if (running[i] == r) seen = 1'b1;
      end
      return 1'b0;
    endfunction

    function void drive_write();
      half_run eligible[$];
      half_run r;
      int row;
      int bank;
      int pos;

      // Illegal write into the output buffer, for the owned-buffer assertion
      if (out_cur != null && out_cur.job.illegal_write && !illegal_done && out_beat >= 1) begin
        illegal_done = 1'b1;
        hit("write into an output buffer");
        vif.hd_valid = 1'b1;
        vif.hd_buf = out_cur.buf_id;
        vif.hd_row = '0;
        for (int t = 0; t < LANES; t++) vif.hd_bank[t] = BANK_W'(t);
        return;
      end

      foreach (running[i]) begin
        r = running[i];
        if (r.aborting || r.written() || r.alloc_cycle >= cycle || cycle < r.start_cycle) continue;
        if (r.job.overlap && r.next_row == r.w - 1 && younger_unwritten(r)) continue;
        eligible.push_back(r);
      end
      if (eligible.size() == 0 || percent(eligible[0].job.gap_pct)) return;
      r = eligible[rnd(0, eligible.size() - 1)];
      row = r.rows[r.next_row];
      vif.hd_valid = 1'b1;
      vif.hd_buf = r.buf_id;
      vif.hd_row = ROW_W'(row);
      for (int t = 0; t < LANES; t++) begin
        bank = perm4(r.perm[r.next_row], t);
        pos = bank * r.w + row;
        vif.hd_bank[t] = BANK_W'(bank);
        vif.hd_bit[t] = r.bits[pos];
        vif.hd_changed[t] = r.flags[pos];
        r.any_changed |= r.flags[pos];
      end
      r.next_row++;
      r.last_write_cycle = cycle;
      if (r.written()) r.done_ready = cycle + 1 + rnd(0, r.job.done_delay_max);
    endfunction

    function void drive_output();
      if (out_cur == null && out_queue.size() > 0 && cycle >= out_queue[0].ready_cycle) begin
        out_cur = out_queue.pop_front();
        out_beat = 0;
        out_start_cycle = cycle;
        vif.out_start = 1'b1;
        vif.out_buf = out_cur.buf_id;
        vif.out_k = K_W'(out_cur.job.k);
        vif.out_f = K_W'(out_cur.job.f);
      end
      vif.out_ready = (out_cur != null) ? percent(out_cur.job.ready_pct) : 1'($urandom);
    endfunction

    // MONITOR AND SCOREBOARD
    function void sample();
      logic [1:0] seen_free;
      seen_free = vif.buf_free;
      if (!vif.rst_n) begin
        if (reset_edges > 0) begin
          check(!vif.verdict_valid, "o_verdict_valid high in reset");
          check(!vif.out_valid, "o_out_valid high in reset");
          check(!vif.out_done, "o_out_done high in reset");
        end
        reset_edges++;
        free_seen = 2'b11;
        foreach (free_since[b]) free_since[b] = cycle + 1;
        return;
      end
      if (after_reset) begin
        check(seen_free == 2'b11,
              $sformatf("o_buf_free = %b in the first cycle after reset, expected 11", seen_free));
        after_reset = 1'b0;
      end
      check_ownership(seen_free);
      if (ev_alloc != null) begin
        check(seen_free[ev_alloc.buf_id], $sformatf("buffer %0d allocated while not shown free",
                                                    ev_alloc.buf_id));
        buf_state[ev_alloc.buf_id] = BUF_WRITE;
      end
      if (ev_abort != null) begin
        release_buffer(ev_abort.buf_id);
        if (ev_abort.next_row == 0) hit("abort before any write");
        else if (ev_abort.written()) hit("abort after all writes");
        else hit("abort during the writes");
      end
      if (ev_done != null) expect_verdict(ev_done);
      if (ev_done != null && vif.verdict_valid && vif.verdict_stop == STOP_NONE) begin
        hit("half-iteration done in the cycle of a continuing verdict");
      end
      if (vif.verdict_valid) check_verdict();
      check_output();
      free_seen = seen_free;
    endfunction

    function void release_buffer(bit b);
      buf_state[b] = BUF_FREE;
      free_since[b] = cycle + 1;
      free_late_reported[b] = 1'b0;
    endfunction

    // A buffer released in this cycle may already show free
    function void check_ownership(logic [1:0] seen_free);
      bit releasing[2];
      releasing = '{1'b0, 1'b0};
      if (ev_abort != null) releasing[ev_abort.buf_id] = 1'b1;
      if (vif.verdict_valid && expected.size() > 0) begin
        if (vif.verdict_stop == STOP_NONE) releasing[expected[0].buf_id] = 1'b1;
        else foreach (expected[i]) if (i > 0 && expected[i].job == expected[0].job) releasing[expected[i].buf_id] = 1'b1;
      end
      if (out_cur != null && vif.out_valid && vif.out_ready && out_beat == out_cur.beats.size() - 1) begin
        releasing[out_cur.buf_id] = 1'b1;
      end
      foreach (buf_state[b]) begin
        if (buf_state[b] != BUF_FREE && !releasing[b]) begin
          check(!seen_free[b], $sformatf("buffer %0d shown free while owned by the %s", b,
                                         state_name(buf_state[b])));
        end else if (buf_state[b] == BUF_FREE && !seen_free[b] &&
                     cycle >= free_since[b] + FREE_LATENCY && !free_late_reported[b]) begin
          check(1'b0, $sformatf("buffer %0d not shown free %0d cycles after its release", b,
                                FREE_LATENCY));
          free_late_reported[b] = 1'b1;
        end
      end
    endfunction

    function string state_name(buf_state_e state);
      case (state)
        BUF_WRITE: return "running half-iteration";
        BUF_SWEEP: return "CRC sweep";
        BUF_OUTPUT: return "output stage";
        default: return "nobody";
      endcase
    endfunction

    function void expect_verdict(half_run r);
      verdict_exp e;
      stop_job job;
      int unsigned remainder;
      job = r.job;
      remainder = crc_register(r.bits, job.f, job.k, job.crc_len, job.crc_poly);
      e = new();
      e.job = job;
      e.h = r.h;
      e.buf_id = r.buf_id;
      e.stop = job.apply_rules(r.h, remainder == 0, r.any_changed);
      e.crc = (job.crc_len == 0) ? CRC_NOT_CHECKED : (remainder == 0) ? CRC_PASS : CRC_FAIL;
      e.sign_holds = job.sign_holds;
      e.limit_holds = job.limit_holds;
      e.bits = r.bits;
      e.done_cycle = cycle;
      if (expected.size() == 0) head_since = cycle;
      expected.push_back(e);
      buf_state[r.buf_id] = BUF_SWEEP;
      if (e.crc == CRC_PASS && !job.crc_stop) hit("CRC passes with crc_stop off");
    endfunction

    function void check_verdict();
      verdict_exp e;
      verdict_exp dropped;
      stop_job job;
      out_exp o;
      int waited;
      bit idle_head;
      string where;
      if (expected.size() == 0) begin
        check(1'b0, $sformatf("verdict for h = %0d with no finished half-iteration",
                              vif.verdict_h));
        return;
      end
      e = expected.pop_front();
      job = e.job;
      where = $sformatf("%s, verdict of h = %0d", job.describe(), e.h);
      check(vif.verdict_h == HALF_W'(e.h), $sformatf("%s: o_verdict_h expected %0d, seen %0d",
                                                   where, e.h, vif.verdict_h));
      check(vif.verdict_buf == e.buf_id, $sformatf("%s: o_verdict_buf expected %0d, seen %0d",
                                                   where, e.buf_id, vif.verdict_buf));
      check(vif.verdict_stop == e.stop, $sformatf("%s: o_verdict_stop expected %s, seen %s",
                                                  where, e.stop.name(), vif.verdict_stop.name()));
      check(vif.verdict_crc == e.crc, $sformatf("%s: o_verdict_crc expected %s, seen %s",
                                                where, e.crc.name(), vif.verdict_crc.name()));

      // Sweep time from the cycle the head could start
      waited = int'(cycle - head_since);
      idle_head = (head_since == e.done_cycle);
      if (idle_head) latency[job.key()] = waited;
      check(waited <= (job.crc_len > 0 ? job.k / 8 : 0) + VERDICT_MARGIN,
            $sformatf("%s: verdict %0d cycles after the sweep could start, expected at most %0d",
                      where, waited, (job.crc_len > 0 ? job.k / 8 : 0) + VERDICT_MARGIN));
      if (job.k == K_MAX && job.crc_len > 0 && idle_head) begin
        sweep_count_6144++;
        if (waited > sweep_max_6144) sweep_max_6144 = waited;
        check(waited <= job.k / LANES, $sformatf("%s: sweep of %0d cycles does not fit in W = %0d",
                                                 where, waited, job.k / LANES));
      end
      if (expected.size() > 0) head_since = (expected[0].done_cycle > cycle) ? expected[0].done_cycle : cycle;

      if (vif.verdict_stop == STOP_NONE) begin
        release_buffer(e.buf_id);
        return;
      end

      // Stopping verdict: the buffer goes to the output, the rest of the job is dropped or aborted
      job.stopped = 1'b1;
      case (vif.verdict_stop)
        STOP_CRC: begin
          hit($sformatf("CRC stop on buffer %0d", e.buf_id));
          hit((e.h % 2 == 1) ? "CRC stop at an odd h" : "CRC stop at an even h");
          if (e.sign_holds) hit("CRC wins over sign");
          if (e.limit_holds) hit("CRC wins over the limit");
        end
        STOP_SIGN: begin
          hit($sformatf("sign stop with count %0d", job.sign_count));
          if (e.limit_holds) hit("sign wins over the limit");
        end
        default: hit("limit stop");
      endcase
      buf_state[e.buf_id] = BUF_OUTPUT;
      o = new();
      o.job = job;
      o.buf_id = e.buf_id;
      o.h = e.h;
      o.beats = pack_output(e.bits, job.f);
      o.ready_cycle = cycle + 1 + rnd(0, job.out_delay_max);
      out_queue.push_back(o);
      while (expected.size() > 0 && expected[0].job == job) begin
        dropped = expected.pop_front();
        release_buffer(dropped.buf_id);
        hit((dropped.done_cycle == cycle) ? "half-iteration dropped in the verdict cycle"
                                          : "queued half-iteration dropped");
      end
      if (expected.size() > 0) head_since = (expected[0].done_cycle > cycle) ? expected[0].done_cycle : cycle;
      foreach (running[i]) begin
        if (running[i].job == job) begin
          running[i].aborting = 1'b1;
          running[i].abort_cycle = cycle + 1 + rnd(0, job.abort_delay_max);
        end
      end
    endfunction

    function void check_output();
      logic [AXI_DATA_W-1:0] want;
      bit last_expected;
      string where;
      if (prev_valid && !prev_taken) begin
        check(vif.out_valid && vif.out_data == prev_data && vif.out_last == prev_last,
              "output beat changed or dropped before it was taken");
      end
      prev_valid = vif.out_valid;
      prev_taken = vif.out_valid && vif.out_ready;
      prev_data = vif.out_data;
      prev_last = vif.out_last;

      if (vif.out_valid && (out_cur == null || cycle <= out_start_cycle)) begin
        if (!stray_valid_reported) check(1'b0, "o_out_valid with no output started");
        stray_valid_reported = 1'b1;
        return;
      end
      if (out_cur == null || !(vif.out_valid && vif.out_ready)) begin
        if (vif.out_done) check(1'b0, "o_out_done without a last beat taken");
        return;
      end
      where = $sformatf("%s, output of h = %0d on buffer %0d, beat %0d of %0d",
                        out_cur.job.describe(), out_cur.h, out_cur.buf_id, out_beat,
                        out_cur.beats.size());
      want = out_cur.beats[out_beat];
      last_expected = (out_beat == out_cur.beats.size() - 1);
      if (!out_cur.job.illegal_write) begin
        check(vif.out_data == want, $sformatf("%s: data expected %016h, seen %016h", where, want,
                                              vif.out_data));
      end
      check(vif.out_last == last_expected, $sformatf("%s: o_out_last expected %0d, seen %0d",
                                                     where, last_expected, vif.out_last));
      check(vif.out_done == last_expected, $sformatf("%s: o_out_done expected %0d, seen %0d",
                                                     where, last_expected, vif.out_done));
      out_beat++;
      if (last_expected) begin
        release_buffer(out_cur.buf_id);
        out_cur = null;
      end
    endfunction

    // PHASES
    function bit idle();
      return pending.size() == 0 && cur == null && running.size() == 0 && expected.size() == 0 &&
             out_queue.size() == 0 && out_cur == null && reset_left == 0;
    endfunction

    task run(stop_job jobs[$], string name, reset_when_e when = RESET_NONE);
      longint start;
      foreach (jobs[i]) pending.push_back(jobs[i]);
      reset_when = when;
      start = cycle;
      while (!idle()) begin
        step();
        if (cycle - start > PHASE_CYCLES_MAX) begin
          check(1'b0, $sformatf("%s: not finished after %0d cycles", name, PHASE_CYCLES_MAX));
          dump_state();
          pending.delete();
          begin_reset(4);
          while (!idle()) step();
        end
      end
      check(reset_when == RESET_NONE, $sformatf("%s: the planned reset did not happen", name));
      reset_when = RESET_NONE;
      repeat (24) step();
      $display("[%0d] %s done, %0d passed, %0d failed so far", cycle, name, passed, failed);
    endtask

    function void dump_state();
      $display("  buffers %s, %s, o_buf_free %b", state_name(buf_state[0]),
               state_name(buf_state[1]), free_seen);
      if (cur != null) $display("  decoding %s, next h %0d", cur.describe(), cur.next_h);
      foreach (running[i]) begin
        $display("  running h = %0d on buffer %0d, %0d of %0d rows, aborting %0d",
                 running[i].h, running[i].buf_id, running[i].next_row, running[i].w,
                 running[i].aborting);
      end
      foreach (expected[i]) begin
        $display("  awaiting the verdict of h = %0d on buffer %0d since cycle %0d", expected[i].h,
                 expected[i].buf_id, expected[i].done_cycle);
      end
      if (out_cur != null) begin
        $display("  output of %s, beat %0d of %0d", out_cur.job.describe(), out_beat,
                 out_cur.beats.size());
      end
    endfunction

    task reset(int cycles);
      begin_reset(cycles);
      while (reset_left > 0) step();
      repeat (2) step();
    endtask
  endclass

  // TESTS
  class stop_tests;
    stop_env env;
    int next_id;

    function new(stop_env env);
      this.env = env;
    endfunction

    function stop_job make(string name, int k, int f, int len, int unsigned poly);
      stop_job job;
      job = new(next_id, name, k, f, len, poly);
      next_id++;
      return job;
    endfunction

    function void pass_at(stop_job job, int hs[$]);
      foreach (job.plan_pass[h]) job.plan_pass[h] = 1'b0;
      foreach (hs[i]) job.plan_pass[hs[i]] = 1'b1;
    endfunction

    function void unchanged_from(stop_job job, int first);
      foreach (job.plan_changed[h]) job.plan_changed[h] = (h < first);
    endfunction

    function int random_k(int max_index);
      return int'(k_of_index(8'(rnd(0, max_index))));
    endfunction

    function int random_f(int k, int max_f);
      return rnd(0, (k - 1 < max_f) ? k - 1 : max_f);
    endfunction

    // Bits above the length are set at random in some jobs, and the note ignores them
    function int unsigned random_poly(int len, bit junk_above);
      int unsigned mask;
      int unsigned poly;
      mask = (len == 0) ? 0 : (32'd1 << len) - 1;
      poly = $urandom & mask;
      if (junk_above) poly = poly | ($urandom & ~mask & 32'h00FF_FFFF);
      return poly;
    endfunction

    // REFERENCE MODEL AGAINST PUBLISHED CHECK VALUES
    function void model_check();
      bit message[];
      bit block[];
      string text;
      int lens[4];
      int unsigned polys[4];
      int unsigned checks[4];
      int unsigned r;
      beat_q_t beats;
      bit bits[];
      text = "123456789";
      lens = '{24, 24, 16, 8};
      polys = '{32'h864CFB, 32'h800063, 32'h1021, 32'h9B};
      checks = '{32'hCDE703, 32'h23EF52, 32'h31C3, 32'hEA};
      message = new[72];
      for (int i = 0; i < 9; i++) begin
        for (int b = 0; b < 8; b++) message[8*i+b] = text[i][7-b];
      end
      foreach (lens[i]) begin
        r = crc_register(message, 0, 72, lens[i], polys[i]);
        env.check(r == checks[i], $sformatf("model CRC-%0d of \"123456789\" is %06h, expected %06h",
                                            lens[i], r, checks[i]));
        block = new[72 + lens[i]] (message);
        for (int b = 0; b < lens[i]; b++) block[72+b] = r[lens[i]-1-b];
        env.check(crc_register(block, 0, block.size(), lens[i], polys[i]) == 0,
                  $sformatf("model CRC-%0d block with its CRC appended does not pass", lens[i]));
      end

      // Packing of single bits at K = 200, F = 5
      bits = new[200];
      foreach (bits[n]) bits[n] = 1'b0;
      bits[5+9] = 1'b1;
      bits[5+64] = 1'b1;
      bits[199] = 1'b1;
      beats = pack_output(bits, 5);
      env.check(beats.size() == 4 && beats[0] == 64'h200 && beats[1] == 64'h1 && beats[2] == 64'h0 &&
                beats[3] == 64'h4, "model packing of single bits");
    endfunction

    // CRC POLYNOMIALS AND LENGTHS
    task crc_tests();
      stop_job jobs[$];
      stop_job job;
      int lens[$];
      int unsigned polys[$];
      int len;
      int k;
      lens = '{0, 8, 16, 24, 24};
      polys = '{0, 32'h9B, 32'h1021, 32'h864CFB, 32'h800063};
      repeat (7) begin
        len = rnd(1, CRC_MAX);
        lens.push_back(len);
        polys.push_back(random_poly(len, percent(40)));
      end
      lens.push_back(12);
      polys.push_back(32'h0);  // every block passes
      foreach (lens[i]) begin
        for (int variant = 0; variant < 4; variant++) begin
          k = (variant == 0) ? K_MIN : random_k(91);
          if (polys[i] == 32'h864CFB && (variant == 0 || variant == 3)) k = K_MAX;
          if (polys[i] == 32'h800063 && (variant == 1 || variant == 2)) k = K_MAX;
          job = make($sformatf("CRC variant %0d", variant), k, random_f(k, 30), lens[i], polys[i]);
          case (variant)
            0: pass_at(job, '{1});
            1: pass_at(job, '{});
            2: begin
              job.crc_stop = 1'b0;
              pass_at(job, '{1, 2});
            end
            default: begin
              job.iter_limit = 2;
              pass_at(job, '{3});
            end
          endcase
          job.gap_pct = rnd(0, 20);
          job.ready_pct = rnd(30, 100);
          jobs.push_back(job);
        end
      end
      env.run(jobs, "CRC polynomials and lengths");
    endtask

    // SIGN STABILITY
    task sign_tests();
      stop_job jobs[$];
      stop_job job;
      for (int count = 1; count <= 3; count++) begin
        for (int variant = 0; variant < 9; variant++) begin
          job = make($sformatf("sign count %0d variant %0d", count, variant), random_k(60),
                     0, percent(50) ? 0 : 16, 32'h1021);
          job.f = random_f(job.k, 16);
          job.crc_stop = percent(50);
          pass_at(job, '{});
          job.sign_count = count;
          job.iter_limit = ITER_MAX;
          job.changed_max = 1;
          case (variant)
            0: unchanged_from(job, 2);
            1: begin
              unchanged_from(job, 2);
              job.h1_flags_zero = 1'b1;
            end
            2: begin
              unchanged_from(job, 2);
              job.plan_changed[2*count+1] = 1'b1;
            end
            3: begin
              unchanged_from(job, 2);
              job.plan_changed[2*count+2] = 1'b1;
              job.h1_flags_zero = 1'b1;
            end
            default: foreach (job.plan_changed[h]) job.plan_changed[h] = (h == 1) || percent(25);
          endcase
          job.gap_pct = rnd(0, 10);
          jobs.push_back(job);
        end
      end
      job = make("sign count 0", 40, 0, 0, 0);
      job.iter_limit = 4;
      unchanged_from(job, 2);
      jobs.push_back(job);
      job = make("sign count beyond the limit", 64, 3, 0, 0);
      job.iter_limit = 5;
      job.sign_count = 12;
      unchanged_from(job, 1);
      job.h1_flags_zero = 1'b1;
      jobs.push_back(job);
      env.run(jobs, "sign stability");
    endtask

    // ITERATION LIMIT AND RULE ORDER
    task limit_and_order_tests();
      stop_job jobs[$];
      stop_job job;
      for (int limit = 1; limit <= ITER_MAX; limit++) begin
        job = make($sformatf("limit %0d", limit), random_k(40), 0, percent(50) ? 0 : 8, 32'h9B);
        job.f = random_f(job.k, 8);
        job.crc_stop = 1'b0;
        job.iter_limit = limit;
        pass_at(job, '{});
        jobs.push_back(job);
      end

      job = make("sign and limit at h = 6", 80, 0, 16, 32'h1021);
      job.iter_limit = 3;
      job.sign_count = 2;
      unchanged_from(job, 2);
      pass_at(job, '{});
      jobs.push_back(job);

      job = make("CRC, sign and limit at h = 6", 80, 0, 16, 32'h1021);
      job.iter_limit = 3;
      job.sign_count = 2;
      unchanged_from(job, 2);
      pass_at(job, '{6});
      jobs.push_back(job);

      job = make("CRC and sign at h = 4", 120, 2, 24, 32'h864CFB);
      job.iter_limit = 6;
      job.sign_count = 1;
      unchanged_from(job, 2);
      pass_at(job, '{4});
      jobs.push_back(job);

      job = make("sign at h = 4 with a passing CRC and crc_stop off", 120, 2, 24, 32'h864CFB);
      job.iter_limit = 6;
      job.sign_count = 1;
      job.crc_stop = 1'b0;
      unchanged_from(job, 2);
      pass_at(job, '{3, 4});
      jobs.push_back(job);

      job = make("CRC and limit at h = 2", 48, 1, 8, 32'h9B);
      pass_at(job, '{2});
      jobs.push_back(job);

      job = make("crc_stop with length 0", 48, 1, 0, 32'h9B);
      jobs.push_back(job);
      env.run(jobs, "iteration limit and rule order");
    endtask

    // OWNERSHIP UNDER OUTPUT BACK-PRESSURE (DR1)
    task ownership_tests();
      stop_job jobs[$];
      stop_job job;
      for (int round = 0; round < 3; round++) begin
        for (int stop_h = 1; stop_h <= 2; stop_h++) begin
          job = make($sformatf("K = 6,144 stops by CRC at h = %0d", stop_h), K_MAX,
                     random_f(K_MAX, 40), 24, (stop_h == 1) ? 32'h864CFB : 32'h800063);
          job.iter_limit = 4;
          pass_at(job, '{stop_h});
          job.ready_pct = 3;
          jobs.push_back(job);

          job = make("K = 40 right behind", K_MIN, random_f(K_MIN, 8), 16, 32'h1021);
          job.iter_limit = 4;
          pass_at(job, '{3});
          job.ready_pct = 5;
          jobs.push_back(job);

          job = make("K = 40 that needs the output buffer", K_MIN, 0, 8, 32'h9B);
          job.iter_limit = 2;
          pass_at(job, '{2});
          job.ready_pct = 50;
          jobs.push_back(job);
        end
        job = make("K = 40 before a long job", K_MIN, 0, 16, 32'h1021);
        pass_at(job, '{1});
        job.ready_pct = 2;
        jobs.push_back(job);
        job = make("K = 6,144 behind K = 40", K_MAX, 0, 24, 32'h864CFB);
        job.iter_limit = 2;
        pass_at(job, '{2});
        job.ready_pct = 10;
        jobs.push_back(job);
      end
      env.run(jobs, "buffer ownership and DR1");
    endtask

    // DROP AND ABORT OF THE HALF-ITERATION AFTER A STOP
    task drop_tests();
      stop_job jobs[$];
      stop_job job;
      int ks[3];
      int offsets[4];
      int f;
      ks = '{K_MIN, 1024, K_MAX};
      offsets = '{-100000, -1, 0, 1};
      foreach (ks[i]) begin
        f = (ks[i] == K_MIN) ? 0 : rnd(0, 16);
        job = make("sweep time reference", ks[i], f, 16, 32'h1021);
        pass_at(job, '{});
        job.wait_free = 1'b1;
        jobs.push_back(job);
        foreach (offsets[j]) begin
          job = make($sformatf("h = 2 ends at the sweep time %0d", offsets[j]), ks[i], f, 16,
                     32'h1021);
          job.iter_limit = 2;
          pass_at(job, '{1});
          job.overlap = 1'b1;
          job.done_offset = offsets[j];
          job.wait_free = 1'b1;
          jobs.push_back(job);
        end
        job = make("h = 2 allocated, not started", ks[i], f, 16, 32'h1021);
        job.iter_limit = 2;
        pass_at(job, '{1});
        job.start_delay_min = ks[i] / 8 + 40;
        job.start_delay_max = ks[i] / 8 + 60;
        jobs.push_back(job);
        job = make("h = 2 running", ks[i], f, 16, 32'h1021);
        job.iter_limit = 2;
        pass_at(job, '{1});
        jobs.push_back(job);
      end
      env.run(jobs, "drop and abort after a stop");
    endtask

    // OUTPUT PACKING
    task packing_tests();
      stop_job jobs[$];
      stop_job job;
      for (int f = 0; f <= 17; f++) begin
        job = make("packing", K_MIN, f, 0, 0);
        job.crc_stop = 1'b0;
        job.ready_pct = rnd(20, 100);
        jobs.push_back(job);
        job = make("packing", K_MAX, f, 24, 32'h864CFB);
        pass_at(job, '{1});
        job.ready_pct = rnd(50, 100);
        jobs.push_back(job);
      end
      repeat (12) begin
        job = make("packing, random F", random_k(187), 0, 0, 0);
        job.f = rnd(0, job.k - 1);
        job.ready_pct = rnd(20, 100);
        jobs.push_back(job);
      end
      env.run(jobs, "output packing");
    endtask

    // RANDOM JOBS
    task random_tests(int count);
      stop_job jobs[$];
      stop_job job;
      int k;
      int len;
      int unsigned poly;
      int ready[4];
      ready = '{100, 70, 30, 5};
      repeat (count) begin
        k = percent(8) ? K_MAX : random_k(percent(70) ? 59 : 187);
        case (rnd(0, 5))
          0: begin
            len = 0;
            poly = 0;
          end
          1: begin
            len = 8;
            poly = 32'h9B;
          end
          2: begin
            len = 16;
            poly = 32'h1021;
          end
          3: begin
            len = 24;
            poly = percent(50) ? 32'h864CFB : 32'h800063;
          end
          default: begin
            len = rnd(1, CRC_MAX);
            poly = random_poly(len, percent(30));
          end
        endcase
        job = make("random", k, percent(70) ? random_f(k, 63) : rnd(0, k - 1), len, poly);
        job.crc_stop = percent(70);
        job.sign_count = percent(50) ? rnd(1, 3) : percent(50) ? 0 : rnd(4, 15);
        job.iter_limit = (k == K_MAX) ? rnd(1, 3) : rnd(1, ITER_MAX);
        foreach (job.plan_pass[h]) job.plan_pass[h] = percent(15);
        foreach (job.plan_changed[h]) job.plan_changed[h] = percent(35);
        job.h1_flags_zero = percent(20);
        job.overlap = percent(30);
        job.done_offset = percent(50) ? rnd(-3, 3) : NO_OFFSET;
        job.natural_order = percent(20);
        job.gap_pct = rnd(0, 30);
        job.ready_pct = ready[rnd(0, 3)];
        job.alloc_delay_max = rnd(0, 5);
        job.start_delay_max = rnd(0, 8);
        job.done_delay_max = rnd(0, 6);
        job.abort_delay_max = rnd(0, 6);
        job.out_delay_max = rnd(0, 10);
        jobs.push_back(job);
      end
      env.run(jobs, "random jobs");
    endtask

    // RESET IN MID-SWEEP AND MID-OUTPUT
    task reset_tests();
      stop_job jobs[$];
      stop_job job;
      job = make("reset during its sweep", K_MAX, 0, 24, 32'h864CFB);
      job.iter_limit = 2;
      pass_at(job, '{1});
      jobs.push_back(job);
      job = make("first job after reset", K_MIN, 0, 16, 32'h1021);
      job.iter_limit = 2;
      pass_at(job, '{2});
      jobs.push_back(job);
      job = make("second job after reset", 512, 8, 24, 32'h800063);
      job.sign_count = 1;
      job.iter_limit = 3;
      unchanged_from(job, 2);
      pass_at(job, '{});
      jobs.push_back(job);
      env.run(jobs, "reset during a sweep", RESET_MID_SWEEP);

      jobs.delete();
      job = make("reset during its output", 1024, 8, 16, 32'h1021);
      job.iter_limit = 2;
      pass_at(job, '{1});
      job.ready_pct = 20;
      jobs.push_back(job);
      job = make("first job after reset", K_MIN, 3, 8, 32'h9B);
      pass_at(job, '{1});
      job.ready_pct = 30;
      jobs.push_back(job);
      job = make("second job after reset", K_MAX, 0, 24, 32'h864CFB);
      pass_at(job, '{2});
      jobs.push_back(job);
      env.run(jobs, "reset during an output", RESET_MID_OUTPUT);
    endtask

    function void coverage_check(string names[$]);
      foreach (names[i]) begin
        env.check(env.reached.exists(names[i]), $sformatf("case not reached: %s", names[i]));
      end
      foreach (env.reached[name]) $display("  %-45s %0d", name, env.reached[name]);
    endfunction

    task run_all();
      env.reset(4);
      model_check();
      crc_tests();
      sign_tests();
      limit_and_order_tests();
      ownership_tests();
      drop_tests();
      packing_tests();
      random_tests(80);
      reset_tests();
      $display("sweep time at K = 6,144: at most %0d cycles from i_hi_done to the verdict (%0d sweeps)",
               env.sweep_max_6144, env.sweep_count_6144);
      if (env.latency.exists("40/0/16")) begin
        $display("sweep time at K = 40, F = 0, CRC16: %0d cycles", env.latency["40/0/16"]);
      end
      env.check(env.sweep_count_6144 > 0, "no sweep measured at K = 6,144");
      coverage_check('{"CRC stop on buffer 0", "CRC stop on buffer 1", "CRC stop at an odd h",
                       "CRC stop at an even h", "sign stop with count 1", "sign stop with count 2",
                       "sign stop with count 3", "limit stop", "CRC wins over sign",
                       "CRC wins over the limit", "sign wins over the limit",
                       "CRC passes with crc_stop off", "queued half-iteration dropped",
                       "half-iteration dropped in the verdict cycle", "abort before any write",
                       "abort during the writes", "abort after all writes",
                       "allocation waits for an output buffer",
                       "half-iteration done in the cycle of a continuing verdict", "reset during a sweep",
                       "reset during an output", "allocation in the first cycle after reset"});
    endtask

    // A write into an owned buffer must trip the unit's assertion
    task run_illegal_write();
      stop_job jobs[$];
      stop_job job;
      env.reset(4);
      job = make("write into the output buffer", 1024, 0, 16, 32'h1021);
      job.iter_limit = 2;
      pass_at(job, '{1});
      job.ready_pct = 10;
      job.illegal_write = 1'b1;
      jobs.push_back(job);
      env.run(jobs, "write into an owned buffer");
      coverage_check('{"write into an output buffer"});
    endtask
  endclass

endpackage
