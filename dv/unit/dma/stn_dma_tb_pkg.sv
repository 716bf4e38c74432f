// Memory model, client drivers and burst rules for the stn_dma testbench.
package stn_dma_tb_pkg;

  import stn_pkg::*;

  typedef virtual stn_dma_if dma_vif_t;

  localparam int unsigned IDS = 16;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned WRITES_OUTSTANDING = 15;  // write bursts of one stream awaiting B
  localparam int unsigned GUARD_BYTES = 16;  // checked unchanged on each side of a write
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  localparam int unsigned RD_ID[RD_STREAMS] = '{0, 1, 4};
  localparam int unsigned WR_ID[WR_STREAMS] = '{2, 3, 5};

  // BURST RULES
  // Written from the interface rules, apart from the RTL
  function automatic int unsigned beats_of(int unsigned addr, int unsigned bytes);
    return ((addr % WORD_BYTES) + bytes + WORD_BYTES - 1) / WORD_BYTES;
  endfunction

  function automatic bit percent(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  // Contents of a byte that no test has written
  function automatic byte unsigned background(int unsigned addr);
    int unsigned h;
    h = addr * 32'h9E37_79B1;
    h = h ^ (h >> 15);
    h = h * 32'h85EB_CA6B;
    return h[23:16];
  endfunction

  class burst_t;
    int unsigned id;
    int unsigned addr;
    int unsigned beats;
    int unsigned beat;  // next beat to return
    int unsigned ready_cycle;
    int unsigned accept_cycle;
    logic [1:0] resp;
  endclass

  class w_beat_t;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  endclass

  // AXI4 SUBORDINATE MEMORY MODEL
  class axi_mem_model;
    dma_vif_t vif;
    byte unsigned mem[int unsigned];

    // Timing knobs, in percent per cycle and in cycles
    int unsigned ar_ready_pct = 100;
    int unsigned aw_ready_pct = 100;
    int unsigned w_ready_pct = 100;
    int unsigned r_valid_pct = 100;
    int unsigned b_valid_pct = 100;
    int unsigned rd_latency_min = 2;
    int unsigned rd_latency_max = 2;
    int unsigned wr_latency_min = 2;
    int unsigned wr_latency_max = 2;

    // Error injection per ID: R beat number r_err_beat (from 0) and B response number
    // b_err_index, -1 for none
    int r_err_beat[IDS];
    logic [1:0] r_err_resp[IDS];
    int b_err_index[IDS];
    logic [1:0] b_err_resp[IDS];
    int unsigned r_err_cycle[IDS];
    int unsigned b_err_cycle[IDS];

    burst_t rd_q[IDS][$];
    burst_t aw_q[$];
    w_beat_t w_q[$];
    burst_t b_q[IDS][$];
    bit r_active;
    burst_t r_cur;
    logic [1:0] r_cur_resp;
    bit b_active;
    burst_t b_cur;

    // Statistics and logs
    int unsigned r_beats[IDS];
    int unsigned b_count[IDS];
    int unsigned reads_outstanding;
    int unsigned reads_outstanding_max;
    int unsigned ar_log_cycle[$];
    burst_t ar_log[IDS][$];
    burst_t aw_log[IDS][$];
    int unsigned first_rlast_cycle;
    int unsigned r_err_addr[IDS][$];  // bursts answered with an error
    int unsigned r_err_at[IDS][$];  // and the cycles of those answers
    int unsigned b_err_addr[IDS][$];
    int unsigned b_err_at[IDS][$];
    int unsigned writes_outstanding_max[IDS] = '{default: 0};
    int errors;

    // Previous cycle of each manager channel, for the stability check
    bit ar_wait;
    bit aw_wait;
    bit w_wait;
    logic [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W-1:0] ar_prev;
    logic [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W-1:0] aw_prev;
    logic [AXI_DATA_W+AXI_STRB_W:0] w_prev;

    function new(dma_vif_t vif);
      this.vif = vif;
      clear();
    endfunction

    function void fail(string msg);
      $display("[%0d] MEMORY MODEL ERROR: %s", vif.cycle, msg);
      errors++;
    endfunction

    function byte unsigned read_byte(int unsigned addr);
      if (mem.exists(addr)) begin
        return mem[addr];
      end
      return background(addr);
    endfunction

    function void set_fast();
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      w_ready_pct = 100;
      r_valid_pct = 100;
      b_valid_pct = 100;
      rd_latency_min = 2;
      rd_latency_max = 2;
      wr_latency_min = 2;
      wr_latency_max = 2;
    endfunction

    // Fixed read and write latency on an otherwise fast memory
    function void set_latency(int unsigned read_cycles, int unsigned write_cycles);
      rd_latency_min = read_cycles;
      rd_latency_max = read_cycles;
      wr_latency_min = write_cycles;
      wr_latency_max = write_cycles;
    endfunction

    function void set_random();
      ar_ready_pct = 40;
      aw_ready_pct = 40;
      w_ready_pct = 60;
      r_valid_pct = 60;
      b_valid_pct = 50;
      rd_latency_min = 1;
      rd_latency_max = 40;
      wr_latency_min = 1;
      wr_latency_max = 30;
    endfunction

    // Outstanding transactions are abandoned with the reset, as the manager's are
    function void clear();
      for (int i = 0; i < IDS; i++) begin
        rd_q[i].delete();
        b_q[i].delete();
        ar_log[i].delete();
        aw_log[i].delete();
        r_beats[i] = 0;
        b_count[i] = 0;
        r_err_beat[i] = -1;
        b_err_index[i] = -1;
        r_err_cycle[i] = 0;
        b_err_cycle[i] = 0;
        r_err_addr[i].delete();
        r_err_at[i].delete();
        b_err_addr[i].delete();
        b_err_at[i].delete();
        writes_outstanding_max[i] = 0;
      end
      aw_q.delete();
      w_q.delete();
      ar_log_cycle.delete();
      r_active = 0;
      b_active = 0;
      reads_outstanding = 0;
      reads_outstanding_max = 0;
      first_rlast_cycle = 0;
      ar_wait = 0;
      aw_wait = 0;
      w_wait = 0;
    endfunction

    function int unsigned writes_outstanding(int unsigned id);
      int unsigned n = b_q[id].size();
      foreach (aw_q[i]) begin
        if (aw_q[i].id == id) begin
          n++;
        end
      end
      if (b_active && (b_cur.id == id)) begin
        n++;
      end
      return n;
    endfunction

    function int unsigned reads_pending(int unsigned id);
      return rd_q[id].size();
    endfunction

    function void check_address(string channel, int unsigned id, int unsigned addr,
                                int unsigned len, logic [2:0] size, logic [1:0] burst,
                                logic [3:0] cache, logic [2:0] prot, bit is_write);
      bit id_ok = 0;
      if (is_write) begin
        foreach (WR_ID[i]) id_ok |= (WR_ID[i] == id);
      end else begin
        foreach (RD_ID[i]) id_ok |= (RD_ID[i] == id);
      end
      if (!id_ok) fail($sformatf("%s ID %0d belongs to no stream", channel, id));
      if (len > 15) fail($sformatf("%s len %0d", channel, len));
      if (size != 3'd3) fail($sformatf("%s size %0d", channel, size));
      if (burst != 2'b01) fail($sformatf("%s burst type %0d", channel, burst));
      if (cache != 4'b0011) fail($sformatf("%s cache %b", channel, cache));
      if (prot != 3'b000) fail($sformatf("%s prot %b", channel, prot));
      if ((addr % WORD_BYTES) != 0) fail($sformatf("%s address %h not aligned", channel, addr));
      if ((addr % PAGE_BYTES) + (len + 1) * WORD_BYTES > PAGE_BYTES) begin
        fail($sformatf("%s address %h len %0d crosses 4 KB", channel, addr, len));
      end
    endfunction

    function void drive_idle();
      vif.arready = 0;
      vif.awready = 0;
      vif.wready = 0;
      vif.rvalid = 0;
      vif.rid = '0;
      vif.rdata = '0;
      vif.rresp = '0;
      vif.rlast = 0;
      vif.bvalid = 0;
      vif.bid = '0;
      vif.bresp = '0;
    endfunction

    function void drive();
      int unsigned ready_ids[$];
      vif.arready = percent(ar_ready_pct);
      vif.awready = percent(aw_ready_pct);
      vif.wready  = percent(w_ready_pct);

      // Any ID with a due burst may send next, so IDs interleave beat by beat
      if (!r_active) begin
        for (int i = 0; i < IDS; i++) begin
          if (rd_q[i].size() != 0 && rd_q[i][0].ready_cycle <= vif.cycle) ready_ids.push_back(i);
        end
        if (ready_ids.size() != 0 && percent(r_valid_pct)) begin
          r_cur = rd_q[ready_ids[$urandom_range(ready_ids.size()-1, 0)]][0];
          r_active = 1;
          r_cur_resp = RESP_OKAY;
          if (r_err_beat[r_cur.id] == int'(r_beats[r_cur.id])) begin
            r_cur_resp = r_err_resp[r_cur.id];
            r_err_addr[r_cur.id].push_back(r_cur.addr);
            r_err_at[r_cur.id].push_back(vif.cycle + 1);
          end
        end
      end
      vif.rvalid = r_active;
      if (r_active) begin
        for (int j = 0; j < WORD_BYTES; j++) begin
          vif.rdata[8*j+:8] = read_byte(r_cur.addr + WORD_BYTES * r_cur.beat + j);
        end
        vif.rid   = AXI_ID_W'(r_cur.id);
        vif.rresp = r_cur_resp;
        vif.rlast = (r_cur.beat == r_cur.beats - 1);
      end else begin
        vif.rdata = {2{$urandom()}};
        vif.rlast = 0;
      end

      ready_ids.delete();
      if (!b_active) begin
        for (int i = 0; i < IDS; i++) begin
          if (b_q[i].size() != 0 && b_q[i][0].ready_cycle <= vif.cycle) ready_ids.push_back(i);
        end
        if (ready_ids.size() != 0 && percent(b_valid_pct)) begin
          b_cur = b_q[ready_ids[$urandom_range(ready_ids.size()-1, 0)]].pop_front();
          b_active = 1;
        end
      end
      vif.bvalid = b_active;
      if (b_active) begin
        vif.bid   = AXI_ID_W'(b_cur.id);
        vif.bresp = b_cur.resp;
      end
    endfunction

    // A write burst is committed once its address and all its beats have arrived
    function void commit_writes();
      while (aw_q.size() != 0 && w_q.size() >= aw_q[0].beats) begin
        burst_t aw = aw_q.pop_front();
        w_beat_t beats[$];
        aw.resp = RESP_OKAY;
        if (b_err_index[aw.id] == int'(b_count[aw.id])) begin
          aw.resp = b_err_resp[aw.id];
          b_err_addr[aw.id].push_back(aw.addr);
          b_err_at[aw.id].push_back(vif.cycle + 1);
        end
        b_count[aw.id]++;
        for (int unsigned k = 0; k < aw.beats; k++) begin
          beats.push_back(w_q.pop_front());
          if (beats[k].last != (k == aw.beats - 1)) begin
            fail($sformatf(
                 "WLAST %0d on beat %0d of %0d (ID %0d)", beats[k].last, k, aw.beats, aw.id));
          end
        end
        if (aw.resp == RESP_OKAY) begin
          for (int unsigned k = 0; k < aw.beats; k++) begin
            for (int j = 0; j < WORD_BYTES; j++) begin
              if (beats[k].strb[j]) mem[aw.addr+WORD_BYTES*k+j] = beats[k].data[8*j+:8];
            end
          end
        end
        aw.ready_cycle = vif.cycle + $urandom_range(wr_latency_max, wr_latency_min);
        b_q[aw.id].push_back(aw);
      end
    endfunction

    function void sample ();
      logic [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W-1:0] ar_now;
      logic [AXI_ID_W+AXI_ADDR_W+AXI_LEN_W-1:0] aw_now;
      logic [AXI_DATA_W+AXI_STRB_W:0] w_now;
      int unsigned edge_cycle = vif.cycle + 1;

      if (vif.rready !== 1'b1 || vif.bready !== 1'b1) fail("RREADY or BREADY low after reset");

      // Manager channels hold until accepted
      ar_now = {vif.arid, vif.araddr, vif.arlen};
      aw_now = {vif.awid, vif.awaddr, vif.awlen};
      w_now  = {vif.wdata, vif.wstrb, vif.wlast};
      if (ar_wait && (vif.arvalid !== 1'b1 || ar_now !== ar_prev)) fail("AR changed while waiting");
      if (aw_wait && (vif.awvalid !== 1'b1 || aw_now !== aw_prev)) fail("AW changed while waiting");
      if (w_wait && (vif.wvalid !== 1'b1 || w_now !== w_prev)) fail("W changed while waiting");
      ar_wait = vif.arvalid && !vif.arready;
      aw_wait = vif.awvalid && !vif.awready;
      w_wait  = vif.wvalid && !vif.wready;
      ar_prev = ar_now;
      aw_prev = aw_now;
      w_prev  = w_now;

      if (vif.arvalid && vif.arready) begin
        burst_t ar = new();
        check_address("AR", int'(vif.arid), vif.araddr, int'(vif.arlen), vif.arsize, vif.arburst,
                      vif.arcache, vif.arprot, 0);
        ar.id = int'(vif.arid);
        ar.addr = vif.araddr;
        ar.beats = int'(vif.arlen) + 1;
        ar.beat = 0;
        ar.accept_cycle = edge_cycle;
        ar.ready_cycle = edge_cycle + $urandom_range(rd_latency_max, rd_latency_min);
        rd_q[ar.id].push_back(ar);
        ar_log[ar.id].push_back(ar);
        ar_log_cycle.push_back(edge_cycle);
        reads_outstanding++;
        if (reads_outstanding > reads_outstanding_max) reads_outstanding_max = reads_outstanding;
      end

      if (vif.awvalid && vif.awready) begin
        burst_t aw = new();
        check_address("AW", int'(vif.awid), vif.awaddr, int'(vif.awlen), vif.awsize, vif.awburst,
                      vif.awcache, vif.awprot, 1);
        aw.id = int'(vif.awid);
        aw.addr = vif.awaddr;
        aw.beats = int'(vif.awlen) + 1;
        aw.accept_cycle = edge_cycle;
        aw_q.push_back(aw);
        aw_log[aw.id].push_back(aw);
        if (writes_outstanding(aw.id) > writes_outstanding_max[aw.id]) begin
          writes_outstanding_max[aw.id] = writes_outstanding(aw.id);
        end
      end

      if (vif.wvalid && vif.wready) begin
        w_beat_t beat = new();
        beat.data = vif.wdata;
        beat.strb = vif.wstrb;
        beat.last = vif.wlast;
        w_q.push_back(beat);
      end
      commit_writes();

      if (vif.rvalid && vif.rready) begin
        if (r_cur_resp != RESP_OKAY) r_err_cycle[r_cur.id] = edge_cycle;
        r_beats[r_cur.id]++;
        r_cur.beat++;
        if (r_cur.beat == r_cur.beats) begin
          void'(rd_q[r_cur.id].pop_front());
          reads_outstanding--;
          if (first_rlast_cycle == 0) first_rlast_cycle = edge_cycle;
        end
        r_active = 0;
      end

      if (vif.bvalid && vif.bready) begin
        if (b_cur.resp != RESP_OKAY) b_err_cycle[b_cur.id] = edge_cycle;
        b_active = 0;
      end
    endfunction

    function void check_reset_quiet();
      if (vif.arvalid !== 1'b0 || vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0 ||
          vif.rready !== 1'b0 || vif.bready !== 1'b0) begin
        fail("AXI VALID or READY high in reset");
      end
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          clear();
          drive_idle();
          #1;
          check_reset_quiet();
        end else begin
          drive();
          #1;
          sample ();
        end
      end
    endtask
  endclass

  // Two commands of one stream may be in flight together when their ranges, widened by the
  // guard bytes and a word, do not meet, so every burst and byte belongs to one of them
  function automatic bit apart(int unsigned addr_a, int unsigned bytes_a, int unsigned addr_b,
                               int unsigned bytes_b);
    longint margin = GUARD_BYTES + WORD_BYTES;
    return (longint'(addr_a) + bytes_a + margin <= longint'(addr_b)) ||
        (longint'(addr_b) + bytes_b + margin <= longint'(addr_a));
  endfunction

  function automatic bit in_command(int unsigned addr, int unsigned cmd_addr,
                                    int unsigned cmd_bytes);
    int unsigned word = cmd_addr & ~(WORD_BYTES - 1);
    return addr >= word && addr < word + WORD_BYTES * beats_of(cmd_addr, cmd_bytes);
  endfunction

  // READ CLIENT
  class rd_cmd_t;
    int unsigned addr;
    int unsigned bytes;
    int abort_after = -1;  // beats delivered before the abort pulse
    bit abort_at_next = 0;  // abort in the cycle the next command is accepted
    int unsigned accept_cycle;
    int unsigned done_cycle;
    int unsigned beats;
    bit err;
    bit finished;
    bit aborted;  // an abort pulse came while the stream held it
  endclass

  class rd_client;
    dma_vif_t vif;
    axi_mem_model model;
    int unsigned index;
    int unsigned ready_pct = 100;
    int unsigned cmd_gap_max = 0;
    bit pipeline = 1;  // give the next command while one is held

    rd_cmd_t pending[$];
    rd_cmd_t finished[$];
    rd_cmd_t held[$];
    bit abort_now;
    int unsigned gap;
    int unsigned overlaps;  // commands accepted while another one was held
    int errors;

    function new(dma_vif_t vif, axi_mem_model model, int unsigned index);
      this.vif   = vif;
      this.model = model;
      this.index = index;
    endfunction

    function void fail(string msg);
      $display("[%0d] READ CLIENT %0d ERROR: %s", vif.cycle, index, msg);
      errors++;
    endfunction

    function rd_cmd_t add(int unsigned addr, int unsigned bytes, int abort_after = -1);
      rd_cmd_t c = new();
      c.addr = addr;
      c.bytes = bytes;
      c.abort_after = abort_after;
      pending.push_back(c);
      return c;
    endfunction

    function bit idle();
      return held.size() == 0 && pending.size() == 0;
    endfunction

    function void clear();
      held.delete();
      gap = 0;
      overlaps = 0;
      pending.delete();
      finished.delete();
    endfunction

    function bit may_present();
      if (pending.size() == 0) return 0;
      if (held.size() == 0) return 1;
      return pipeline && held.size() == 1 &&
          apart(held[0].addr, held[0].bytes, pending[0].addr, pending[0].bytes);
    endfunction

    function void drive();
      vif.rd_cmd_valid[index] = 0;
      vif.rd_abort[index] = 0;
      abort_now = 0;
      if (may_present()) begin
        if (gap != 0) begin
          gap--;
        end else begin
          vif.rd_cmd_valid[index] = 1;
          vif.rd_cmd_addr[index]  = pending[0].addr;
          vif.rd_cmd_bytes[index] = DMA_BYTES_W'(pending[0].bytes);
        end
      end
      if (held.size() != 0 && held[0].abort_after >= 0 && !held[0].aborted &&
          held[0].beats >= held[0].abort_after) begin
        vif.rd_abort[index] = 1;
        abort_now = 1;
      end
      // The command ready depends on the stream's registers alone, so it is known here
      if (held.size() == 1 && held[0].abort_at_next && !held[0].aborted &&
          vif.rd_cmd_valid[index] && vif.rd_cmd_ready[index]) begin
        vif.rd_abort[index] = 1;
        abort_now = 1;
      end
      vif.rd_ready[index] = percent(ready_pct);
    endfunction

    // The pending bursts of a finished command, in the model or in the AR register
    function int unsigned bursts_left(rd_cmd_t c);
      int unsigned n = 0;
      foreach (model.rd_q[RD_ID[index]][i]) begin
        if (in_command(model.rd_q[RD_ID[index]][i].addr, c.addr, c.bytes)) n++;
      end
      if (vif.arvalid && vif.arid == AXI_ID_W'(RD_ID[index]) &&
          in_command(vif.araddr, c.addr, c.bytes)) begin
        n++;
      end
      return n;
    endfunction

    function void sample ();
      int unsigned edge_cycle = vif.cycle + 1;
      if (vif.rd_valid[index] && held.size() - vif.rd_done[index] == 0) begin
        fail("data valid without a command");
      end

      // A done ends the oldest command first, because the beat of its cycle may be the next one's
      if (vif.rd_err[index] && !vif.rd_done[index]) fail("err without done");
      if (vif.rd_done[index]) begin
        if (held.size() == 0) begin
          fail("done without a command");
        end else begin
          rd_cmd_t cur = held.pop_front();
          cur.err = vif.rd_err[index];
          cur.done_cycle = edge_cycle;
          if (bursts_left(cur) != 0) fail("done while reads of the command are outstanding");
          cur.finished = 1;
          finished.push_back(cur);
          if (held.size() == 0) gap = $urandom_range(cmd_gap_max, 0);
        end
      end

      if (vif.rd_valid[index] && vif.rd_ready[index] && held.size() != 0) begin
        rd_cmd_t cur = held[0];
        int unsigned total = beats_of(cur.addr, cur.bytes);
        int unsigned word = (cur.addr & ~(WORD_BYTES - 1)) + WORD_BYTES * cur.beats;
        if (cur.aborted) fail("data delivered after the abort");
        if (cur.beats >= total) fail("more beats than the command holds");
        if (vif.rd_last[index] !== (cur.beats == total - 1)) begin
          fail($sformatf("last %0d on beat %0d of %0d", vif.rd_last[index], cur.beats, total));
        end
        for (int j = 0; j < WORD_BYTES; j++) begin
          int unsigned a = word + j;
          if (a >= cur.addr && a < cur.addr + cur.bytes) begin
            byte unsigned expected = model.read_byte(a);
            if (vif.rd_data[index][8*j+:8] !== expected) begin
              fail($sformatf("byte %h read %h expected %h", a, vif.rd_data[index][8*j+:8], expected
                   ));
            end
          end
        end
        cur.beats++;
      end

      // An abort ends every command held before its cycle
      foreach (held[i]) begin
        if (abort_now) held[i].aborted = 1;
      end

      if (vif.rd_cmd_valid[index] && vif.rd_cmd_ready[index]) begin
        rd_cmd_t cur = pending.pop_front();
        if (held.size() >= 2) fail("a third command accepted");
        if (held.size() != 0) overlaps++;
        cur.accept_cycle = edge_cycle;
        cur.beats = 0;
        held.push_back(cur);
      end
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          held.delete();
          vif.rd_cmd_valid[index] = 0;
          vif.rd_abort[index] = 0;
          vif.rd_ready[index] = 0;
          #1;
          if (vif.rd_cmd_ready[index] !== 1'b0 || vif.rd_valid[index] !== 1'b0) begin
            fail("ready or valid high in reset");
          end
        end else begin
          drive();
          #1;
          sample ();
        end
      end
    endtask
  endclass

  // WRITE CLIENT
  class wr_cmd_t;
    int unsigned addr;
    int unsigned bytes;
    byte unsigned payload[];
    byte unsigned guard_before[GUARD_BYTES];
    byte unsigned guard_after[GUARD_BYTES];
    int abort_after = -1;  // beats pushed before the abort pulse
    bit abort_at_next = 0;  // abort in the cycle the next command is accepted
    int unsigned accept_cycle;
    int unsigned done_cycle;
    int unsigned beats;
    bit err;
    bit finished;
    bit aborted;
  endclass

  class wr_client;
    dma_vif_t vif;
    axi_mem_model model;
    int unsigned index;
    int unsigned valid_pct = 100;
    int unsigned cmd_gap_max = 0;
    bit pipeline = 1;

    wr_cmd_t pending[$];
    wr_cmd_t finished[$];
    wr_cmd_t held[$];
    bit abort_now;
    bit holding;
    int unsigned gap;
    int unsigned overlaps;
    int errors;

    function new(dma_vif_t vif, axi_mem_model model, int unsigned index);
      this.vif   = vif;
      this.model = model;
      this.index = index;
    endfunction

    function void fail(string msg);
      $display("[%0d] WRITE CLIENT %0d ERROR: %s", vif.cycle, index, msg);
      errors++;
    endfunction

    function wr_cmd_t add(int unsigned addr, int unsigned bytes, int abort_after = -1);
      wr_cmd_t c = new();
      c.addr = addr;
      c.bytes = bytes;
      c.abort_after = abort_after;
      c.payload = new[bytes];
      foreach (c.payload[i]) c.payload[i] = 8'($urandom());
      pending.push_back(c);
      return c;
    endfunction

    function bit idle();
      return held.size() == 0 && pending.size() == 0;
    endfunction

    function void clear();
      held.delete();
      gap = 0;
      overlaps = 0;
      holding = 0;
      pending.delete();
      finished.delete();
    endfunction

    function bit may_present();
      if (pending.size() == 0) return 0;
      if (held.size() == 0) return 1;
      return pipeline && held.size() == 1 &&
          apart(held[0].addr, held[0].bytes, pending[0].addr, pending[0].bytes);
    endfunction

    // The stream takes the beats of its commands in order
    function int data_index();
      foreach (held[i]) begin
        if (held[i].beats < beats_of(held[i].addr, held[i].bytes)) return i;
      end
      return -1;
    endfunction

    // Lanes outside the command carry junk that the strobes must mask
    function logic [AXI_DATA_W-1:0] beat_data(wr_cmd_t cur, int unsigned beat);
      logic [AXI_DATA_W-1:0] data;
      int unsigned word = (cur.addr & ~(WORD_BYTES - 1)) + WORD_BYTES * beat;
      for (int j = 0; j < WORD_BYTES; j++) begin
        int unsigned a = word + j;
        if (a >= cur.addr && a < cur.addr + cur.bytes) begin
          data[8*j+:8] = cur.payload[a-cur.addr];
        end else begin
          data[8*j+:8] = 8'($urandom());
        end
      end
      return data;
    endfunction

    function void drive();
      int k = data_index();
      vif.wr_cmd_valid[index] = 0;
      vif.wr_abort[index] = 0;
      abort_now = 0;
      if (may_present()) begin
        if (gap != 0) begin
          gap--;
        end else begin
          vif.wr_cmd_valid[index] = 1;
          vif.wr_cmd_addr[index]  = pending[0].addr;
          vif.wr_cmd_bytes[index] = DMA_BYTES_W'(pending[0].bytes);
        end
      end
      if (k >= 0 && held[k].abort_after >= 0 && !held[k].aborted &&
          held[k].beats >= held[k].abort_after) begin
        vif.wr_abort[index] = 1;
        abort_now = 1;
      end
      if (held.size() == 1 && held[0].abort_at_next && !held[0].aborted &&
          vif.wr_cmd_valid[index] && vif.wr_cmd_ready[index]) begin
        vif.wr_abort[index] = 1;
        abort_now = 1;
      end
      if (k >= 0 && !holding && percent(valid_pct)) begin
        vif.wr_data[index] = beat_data(held[k], held[k].beats);
        holding = 1;
      end
      vif.wr_valid[index] = holding;
    endfunction

    function void check_memory(wr_cmd_t cur);
      for (int unsigned i = 0; i < cur.bytes; i++) begin
        if (model.read_byte(cur.addr + i) !== cur.payload[i]) begin
          fail($sformatf(
               "byte %h holds %h expected %h",
               cur.addr + i,
               model.read_byte(
                   cur.addr + i
               ),
               cur.payload[i]
               ));
          break;
        end
      end
      for (int unsigned j = 0; j < GUARD_BYTES; j++) begin
        if (model.read_byte(cur.addr - GUARD_BYTES + j) !== cur.guard_before[j]) begin
          fail($sformatf("byte %h before the command changed", cur.addr - GUARD_BYTES + j));
        end
        if (model.read_byte(cur.addr + cur.bytes + j) !== cur.guard_after[j]) begin
          fail($sformatf("byte %h after the command changed", cur.addr + cur.bytes + j));
        end
      end
    endfunction

    // Bursts of a finished command still waiting for W beats or a response, or in the AW
    // register
    function int unsigned bursts_left(wr_cmd_t c);
      int unsigned n = 0;
      int unsigned id = WR_ID[index];
      foreach (model.aw_q[i]) begin
        if (model.aw_q[i].id == id && in_command(model.aw_q[i].addr, c.addr, c.bytes)) n++;
      end
      foreach (model.b_q[id][i]) begin
        if (in_command(model.b_q[id][i].addr, c.addr, c.bytes)) n++;
      end
      if (model.b_active && model.b_cur.id == id && in_command(model.b_cur.addr, c.addr, c.bytes))
      begin
        n++;
      end
      if (vif.awvalid && vif.awid == AXI_ID_W'(id) && in_command(vif.awaddr, c.addr, c.bytes)) begin
        n++;
      end
      return n;
    endfunction

    // A write address goes out only once the client has handed over every beat of its burst
    function void check_address_buffered();
      int unsigned first = 0;
      bit found = 0;
      if (!(vif.awvalid && vif.awid == AXI_ID_W'(WR_ID[index]))) return;
      foreach (held[i]) begin
        if (!found && in_command(vif.awaddr, held[i].addr, held[i].bytes)) begin
          found = 1;
          first = (vif.awaddr - (held[i].addr & ~(WORD_BYTES - 1))) / WORD_BYTES;
          if (first + int'(vif.awlen) + 1 > held[i].beats) begin
            fail($sformatf("AW %h of %0d beats with %0d beats of its command handed over",
                           vif.awaddr, int'(vif.awlen) + 1, held[i].beats));
          end
        end
      end
      if (!found) fail($sformatf("AW %h belongs to no command held", vif.awaddr));
    endfunction

    function void sample ();
      int unsigned edge_cycle = vif.cycle + 1;
      int k = data_index();
      if (vif.wr_ready[index] && k < 0) fail("ready without a command");
      check_address_buffered();

      if (vif.wr_valid[index] && vif.wr_ready[index] && k >= 0) begin
        held[k].beats++;
        holding = 0;
      end

      foreach (held[i]) begin
        if (abort_now) held[i].aborted = 1;
      end

      if (vif.wr_err[index] && !vif.wr_done[index]) fail("err without done");
      if (vif.wr_done[index]) begin
        if (held.size() == 0) begin
          fail("done without a command");
        end else begin
          wr_cmd_t cur = held.pop_front();
          cur.err = vif.wr_err[index];
          cur.done_cycle = edge_cycle;
          if (bursts_left(cur) != 0) fail("done while writes of the command are outstanding");
          cur.finished = 1;
          if (!cur.err && !cur.aborted) begin
            if (cur.beats != beats_of(cur.addr, cur.bytes)) fail("done before all data was taken");
            check_memory(cur);
          end
          finished.push_back(cur);
          // A beat held out for an ended command is withdrawn
          if (k == 0) holding = 0;
          if (held.size() == 0) gap = $urandom_range(cmd_gap_max, 0);
        end
      end

      if (vif.wr_cmd_valid[index] && vif.wr_cmd_ready[index]) begin
        wr_cmd_t cur = pending.pop_front();
        if (held.size() >= 2) fail("a third command accepted");
        if (held.size() != 0) overlaps++;
        for (int unsigned j = 0; j < GUARD_BYTES; j++) begin
          cur.guard_before[j] = model.read_byte(cur.addr - GUARD_BYTES + j);
          cur.guard_after[j]  = model.read_byte(cur.addr + cur.bytes + j);
        end
        cur.accept_cycle = edge_cycle;
        cur.beats = 0;
        held.push_back(cur);
      end
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          held.delete();
          holding = 0;
          vif.wr_cmd_valid[index] = 0;
          vif.wr_abort[index] = 0;
          vif.wr_valid[index] = 0;
          #1;
          if (vif.wr_cmd_ready[index] !== 1'b0 || vif.wr_ready[index] !== 1'b0) begin
            fail("ready high in reset");
          end
        end else begin
          drive();
          #1;
          sample ();
        end
      end
    endtask
  endclass

endpackage
