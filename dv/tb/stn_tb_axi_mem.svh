// MEMORY TIMING
class stn_tb_mem_cfg;
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int ar_ready_pct = 70;
  int r_valid_pct = 80;  // R beat offered in a cycle where one is due
  int b_valid_pct = 80;
  int rd_lat_min = 2;
  int rd_lat_max = 24;
  int wr_lat_min = 1;
  int wr_lat_max = 16;

  // A plain memory of fixed latency, for cycle counts
  function void set_fast();
    aw_ready_pct = 100;
    w_ready_pct = 100;
    ar_ready_pct = 100;
    r_valid_pct = 100;
    b_valid_pct = 100;
    rd_lat_min = 8;
    rd_lat_max = 8;
    wr_lat_min = 4;
    wr_lat_max = 4;
  endfunction

  // A slow system memory: every handshake at once, one latency for reads and writes
  function void set_latency(int cycles);
    set_fast();
    rd_lat_min = cycles;
    rd_lat_max = cycles;
    wr_lat_min = cycles;
    wr_lat_max = cycles;
  endfunction

  function void set_write_backpressure();
    w_ready_pct = 8;
    aw_ready_pct = 30;
    b_valid_pct = 30;
    wr_lat_min = 20;
    wr_lat_max = 80;
  endfunction
endclass

// INJECTED ERROR RESPONSE
class stn_tb_fault;
  bit        is_read;
  int        id;
  bit [31:0] addr;  // word whose beat or burst answers with the error
  bit [1:0]  resp;
  bit        fired;
  longint    fire_cycle;

  // ERROR KINDS OF THE ERROR TESTS, all off by default
  int        skip;  // matching beats or bursts let through before the error
  bit        whole_burst;  // every beat of the matching read burst answers with the error
  bit        poison;  // an errored read beat carries inverted data
  bit        drop;  // an errored write burst is not stored
  int        delay;  // extra cycles before the errored write response
  bit        active;  // inside the whole errored read burst
endclass

typedef struct {
  int        id;
  bit [31:0] addr;
  int        beats;
  longint    cycle;
} stn_tb_burst_t;

typedef struct {
  bit [63:0] data;
  bit [7:0]  strb;
  bit        last;
} stn_tb_beat_t;

typedef struct {
  bit [1:0] resp;
  longint   due;
} stn_tb_bresp_t;

typedef struct {
  bit [31:0] addr;
  int        beats;
  int        beat;
  longint    due;
} stn_tb_rburst_t;

class stn_tb_axi_mem;
  localparam int IDS = 1 << stn_pkg::AXI_ID_W;
  localparam bit [1:0] RESP_OKAY = 2'b00;

  virtual stn_tb_axi_if vif;
  stn_tb_mem_cfg        cfg;
  stn_rng               rng;
  stn_tb_windows        windows;
  stn_tb_fault          faults[$];
  bit [63:0]            words[bit [28:0]];
  longint               cycle;

  // TRAFFIC LOG
  stn_tb_burst_t        ar_log[$];
  stn_tb_burst_t        aw_log[$];
  int                   reads_open;

  // CHANNEL STATE
  stn_tb_burst_t        aw_q[$];
  stn_tb_beat_t         w_q[$];
  stn_tb_bresp_t        b_q[IDS][$];
  stn_tb_rburst_t       r_q[IDS][$];
  bit                   b_active;
  int                   b_id;
  bit                   r_active;
  int                   r_id;

  // OPEN AT THE LAST RESET
  int                   reset_reads_open;
  int                   reset_writes_open;
  int                   reset_sb_writes_open;  // soft-buffer write bursts among them
  int                   reads_open_max;

  function new(virtual stn_tb_axi_if vif, stn_tb_windows windows, longint unsigned seed);
    this.vif = vif;
    this.windows = windows;
    cfg = new();
    rng = new(seed);
  endfunction

  function int range(int lo, int hi);
    return lo + int'(rng.next32() % 32'(hi - lo + 1));
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  // BACKDOOR
  function void write_byte(bit [31:0] addr, byte value);
    bit [63:0] word = words.exists(addr[31:3]) ? words[addr[31:3]] : '0;
    word[8*addr[2:0]+:8] = value;
    words[addr[31:3]] = word;
  endfunction

  function byte read_byte(bit [31:0] addr);
    if (!words.exists(addr[31:3])) return 8'h00;
    return words[addr[31:3]][8*addr[2:0]+:8];
  endfunction

  function void write_bytes(bit [31:0] addr, input byte data[]);
    foreach (data[i]) write_byte(addr + 32'(i), data[i]);
  endfunction

  function void fill(bit [31:0] addr, int count, byte pattern[]);
    for (int i = 0; i < count; i++) write_byte(addr + 32'(i), pattern[i%pattern.size()]);
  endfunction

  function void free(bit [31:0] addr, int count);
    for (bit [31:0] a = {addr[31:3], 3'b000}; a < addr + 32'(count); a += 8) words.delete(a[31:3]);
  endfunction

  function void arm(bit is_read, int id, bit [31:0] addr, bit [1:0] resp);
    stn_tb_fault f = new();
    f.is_read = is_read;
    f.id = id;
    f.addr = {addr[31:3], 3'b000};
    f.resp = resp;
    faults.push_back(f);
  endfunction

  function int count_bursts(bit is_read, int id, bit [31:0] lo, bit [31:0] hi, longint since);
    int count = 0;
    if (is_read) begin
      foreach (ar_log[i]) begin
        if (ar_log[i].id == id && ar_log[i].cycle >= since && ar_log[i].addr >= lo
            && ar_log[i].addr < hi)
          count++;
      end
    end else begin
      foreach (aw_log[i]) begin
        if (aw_log[i].id == id && aw_log[i].cycle >= since && aw_log[i].addr >= lo
            && aw_log[i].addr < hi)
          count++;
      end
    end
    return count;
  endfunction

  function bit idle();
    if (aw_q.size() != 0 || w_q.size() != 0 || b_active || r_active) return 1'b0;
    for (int id = 0; id < IDS; id++) begin
      if (b_q[id].size() != 0 || r_q[id].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Write bursts with an address, data or response still to move
  function int writes_open();
    int count = aw_q.size() + (w_q.size() > aw_beats() ? 1 : 0);
    for (int id = 0; id < IDS; id++) count += b_q[id].size();
    return count;
  endfunction

  function int aw_beats();
    int beats = 0;
    foreach (aw_q[i]) beats += aw_q[i].beats;
    return beats;
  endfunction

  // Soft-buffer write bursts with an address or response still to move
  function int sb_writes_open();
    int count = b_q[stn_pkg::STREAM_SB_WR].size();
    foreach (aw_q[i]) if (aw_q[i].id == int'(stn_pkg::STREAM_SB_WR)) count++;
    return count;
  endfunction

  // RESET
  function void flush();
    if (!idle()) begin
      reset_reads_open = reads_open;
      reset_writes_open = writes_open();
      reset_sb_writes_open = sb_writes_open();
    end
    aw_q.delete();
    w_q.delete();
    for (int id = 0; id < IDS; id++) begin
      b_q[id].delete();
      r_q[id].delete();
    end
    b_active = 1'b0;
    r_active = 1'b0;
    reads_open = 0;
  endfunction

  task drive_idle();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.arready <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
    vif.rvalid  <= 1'b0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
  endtask

  // WRITE SIDE
  function void accept_aw();
    stn_tb_burst_t b;
    b.id = int'(vif.awid);
    b.addr = vif.awaddr;
    b.beats = int'(vif.awlen) + 1;
    b.cycle = cycle;
    aw_q.push_back(b);
    aw_log.push_back(b);
    stn_tb_cover::hit($sformatf("axi_aw_id%0d", b.id));
    if (b.beats == stn_pkg::BURST_BEATS_MAX) stn_tb_cover::hit("axi_aw_len16");
  endfunction

  function void accept_w();
    stn_tb_beat_t beat;
    beat.data = vif.wdata;
    beat.strb = vif.wstrb;
    beat.last = vif.wlast;
    w_q.push_back(beat);
    if (beat.strb != 8'hFF) stn_tb_cover::hit("axi_w_partial");
  endfunction

  function void complete_writes();
    while (aw_q.size() != 0 && w_q.size() >= aw_q[0].beats) begin
      stn_tb_burst_t b = aw_q.pop_front();
      stn_tb_bresp_t r;
      bit drop;
      int delay;
      r.resp = RESP_OKAY;
      write_fault(b, r.resp, drop, delay);
      for (int i = 0; i < b.beats; i++) begin
        stn_tb_beat_t beat = w_q.pop_front();
        bit [31:0] addr = b.addr + 32'(8 * i);
        if (beat.last != (i == b.beats - 1)) begin
          stn_tb_report::fail(-1, "WLAST", $sformatf("beat %0d of %0d", b.beats - 1, b.beats),
                              $sformatf("WLAST=%0d on beat %0d", beat.last, i));
        end
        windows.check_strobe(b.id, addr, beat.strb);
        for (int lane = 0; lane < 8; lane++) begin
          if (beat.strb[lane]) begin
            windows.check_write(b.id, addr + 32'(lane), cycle, beat.data[8*lane+:8]);
            if (!drop) write_byte(addr + 32'(lane), beat.data[8*lane+:8]);
          end
        end
      end
      r.due = cycle + longint'(range(cfg.wr_lat_min, cfg.wr_lat_max)) + longint'(delay);
      b_q[b.id].push_back(r);
    end
  endfunction

  // Any ID whose oldest response is due may go next, so responses pass each other across IDs
  function int pick_due(bit is_read);
    int due_ids[$];
    for (int id = 0; id < IDS; id++) begin
      if (is_read && r_q[id].size() != 0 && r_q[id][0].due <= cycle) due_ids.push_back(id);
      if (!is_read && b_q[id].size() != 0 && b_q[id][0].due <= cycle) due_ids.push_back(id);
    end
    if (due_ids.size() == 0) return -1;
    if (due_ids.size() > 1) stn_tb_cover::hit(is_read ? "axi_r_choice" : "axi_b_choice");
    return due_ids[range(0, due_ids.size() - 1)];
  endfunction

  task drive_b();
    int id;
    if (b_active) return;
    if (!chance(cfg.b_valid_pct)) begin
      vif.bvalid <= 1'b0;
      return;
    end
    id = pick_due(1'b0);
    if (id < 0) begin
      vif.bvalid <= 1'b0;
      return;
    end
    b_active = 1'b1;
    b_id = id;
    vif.bvalid <= 1'b1;
    vif.bid <= stn_pkg::AXI_ID_W'(id);
    vif.bresp <= b_q[id][0].resp;
  endtask

  // READ SIDE
  function void accept_ar();
    stn_tb_burst_t b;
    stn_tb_rburst_t r;
    b.id = int'(vif.arid);
    b.addr = vif.araddr;
    b.beats = int'(vif.arlen) + 1;
    b.cycle = cycle;
    ar_log.push_back(b);
    windows.check_read(b.id, b.addr, b.beats, cycle);
    r.addr = b.addr;
    r.beats = b.beats;
    r.beat = 0;
    r.due = cycle + longint'(range(cfg.rd_lat_min, cfg.rd_lat_max));
    r_q[b.id].push_back(r);
    reads_open++;
    if (reads_open > reads_open_max) reads_open_max = reads_open;
    if (reads_open == stn_pkg::READS_OUTSTANDING) stn_tb_cover::hit("axi_reads_open8");
    stn_tb_cover::hit($sformatf("axi_ar_id%0d", b.id));
  endfunction

  task drive_r();
    int id;
    bit [31:0] addr;
    bit [1:0] resp;
    bit poison;
    if (r_active) return;
    if (!chance(cfg.r_valid_pct)) begin
      vif.rvalid <= 1'b0;
      return;
    end
    id = pick_due(1'b1);
    if (id < 0) begin
      vif.rvalid <= 1'b0;
      return;
    end
    addr = r_q[id][0].addr + 32'(8 * r_q[id][0].beat);
    resp = RESP_OKAY;
    poison = 1'b0;
    read_fault(id, r_q[id][0], resp, poison);
    r_active = 1'b1;
    r_id = id;
    vif.rvalid <= 1'b1;
    vif.rid <= stn_pkg::AXI_ID_W'(id);
    vif.rdata <= (words.exists(addr[31:3]) ? words[addr[31:3]] : '0) ^ {64{poison}};
    vif.rresp <= resp;
    vif.rlast <= r_q[id][0].beat == r_q[id][0].beats - 1;
  endtask

  function void r_done();
    r_active = 1'b0;
    r_q[r_id][0].beat++;
    if (r_q[r_id][0].beat == r_q[r_id][0].beats) begin
      void'(r_q[r_id].pop_front());
      reads_open--;
    end
  endfunction

  // ERROR RESPONSES
  // A read fault answers the beat of its word, or with whole_burst every beat of the burst
  // that holds it. A write fault answers the burst that covers its word. Each fault lets
  // skip matches pass first and fires once.
  function void read_fault(int id, stn_tb_rburst_t burst, inout bit [1:0] resp, inout bit poison);
    bit [31:0] addr = burst.addr + 32'(8 * burst.beat);
    foreach (faults[f]) begin
      stn_tb_fault fault = faults[f];
      bit          hit;
      if (!fault.is_read || fault.id != id) continue;
      if (fault.active) begin
        hit = 1'b1;
        if (burst.beat == burst.beats - 1) fault.active = 1'b0;
      end else if (fault.fired) begin
        continue;
      end else if (fault.whole_burst) begin
        hit = burst.beat == 0 && fault.addr >= burst.addr
              && fault.addr < burst.addr + 32'(8 * burst.beats);
      end else begin
        hit = fault.addr == addr;
      end
      if (!hit) continue;
      if (!fault.fired && fault.skip > 0) begin
        fault.skip--;
        continue;
      end
      if (!fault.fired) begin
        fault.fired = 1'b1;
        fault.fire_cycle = cycle;
        fault.active = fault.whole_burst && burst.beats > 1;
      end
      resp = fault.resp;
      poison |= fault.poison;
    end
  endfunction

  function void write_fault(stn_tb_burst_t b, inout bit [1:0] resp, output bit drop,
                           output int delay);
    drop = 1'b0;
    delay = 0;
    foreach (faults[f]) begin
      stn_tb_fault fault = faults[f];
      if (fault.is_read || fault.fired || fault.id != b.id || fault.addr < b.addr
          || fault.addr >= b.addr + 32'(8 * b.beats)) begin
        continue;
      end
      if (fault.skip > 0) begin
        fault.skip--;
        continue;
      end
      fault.fired = 1'b1;
      fault.fire_cycle = cycle;
      resp = fault.resp;
      drop |= fault.drop;
      delay += fault.delay;
    end
  endfunction

  // ONE CYCLE AT A TIME
  task run();
    drive_idle();
    forever begin
      @(posedge vif.i_clk);
      cycle++;
      if (!vif.rst_n) begin
        flush();
        drive_idle();
        continue;
      end

      if (vif.awvalid && vif.awready) accept_aw();
      if (vif.wvalid && vif.wready) accept_w();
      if (vif.arvalid && vif.arready) accept_ar();
      if (vif.bvalid && vif.bready) begin
        b_active = 1'b0;
        void'(b_q[b_id].pop_front());
      end
      if (vif.rvalid && vif.rready) r_done();
      complete_writes();

      vif.awready <= chance(cfg.aw_ready_pct);
      vif.wready  <= chance(cfg.w_ready_pct);
      vif.arready <= chance(cfg.ar_ready_pct);
      drive_b();
      drive_r();
    end
  endtask
endclass
