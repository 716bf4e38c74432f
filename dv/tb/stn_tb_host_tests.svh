// TESTS OF THE HOST PORT, THE RING AND THE INTERRUPT
class stn_tb_host_tests extends stn_tb_reset_tests;
  // Register map typed from the interface note, not taken from the package
  localparam bit [11:0] MAP_ID = 12'h000;
  localparam bit [11:0] MAP_VERSION = 12'h004;
  localparam bit [11:0] MAP_STATUS = 12'h008;
  localparam bit [11:0] MAP_IRQ_ENABLE = 12'h00C;
  localparam bit [11:0] MAP_IRQ_STATUS = 12'h010;
  localparam bit [11:0] MAP_RING_PI = 12'h014;
  localparam bit [11:0] MAP_DISPATCH_IDX = 12'h018;
  localparam bit [11:0] MAP_CQ_PI = 12'h01C;
  localparam bit [11:0] MAP_CQ_CI = 12'h020;
  localparam bit [11:0] MAP_HALT = 12'h024;
  localparam bit [11:0] MAP_RESUME = 12'h028;
  localparam bit [11:0] MAP_PERM = 12'h080;
  localparam bit [11:0] MAP_DESC = 12'h400;
  localparam bit [11:0] MAP_CMPL = 12'h800;
  localparam bit [31:0] ID_VALUE = 32'h5354_4E44;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;

  // Spare bits of descriptor words 0 to 6
  localparam bit [31:0] DESC_SPARE[7] = '{32'h20E0_0080, 32'hE000_E000, 32'hFC00_FC00,
                                          32'hFFFF_8000, 32'hFFFF_8000, 32'hFF00_0000,
                                          32'hFFFF_F000};

  typedef enum int {
    KIND_HOLE,
    KIND_RO,
    KIND_RW,
    KIND_WO,
    KIND_PERM,
    KIND_DESC,
    KIND_CMPL
  } kind_e;

  // Sampled edges of one access, -1 if not seen
  typedef struct {
    longint aw_shown;
    longint aw_taken;
    longint w_shown;
    longint w_taken;
    longint b_shown;
    longint b_taken;
  } write_times_t;

  typedef struct {
    longint ar_shown;
    longint ar_taken;
    longint r_shown;
    longint r_taken;
  } read_times_t;

  bit        write_accepted;  // AW and W of the raw write in progress are both taken
  bit        read_answered;  // RVALID of the raw read in progress has been seen
  int        notes;
  longint    final_word[string];  // completion words that must not change once posted
  int        reset_ends;  // resets that ended during the test
  int        first_cycle_idle[$];  // of them, those with no AXI4-Lite access in the next cycle


  function new(stn_tb_env env, int jobs, string latency_file);
    super.new(env, jobs, latency_file);
  endfunction

  // Every test runs here, so the first cycle after each of its resets is judged for all
  virtual task run(string name);
    fork
      watch_reset_ends();
    join_none
    case (name)
      "host_regmap": host_regmap();
      "host_axil_order": host_axil_order();
      "host_irq_clear": host_irq_clear();
      "host_resume_race": host_resume_race();
      "host_ring": host_ring();
      default: super.run(name);
    endcase
    check_first_cycles();
  endtask

  // FIRST CYCLE OUT OF RESET
  // The edge that first samples i_rst_n high must also sample AWVALID, WVALID or ARVALID,
  // or the test never presented its access in the first cycle after that reset
  task watch_reset_ends();
    bit in_reset = 1'b0;
    forever begin
      @(posedge env.vif.i_clk);
      if (!env.vif.rst_n) begin
        in_reset = 1'b1;
        continue;
      end
      if (in_reset) begin
        reset_ends++;
        if (!(env.vif.awvalid || env.vif.wvalid || env.vif.arvalid)) begin
          first_cycle_idle.push_back(reset_ends);
        end
      end
      in_reset = 1'b0;
    end
  endtask

  function void check_first_cycles();
    if (reset_ends != 0) begin
      $display("RESETS %0d ended, %0d with an AXI4-Lite access in the first cycle after",
               reset_ends, reset_ends - first_cycle_idle.size());
    end
    foreach (first_cycle_idle[i]) begin
      stn_tb_report::fail(-1, $sformatf(
                          "test precondition: access in the first cycle after reset %0d",
                          first_cycle_idle[i]), "AWVALID, WVALID or ARVALID", "none");
    end
  endfunction

  // REGISTER MAP
  function kind_e kind(bit [11:0] addr);
    bit [11:0] word = {addr[11:2], 2'b00};
    if (word inside {MAP_ID, MAP_VERSION, MAP_STATUS, MAP_IRQ_STATUS, MAP_DISPATCH_IDX, MAP_CQ_PI,
                     MAP_HALT}) begin
      return KIND_RO;
    end
    if (word inside {MAP_IRQ_ENABLE, MAP_RING_PI, MAP_CQ_CI}) return KIND_RW;
    if (word == MAP_RESUME) return KIND_WO;
    if (word >= MAP_PERM && word < MAP_PERM + 12'h080) return KIND_PERM;
    if (word >= MAP_DESC && word < MAP_DESC + 12'h400) return KIND_DESC;
    if (word >= MAP_CMPL && word < MAP_CMPL + 12'h400) return KIND_CMPL;
    return KIND_HOLE;
  endfunction

  // Reset value under the bits the note fixes
  function bit reset_value(bit [11:0] addr, output bit [31:0] value, output bit [31:0] mask);
    value = '0;
    mask = '0;
    case (addr)
      MAP_ID: begin
        value = ID_VALUE;
        mask = '1;
      end
      MAP_VERSION: begin
        value = VERSION_VALUE;
        mask = '1;
      end
      MAP_STATUS: mask = 32'h3;
      MAP_IRQ_ENABLE, MAP_IRQ_STATUS: mask = 32'h1;
      MAP_RING_PI, MAP_DISPATCH_IDX, MAP_CQ_PI, MAP_CQ_CI: mask = 32'h1F;
      MAP_HALT: mask = 32'h1;
      MAP_RESUME: mask = '1;
      default: begin
        if (kind(addr) != KIND_PERM) return 1'b0;
        value = 32'(stn_tb_jobgen::STANDARD_PERM[(addr-MAP_PERM)/4]);
        mask = 32'h1F;
      end
    endcase
    return 1'b1;
  endfunction

  // Bits outside every field, whose value the note does not give
  function bit [31:0] spare_bits(bit [11:0] addr);
    case (addr)
      MAP_STATUS: return ~32'h3;
      MAP_IRQ_ENABLE, MAP_IRQ_STATUS: return ~32'h1;
      MAP_RING_PI, MAP_DISPATCH_IDX, MAP_CQ_PI, MAP_CQ_CI: return ~32'h1F;
      MAP_HALT: return ~32'h1F01;
      default: return kind(addr) == KIND_PERM ? ~32'h1F : 32'h0;
    endcase
  endfunction

  function void note(string what);
    notes++;
    $display("NOTE %s", what);
  endfunction

  function bit [3:0] random_strobes();
    return env.gen.chance(15) ? 4'h0 : 4'(env.range(1, 15));
  endfunction

  function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    bit [31:0] result = old;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  // RAW CHANNEL DRIVERS
  // Each VALID rises after its own count of edges, and BREADY or RREADY stays low for a count
  // of edges once the response is offered.
  task raw_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, int aw_at, int w_at,
                 int b_hold, output int resp, output write_times_t t);
    virtual stn_tb_axil_if vif = env.vif;
    int edges = 0;
    int hold = b_hold;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit b_seen = 1'b0;
    t = '{default: -1};
    env.host.write_lock.get();
    write_accepted = 1'b0;
    vif.awaddr <= addr;
    vif.awprot <= 3'(env.rng.next32());
    vif.wdata <= data;
    vif.wstrb <= strb;
    vif.awvalid <= aw_at == 0;
    vif.wvalid <= w_at == 0;
    vif.bready <= b_hold == 0;
    resp = ABORT;
    forever begin
      @(posedge vif.i_clk);
      edges++;
      if (!vif.rst_n) break;
      if (vif.awvalid && t.aw_shown < 0) t.aw_shown = longint'(vif.cycle);
      if (vif.wvalid && t.w_shown < 0) t.w_shown = longint'(vif.cycle);
      if (vif.bvalid && t.b_shown < 0) t.b_shown = longint'(vif.cycle);
      if (vif.bvalid && vif.bready) begin
        resp = int'(vif.bresp);
        t.b_taken = longint'(vif.cycle);
        break;
      end
      if (vif.awvalid && vif.awready) begin
        aw_done = 1'b1;
        t.aw_taken = longint'(vif.cycle);
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1'b1;
        t.w_taken = longint'(vif.cycle);
      end
      if (aw_done && w_done) write_accepted = 1'b1;
      if (vif.bvalid) b_seen = 1'b1;
      if (b_seen && hold > 0) hold--;
      vif.awvalid <= !aw_done && edges >= aw_at;
      vif.wvalid <= !w_done && edges >= w_at;
      vif.bready <= b_seen ? hold == 0 : b_hold == 0;
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    env.host.write_lock.put();
  endtask

  task raw_read(bit [11:0] addr, int ar_at, int r_hold, output bit [31:0] data,
                output int resp, output read_times_t t);
    virtual stn_tb_axil_if vif = env.vif;
    int edges = 0;
    int hold = r_hold;
    bit ar_done = 1'b0;
    bit r_seen = 1'b0;
    t = '{default: -1};
    env.host.read_lock.get();
    read_answered = 1'b0;
    vif.araddr <= addr;
    vif.arprot <= 3'(env.rng.next32());
    vif.arvalid <= ar_at == 0;
    vif.rready <= r_hold == 0;
    resp = ABORT;
    data = '0;
    forever begin
      @(posedge vif.i_clk);
      edges++;
      if (!vif.rst_n) break;
      if (vif.arvalid && t.ar_shown < 0) t.ar_shown = longint'(vif.cycle);
      if (vif.rvalid && t.r_shown < 0) t.r_shown = longint'(vif.cycle);
      if (vif.rvalid && vif.rready) begin
        resp = int'(vif.rresp);
        data = vif.rdata;
        t.r_taken = longint'(vif.cycle);
        break;
      end
      if (vif.arvalid && vif.arready) begin
        ar_done = 1'b1;
        t.ar_taken = longint'(vif.cycle);
      end
      if (vif.rvalid) begin
        r_seen = 1'b1;
        read_answered = 1'b1;
      end
      if (r_seen && hold > 0) hold--;
      vif.arvalid <= !ar_done && edges >= ar_at;
      vif.rready <= r_seen ? hold == 0 : r_hold == 0;
    end
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    env.host.read_lock.put();
  endtask

  // Second write presented while BREADY of the first is held low
  task write_pair(bit [11:0] addr[2], bit [31:0] data[2], int b_hold, output int resp[2],
                  output longint taken[2], output longint answered[2]);
    virtual stn_tb_axil_if vif = env.vif;
    int n = 0;
    int hold = b_hold;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit b_seen = 1'b0;
    env.host.write_lock.get();
    resp = '{ABORT, ABORT};
    taken = '{-1, -1};
    answered = '{-1, -1};
    vif.awaddr <= addr[0];
    vif.wdata <= data[0];
    vif.wstrb <= 4'hF;
    vif.awvalid <= 1'b1;
    vif.wvalid <= 1'b1;
    vif.bready <= 1'b0;
    while (n < 2) begin
      @(posedge vif.i_clk);
      if (!vif.rst_n) break;
      if (vif.bvalid && vif.bready) begin
        resp[n] = int'(vif.bresp);
        answered[n] = longint'(vif.cycle);
        n++;
        b_seen = 1'b0;
        hold = b_hold;
        if (n == 2) break;
      end
      if (vif.awvalid && vif.awready) aw_done = 1'b1;
      if (vif.wvalid && vif.wready) w_done = 1'b1;
      if (aw_done && w_done) begin
        // next write
        int next = taken[0] < 0 ? 0 : 1;
        taken[next] = longint'(vif.cycle);
        aw_done = 1'b0;
        w_done = 1'b0;
        if (next == 0) begin
          vif.awaddr <= addr[1];
          vif.wdata <= data[1];
        end
      end
      if (vif.bvalid && !vif.bready) b_seen = 1'b1;
      if (b_seen && hold > 0) hold--;
      vif.awvalid <= taken[1] < 0 && !aw_done;
      vif.wvalid <= taken[1] < 0 && !w_done;
      vif.bready <= b_seen && hold == 0;
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    env.host.write_lock.put();
  endtask

  // Second read presented while RREADY of the first is held low
  task read_pair(bit [11:0] addr[2], int r_hold, output bit [31:0] data[2], output int resp[2],
                 output longint taken[2], output longint answered[2]);
    virtual stn_tb_axil_if vif = env.vif;
    int n = 0;
    int hold = r_hold;
    bit r_seen = 1'b0;
    env.host.read_lock.get();
    resp = '{ABORT, ABORT};
    data = '{0, 0};
    taken = '{-1, -1};
    answered = '{-1, -1};
    vif.araddr  <= addr[0];
    vif.arvalid <= 1'b1;
    vif.rready  <= 1'b0;
    while (n < 2) begin
      @(posedge vif.i_clk);
      if (!vif.rst_n) break;
      if (vif.rvalid && vif.rready) begin
        resp[n] = int'(vif.rresp);
        data[n] = vif.rdata;
        answered[n] = longint'(vif.cycle);
        n++;
        r_seen = 1'b0;
        hold = r_hold;
        if (n == 2) break;
      end
      if (vif.arvalid && vif.arready) begin
        int next = taken[0] < 0 ? 0 : 1;
        taken[next] = longint'(vif.cycle);
        if (next == 0) vif.araddr <= addr[1];
      end
      if (vif.rvalid && !vif.rready) r_seen = 1'b1;
      if (r_seen && hold > 0) hold--;
      vif.arvalid <= taken[1] < 0;
      vif.rready  <= r_seen && hold == 0;
    end
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    env.host.read_lock.put();
  endtask

  // O_IRQ OVER A WINDOW
  task irq_window(int edges, output int low, output longint first_low, output longint last_low);
    low = 0;
    first_low = -1;
    last_low = -1;
    repeat (edges) begin
      @(posedge env.vif.i_clk);
      if (!env.vif.irq) begin
        low++;
        if (first_low < 0) first_low = longint'(env.vif.cycle);
        last_low = longint'(env.vif.cycle);
      end
    end
  endtask

  task irq_first_rise(int edges, output longint rise);
    bit was_high = env.vif.irq;
    rise = -1;
    repeat (edges) begin
      @(posedge env.vif.i_clk);
      if (env.vif.irq && !was_high) begin
        rise = longint'(env.vif.cycle);
        return;
      end
      was_high = env.vif.irq;
    end
  endtask

  task wait_axi_aw(int id, int max_cycles, output longint cycle);
    virtual stn_tb_axi_if axi = env.mem.vif;
    cycle = -1;
    repeat (max_cycles) begin
      @(posedge axi.i_clk);
      if (axi.awvalid && axi.awready && int'(axi.awid) == id) begin
        cycle = longint'(env.vif.cycle);
        return;
      end
    end
    stn_tb_report::fail(-1, $sformatf("AW of ID %0d", id), $sformatf("within %0d cycles",
                        max_cycles), "none");
  endtask

  // Short decode job
  function stn_tb_job short_decode(bit irq);
    stn_tb_job j = env.gen.make(K_MIN);
    j.d.iter_limit = ITER_W'(env.range(1, 2));
    j.d.sb_write = 1'b0;
    j.d.harq = 1'b0;
    j.d.irq = irq;
    env.prepare(j);
    return j;
  endfunction

  // REGISTER MAP, ACCESS TYPES, FIELD WIDTHS AND STROBES
  task read_map(output bit [31:0] image[1024], input string when, input bit check_reset);
    for (int i = 0; i < 1024; i++) begin
      bit [11:0] addr = 12'(4 * i);
      bit [31:0] value;
      bit [31:0] mask;
      bit [31:0] data;
      int        resp;
      env.host.read(addr, data, resp);
      image[i] = data;
      if (kind(addr) == KIND_HOLE) begin
        stn_tb_report::check_int(-1, $sformatf("RRESP at unlisted 0x%03h %s", addr, when), SLVERR,
                                 resp);
        stn_tb_report::check_hex(-1, $sformatf("data at unlisted 0x%03h %s", addr, when), 0, data);
        continue;
      end
      stn_tb_report::check_int(-1, $sformatf("RRESP at 0x%03h %s", addr, when), OKAY, resp);
      if (check_reset && reset_value(addr, value, mask)) begin
        if ((data & mask) != (value & mask)) begin
          stn_tb_report::fail(-1, $sformatf("register 0x%03h %s", addr, when), $sformatf(
                              "0x%08h under mask 0x%08h", value & mask, mask), $sformatf(
                              "0x%08h", data));
        end
        if ((data & spare_bits(addr)) != 0) begin
          stn_tb_report::fail(-1, $sformatf("bits outside the fields of register 0x%03h %s", addr,
                              when), "0", $sformatf("0x%08h", data & spare_bits(addr)));
        end
      end
    end
  endtask

  task host_regmap();
    bit [31:0] reset_image[1024];
    bit [31:0] after[1024];
    bit [31:0] desc_image[256];
    bit [31:0] data;
    int        resp;
    int        columns[32];
    stn_tb_job list[$];
    longint    reads_before;
    longint    writes_before;

    quiet_host();
    // package constants
    stn_tb_report::check_hex(-1, "package ID value", ID_VALUE, BLOCK_ID);
    stn_tb_report::check_hex(-1, "package VERSION value", VERSION_VALUE, BLOCK_VERSION);
    stn_tb_report::check_hex(-1, "package RING_PI offset", MAP_RING_PI, REG_RING_PI);
    stn_tb_report::check_hex(-1, "package CQ_CI offset", MAP_CQ_CI, REG_CQ_CI);
    stn_tb_report::check_hex(-1, "package HALT offset", MAP_HALT, REG_HALT);
    stn_tb_report::check_hex(-1, "package RESUME offset", MAP_RESUME, REG_RESUME);

    // every word out of reset
    read_map(reset_image, "out of reset", 1'b1);
    env.host.read_expect(MAP_VERSION, VERSION_VALUE, '1, "VERSION reads 1.0");
    stn_tb_cover::hit("host_map_swept");

    // descriptor words and strobes
    for (int i = 0; i < 256; i++) begin
      desc_image[i] = env.rng.next32();
      env.host.write_expect(MAP_DESC + 12'(4 * i), desc_image[i], OKAY, "free descriptor word");
    end
    for (int i = 0; i < 256; i++) begin
      bit [31:0] value = env.rng.next32();
      bit [3:0]  strb = random_strobes();
      env.host.write_expect(MAP_DESC + 12'(4 * i), value, OKAY, "strobed descriptor word", strb);
      desc_image[i] = merge(desc_image[i], value, strb);
    end
    for (int i = 0; i < 256; i++) begin
      env.host.read_expect(MAP_DESC + 12'(4 * i), desc_image[i], '1,
                           $sformatf("descriptor word 0x%03h after strobed writes", 12'(4 * i)));
    end

    // refused writes
    reads_before = env.mem.ar_log.size();
    writes_before = env.mem.aw_log.size();
    for (int i = 0; i < 1024; i++) begin
      bit [11:0] addr = 12'(4 * i);
      kind_e     k = kind(addr);
      if (!(k inside {KIND_HOLE, KIND_RO, KIND_CMPL})) continue;
      env.host.write_expect(addr + 12'(env.range(0, 3)), env.rng.next32(), SLVERR,
                            $sformatf("%s word", k.name()), random_strobes());
    end
    foreach (reset_image[i]) begin
      bit [11:0] addr = 12'(4 * i);
      if (kind(addr) != KIND_RO) continue;
      env.host.write_expect(addr, '1, SLVERR, "read-only register, all ones", 4'hF);
      env.host.write_expect(addr, '0, SLVERR, "read-only register, no strobes", 4'h0);
    end
    env.host.write_expect(MAP_VERSION, 32'h0001_0000, SLVERR, "VERSION");
    env.host.write_expect(MAP_RESUME, 32'hFFFF_FFFE, OKAY, "RESUME bit 0 clear, not halted");
    env.host.write_expect(MAP_RESUME, 32'h1, OKAY, "RESUME while not halted");
    env.host.read_expect(MAP_RESUME, 32'h0, '1, "RESUME reads zero");
    stn_tb_cover::hit("host_map_refused");

    // nothing moved
    read_map(after, "after the refused writes", 1'b1);
    for (int i = 0; i < 1024; i++) begin
      bit [11:0] addr = 12'(4 * i);
      kind_e     k = kind(addr);
      if (k == KIND_DESC) begin
        stn_tb_report::check_hex(-1, $sformatf("descriptor word 0x%03h after refused writes", addr),
                                 desc_image[i - 256], after[i]);
      end else if (k != KIND_HOLE && after[i] != reset_image[i]) begin
        stn_tb_report::fail(-1, $sformatf("word 0x%03h after refused writes", addr), $sformatf(
                            "0x%08h as before", reset_image[i]), $sformatf("0x%08h", after[i]));
      end
    end
    if (env.mem.ar_log.size() != reads_before || env.mem.aw_log.size() != writes_before) begin
      stn_tb_report::fail(-1, "AXI4 traffic from register writes", "none", "bursts");
    end
    if (env.vif.irq) stn_tb_report::fail(-1, "o_irq after the register sweep", "0", "1");

    // byte addresses
    for (int i = 0; i < 8; i++) begin
      int        entry = env.range(0, 31);
      bit [11:0] word = MAP_DESC + 12'(4 * env.range(0, 255));
      bit [31:0] value = env.rng.next32();
      env.host.write_expect(word + 12'(env.range(1, 3)), value, OKAY, "descriptor word, byte address");
      env.host.read_expect(word, value, '1, "descriptor word written at a byte address");
      env.host.write_expect(MAP_PERM + 12'(4 * entry + env.range(1, 3)),
                            32'(stn_tb_jobgen::STANDARD_PERM[entry]), OKAY, "PERM, byte address");
    end
    env.host.write_expect(MAP_IRQ_ENABLE + 12'(env.range(1, 3)), 32'h1, OKAY, "IRQ_ENABLE, byte address");
    env.host.read_expect(MAP_IRQ_ENABLE, 32'h1, 32'h1, "IRQ_ENABLE written at a byte address");

    // bits above each field
    env.host.write_expect(MAP_IRQ_ENABLE, 32'hFFFF_FFFE, OKAY, "IRQ_ENABLE bit 0 clear, others set");
    env.host.read_expect(MAP_IRQ_ENABLE, 32'h0, 32'h1, "IRQ_ENABLE bit 0 after 0xFFFFFFFE");
    env.host.write_expect(MAP_IRQ_ENABLE, 32'h8000_0001, OKAY, "IRQ_ENABLE");
    env.host.read_expect(MAP_IRQ_ENABLE, 32'h1, 32'h1, "IRQ_ENABLE bit 0 after 0x80000001");
    env.host.write_expect(MAP_IRQ_ENABLE, 32'h0, OKAY, "IRQ_ENABLE");
    env.host.write_expect(MAP_RING_PI, {env.rng.next32() & 32'hFFFF_FFE0}, OKAY,
                          "RING_PI rewritten with bits above the index");
    env.host.write_expect(MAP_RING_PI, 32'h5, OKAY, "RING_PI byte 0 not strobed", 4'b1110);
    env.host.write_expect(MAP_CQ_CI, {env.rng.next32() & 32'hFFFF_FFE0}, OKAY,
                          "CQ_CI rewritten with bits above the index");
    env.host.write_expect(MAP_CQ_CI, 32'h1, SLVERR, "CQ_CI past CQ_PI on an empty ring");
    env.cycles(500);
    env.host.read_expect(MAP_RING_PI, 0, 32'h1F, "RING_PI after rewrites");
    env.host.read_expect(MAP_CQ_CI, 0, 32'h1F, "CQ_CI after rewrites");
    env.host.read_expect(MAP_DISPATCH_IDX, 0, 32'h1F, "DISPATCH_IDX after RING_PI rewrites");
    env.host.read_expect(MAP_CQ_PI, 0, 32'h1F, "CQ_PI after RING_PI rewrites");
    env.host.read_expect(MAP_STATUS, 0, 32'h3, "STATUS after RING_PI rewrites");
    if (env.mem.ar_log.size() != reads_before || env.mem.aw_log.size() != writes_before) begin
      stn_tb_report::fail(-1, "AXI4 traffic after a doorbell on an empty ring", "none", "bursts");
    end

    // column table with spare bits set
    random_table(columns);
    for (int i = 0; i < 32; i++) begin
      bit [31:0] junk = env.rng.next32() & 32'hFFFF_FFE0;
      env.host.write_expect(MAP_PERM + 12'(4 * i), junk | 32'(columns[i]), OKAY,
                            "PERM entry with bits above the field", random_strobes() | 4'h1);
    end
    check_table(columns, "written with bits above each entry");
    env.perm = columns;
    stn_tb_cover::hit("host_field_widths");

    // The note lists the fields and nothing else, so spare bits must be ignored
    for (int i = 0; i < 6; i++) begin
      stn_tb_job j;
      if (i == 5) begin
        j = encode_job(env.gen.pick_k(10));
      end else begin
        j = env.gen.make(env.gen.pick_k(10));
        j.d.harq = i == 2;
        env.prepare(j);
      end
      j.what = "bits outside the descriptor fields set";
      list.push_back(j);
    end
    foreach (list[i]) begin
      env.submit(list[i], 1'b0);
      for (int w = 0; w < 7; w++) begin
        bit [31:0] word = list[i].word(w) | (env.rng.next32() & DESC_SPARE[w]);
        env.host.write_ok(MAP_DESC + 12'(64 * (list[i].index % 16) + 4 * w), word);
        env.host.read_expect(MAP_DESC + 12'(64 * (list[i].index % 16) + 4 * w), word, '1,
                             "descriptor word with spare bits read back");
      end
    end
    env.advance_pi();
    env.consumer_paused = 1'b0;
    env.drain(1500000);
    stn_tb_cover::hit("host_spare_descriptor_bits");

    // standard table, identity at the end
    quiet_host();
    write_table(stn_tb_jobgen::STANDARD_PERM, OKAY, "standard PERM while idle");
    env.perm = stn_tb_jobgen::STANDARD_PERM;
    env.host.read_expect(MAP_ID, ID_VALUE, '1, "ID at the end");
    env.host.read_expect(MAP_VERSION, VERSION_VALUE, '1, "VERSION at the end");
    $display("host_regmap: %0d notes", notes);
    env.consumer_paused = 1'b0;
    finish_jobs(200000);
  endtask

  // AXI4-LITE ORDER AND BACKPRESSURE
  // A read answered before the missing half of a write was presented can only see the old
  // value. A read presented with the last half, or after both halves are taken, sees the new.
  task pick_register(output bit [11:0] addr, output bit [31:0] mask);
    case (env.range(0, 5))
      0: begin
        addr = MAP_IRQ_ENABLE;
        mask = 32'h1;
      end
      1, 2: begin
        addr = MAP_PERM + 12'(4 * env.range(0, 31));
        mask = 32'h1F;
      end
      default: begin
        addr = MAP_DESC + 12'(64 * env.range(0, 15) + 4 * env.range(0, 15));
        mask = '1;
      end
    endcase
  endtask

  function bit [31:0] other_value(bit [31:0] old, bit [31:0] mask);
    bit [31:0] value;
    do value = env.rng.next32(); while ((value & mask) == (old & mask));
    return value;
  endfunction

  function void judge_read(string what, bit [31:0] seen, bit [31:0] old, bit [31:0] value,
                           bit [31:0] mask, bit want_old, bit want_new);
    seen &= mask;
    if (want_old && seen != (old & mask)) begin
      stn_tb_report::fail(-1, what, $sformatf("old 0x%08h", old & mask), $sformatf("0x%08h", seen));
    end else if (want_new && seen != (value & mask)) begin
      stn_tb_report::fail(-1, what, $sformatf("new 0x%08h", value & mask), $sformatf("0x%08h", seen));
    end else if (seen != (old & mask) && seen != (value & mask)) begin
      stn_tb_report::fail(-1, what, $sformatf("old 0x%08h or new 0x%08h", old & mask,
                          value & mask), $sformatf("0x%08h", seen));
    end
  endfunction

  task order_case(int variant);
    bit [11:0]    addr;
    bit [31:0]    mask;
    bit [31:0]    old;
    bit [31:0]    value;
    bit [31:0]    data;
    int           resp_w;
    int           resp_r;
    int           gap = env.range(1, 24);
    int           hold = env.range(4, 40);
    write_times_t wt;
    read_times_t  rt;
    string        what;

    pick_register(addr, mask);
    env.host.read_ok(addr, old);
    value = other_value(old, mask);
    case (variant)
      // order of AW and W
      0, 1, 2: begin
        int aw_at = variant == 1 ? gap : 0;
        int w_at = variant == 0 ? gap : 0;
        what = variant == 0 ? "AW before W" : variant == 1 ? "W before AW" : "AW and W together";
        raw_write(addr, value, 4'hF, aw_at, w_at, env.gen.chance(50) ? hold : 0, resp_w, wt);
        stn_tb_report::check_int(-1, {"BRESP, ", what}, OKAY, resp_w);
        if (wt.b_shown <= wt.aw_taken || wt.b_shown <= wt.w_taken) begin
          stn_tb_report::fail(-1, {"B after AW and W, ", what}, "later", $sformatf(
                              "B at %0d, AW at %0d, W at %0d", wt.b_shown, wt.aw_taken, wt.w_taken));
        end
        env.host.read_expect(addr, value, mask, {"register after a write, ", what});
        stn_tb_cover::hit(variant == 0 ? "host_aw_before_w" : variant == 1 ? "host_w_before_aw"
                          : "host_aw_w_together");
      end

      // read inside a half write
      3, 4: begin
        what = variant == 3 ? "read while W is held back" : "read while AW is held back";
        fork
          raw_write(addr, value, 4'hF, variant == 4 ? gap : 0, variant == 3 ? gap : 0, 0,
                    resp_w, wt);
          begin
            env.cycles(1);
            raw_read(addr, 0, 0, data, resp_r, rt);
          end
        join
        stn_tb_report::check_int(-1, {"BRESP, ", what}, OKAY, resp_w);
        stn_tb_report::check_int(-1, {"RRESP, ", what}, OKAY, resp_r);
        judge_read(what, data, old, value, mask, rt.r_shown < (variant == 3 ? wt.w_shown
                   : wt.aw_shown), rt.ar_shown > wt.b_taken);
        if (rt.r_taken < wt.b_taken) stn_tb_cover::hit("host_read_inside_half_write");
        else note($sformatf("%s: the read waited for the write (R at %0d, B at %0d)", what,
                            rt.r_taken, wt.b_taken));
      end

      // read with the last half
      5, 6: begin
        what = variant == 5 ? "read with W, AW earlier" : "read with AW, W earlier";
        fork
          raw_write(addr, value, 4'hF, variant == 6 ? gap : 0, variant == 5 ? gap : 0, 0,
                    resp_w, wt);
          raw_read(addr, gap, 0, data, resp_r, rt);
        join
        stn_tb_report::check_int(-1, {"BRESP, ", what}, OKAY, resp_w);
        stn_tb_report::check_int(-1, {"RRESP, ", what}, OKAY, resp_r);
        if (rt.ar_shown != (variant == 5 ? wt.w_shown : wt.aw_shown)) begin
          stn_tb_report::fail(-1, {"test precondition, ", what}, "AR in the cycle of the last half",
                              $sformatf("AR at %0d, AW at %0d, W at %0d", rt.ar_shown, wt.aw_shown,
                              wt.w_shown));
        end
        judge_read(what, data, old, value, mask, 1'b0, 1'b1);
        stn_tb_cover::hit("host_read_with_last_half");
      end

      // read with AW, W later
      7: begin
        what = "read with AW, W later";
        fork
          raw_write(addr, value, 4'hF, 0, gap, 0, resp_w, wt);
          raw_read(addr, 0, 0, data, resp_r, rt);
        join
        stn_tb_report::check_int(-1, {"BRESP, ", what}, OKAY, resp_w);
        stn_tb_report::check_int(-1, {"RRESP, ", what}, OKAY, resp_r);
        judge_read(what, data, old, value, mask, rt.r_shown < wt.w_shown, 1'b0);
      end

      // read under a held B
      8: begin
        what = "read while BREADY is held low";
        write_accepted = 1'b0;
        fork
          raw_write(addr, value, 4'hF, 0, env.range(0, 3), hold, resp_w, wt);
          begin
            wait (write_accepted);
            raw_read(addr, 0, 0, data, resp_r, rt);
          end
        join
        stn_tb_report::check_int(-1, {"BRESP, ", what}, OKAY, resp_w);
        stn_tb_report::check_int(-1, {"RRESP, ", what}, OKAY, resp_r);
        judge_read(what, data, old, value, mask, 1'b0, 1'b1);
        if (rt.r_taken < wt.b_taken) stn_tb_cover::hit("host_read_under_held_b");
      end

      // write under a held R
      9: begin
        what = "write while RREADY is held low";
        read_answered = 1'b0;
        fork
          raw_read(addr, 0, hold, data, resp_r, rt);
          begin
            wait (read_answered);
            raw_write(addr, value, 4'hF, 0, 0, 0, resp_w, wt);
          end
        join
        stn_tb_report::check_int(-1, {"BRESP, ", what}, OKAY, resp_w);
        stn_tb_report::check_int(-1, {"RRESP, ", what}, OKAY, resp_r);
        judge_read(what, data, old, value, mask, 1'b1, 1'b0);
        env.host.read_expect(addr, value, mask, {"register after a ", what});
        if (wt.b_taken < rt.r_taken) stn_tb_cover::hit("host_write_under_held_r");
      end

      // write behind a held B
      10: begin
        bit [11:0] addrs[2];
        bit [31:0] values[2];
        bit [31:0] mask2;
        bit [31:0] old2;
        int        resps[2];
        longint    taken[2];
        longint    answered[2];
        what = "second write behind a held B";
        addrs[0] = addr;
        values[0] = value;
        if (env.gen.chance(50)) begin
          addrs[1] = addr;
          mask2 = mask;
          values[1] = other_value(value, mask);
        end else begin
          pick_register(addrs[1], mask2);
          if (addrs[1] == addr) mask2 = mask;
          env.host.read_ok(addrs[1], old2);
          values[1] = other_value(old2, mask2);
        end
        write_pair(addrs, values, hold, resps, taken, answered);
        stn_tb_report::check_int(-1, {"first BRESP, ", what}, OKAY, resps[0]);
        stn_tb_report::check_int(-1, {"second BRESP, ", what}, OKAY, resps[1]);
        if (taken[1] < answered[0]) begin
          stn_tb_report::fail(-1, {"second write taken, ", what}, "with or after the first response",
                              $sformatf("taken at %0d, first B at %0d", taken[1], answered[0]));
        end
        if (addrs[1] != addr) env.host.read_expect(addr, value, mask, {"first register, ", what});
        env.host.read_expect(addrs[1], values[1], mask2, {"second register, ", what});
        stn_tb_cover::hit("host_write_pair");
      end

      // read behind a held R
      default: begin
        bit [11:0] addrs[2];
        bit [31:0] datas[2];
        bit [31:0] expected[2];
        bit [31:0] masks[2];
        int        resps[2];
        longint    taken[2];
        longint    answered[2];
        what = "second read behind a held R";
        addrs[0] = addr;
        masks[0] = mask;
        expected[0] = old;
        pick_register(addrs[1], masks[1]);
        env.host.read_ok(addrs[1], expected[1]);
        read_pair(addrs, hold, datas, resps, taken, answered);
        for (int i = 0; i < 2; i++) begin
          stn_tb_report::check_int(-1, $sformatf("RRESP %0d, %s", i, what), OKAY, resps[i]);
          stn_tb_report::check_hex(-1, $sformatf("read %0d, %s", i, what), expected[i] & masks[i],
                                   datas[i] & masks[i]);
        end
        if (taken[1] < answered[0]) begin
          stn_tb_report::fail(-1, {"second read taken, ", what}, "with or after the first answer",
                              $sformatf("taken at %0d, first R at %0d", taken[1], answered[0]));
        end
        stn_tb_cover::hit("host_read_pair");
      end
    endcase
    if (env.vif.irq) stn_tb_report::fail(-1, {"o_irq, ", what}, "0 with no completion", "1");
  endtask

  // Refused writes in each order
  task refused_order_case();
    bit [11:0]    addr;
    bit [31:0]    old_data;
    bit [31:0]    new_data;
    int           resp;
    int           gap = env.range(1, 20);
    int           order = env.range(0, 2);
    write_times_t wt;
    case (env.range(0, 2))
      0: addr = MAP_VERSION;
      1: addr = MAP_CMPL + 12'(4 * env.range(0, 255));
      default: addr = 12'h02C + 12'(4 * env.range(0, 20));
    endcase
    env.host.read(addr, old_data, resp);
    raw_write(addr, env.rng.next32(), random_strobes(), order == 1 ? gap : 0, order == 0 ? gap : 0,
              env.gen.chance(50) ? env.range(2, 30) : 0, resp, wt);
    stn_tb_report::check_int(-1, $sformatf("BRESP of a refused write to 0x%03h, order %0d", addr,
                             order), SLVERR, resp);
    env.host.read(addr, new_data, resp);
    stn_tb_report::check_hex(-1, $sformatf("0x%03h after a refused write", addr), old_data, new_data);
  endtask

  task host_axil_order();
    quiet_host();
    for (int i = 0; i < 12 * 6; i++) order_case(i % 12);
    for (int i = 0; i < 60; i++) order_case(env.range(0, 11));
    for (int i = 0; i < 20; i++) refused_order_case();
    write_table(stn_tb_jobgen::STANDARD_PERM, OKAY, "standard PERM while idle");
    env.host.write_ok(MAP_IRQ_ENABLE, 32'h0);
    $display("host_axil_order: %0d notes", notes);

    // jobs with AW and W far apart
    env.host.max_delay = 12;
    env.consumer_paused = 1'b0;
    for (int i = 0; i < jobs; i++) env.submit(valid_job(env.gen.pick_k(5)), env.gen.chance(50));
    finish_jobs(800000);
  endtask

  // INTERRUPT AGAINST A COMPLETION IN THE CLEAR CYCLE
  // While CQ_CI has passed A and CQ_PI has not passed B, IRQ_STATUS is clear, so o_irq drops
  // for exactly that many cycles. On the fixed-latency memory the drop shortens by one per
  // step of the offset, and the first offset without a drop puts the two in one cycle.
  task clear_round(int offset, bit b_irq, bit past, output int low, output int resp,
                   output longint rise);
    stn_tb_job    a;
    stn_tb_job    b;
    longint       trigger;
    longint       first_low;
    longint       last_low;
    bit [31:0]    data;
    write_times_t wt;
    bit [4:0]     target;
    bit           pending;

    a = short_decode(1'b1);
    a.what = "A, posted and read";
    env.submit(a, 1'b1);
    wait_posted(1, 200000);
    consume_next(1'b0);
    env.cycles(3);
    if (!env.vif.irq) stn_tb_report::fail(a.num, "o_irq with A pending", "1", "0");
    b = short_decode(b_irq);
    b.what = "B, posting around the CQ_CI write";
    env.submit(b, 1'b1);
    wait_axi_aw(STREAM_DEC_WR, 200000, trigger);
    target = 5'(env.consumed + (past ? 1 : 0));
    fork
      begin
        env.cycles(offset);
        raw_write(MAP_CQ_CI, 32'(target), 4'hF, 0, 0, 0, resp, wt);
      end
      irq_window(300, low, first_low, last_low);
    join
    rise = last_low < 0 ? -1 : last_low + 1;
    if (resp == OKAY) begin
      env.released = past ? env.consumed + 1 : env.consumed;
    end
    env.host.read_expect(MAP_CQ_CI, 32'(env.released % 32), 32'h1F, "CQ_CI after the raced write");

    // B posted
    env.host.read_ok(MAP_CQ_PI, data);
    if (int'(data[4:0]) != (b.seq + 1) % 32) begin
      stn_tb_report::fail(b.num, "CQ_PI after B", $sformatf("%0d", (b.seq + 1) % 32),
                          $sformatf("%0d", data[4:0]));
    end
    pending = irq_pending(32'((b.seq + 1) % 32));
    env.host.read_expect(MAP_IRQ_STATUS, 32'(pending), 32'h1,
                         "IRQ_STATUS once the CQ_CI write and B's posting are both done");
    env.cycles(2);
    if (env.vif.irq != pending) begin
      stn_tb_report::fail(b.num, $sformatf("o_irq after the race, offset %0d", offset),
                          $sformatf("%0d", pending), $sformatf("%0d", env.vif.irq));
    end
    consume_next(1'b0);
    if (env.released != env.consumed) begin
      env.host.write_ok(MAP_CQ_CI, 32'(env.consumed % 32));
      env.released = env.consumed;
    end
    env.cycles(3);
    if (env.vif.irq) stn_tb_report::fail(b.num, "o_irq after both are consumed", "0", "1");
    env.host.read_expect(MAP_IRQ_STATUS, 0, 32'h1, "IRQ_STATUS after both are consumed");
  endtask

  // PERM around the posting of the only job
  task perm_round(int offset, output int resp);
    stn_tb_job    b;
    longint       trigger;
    bit [31:0]    data;
    write_times_t wt;
    int           entry = env.range(0, 31);
    bit [31:0]    value = 32'((env.perm[entry] + 1) % 32);
    b = short_decode(1'b0);
    b.what = "only job, posting around a PERM write";
    env.submit(b, 1'b1);
    wait_axi_aw(STREAM_DEC_WR, 200000, trigger);
    env.cycles(offset);
    raw_write(MAP_PERM + 12'(4 * entry), value, 4'hF, 0, 0, 0, resp, wt);
    env.host.read_ok(MAP_PERM + 12'(4 * entry), data);
    if (resp == OKAY && data[4:0] != value[4:0] || resp == SLVERR
        && data[4:0] != 5'(env.perm[entry])) begin
      stn_tb_report::fail(b.num, $sformatf("PERM[%0d] against BRESP %0d", entry, resp),
                          "new value if taken, old if refused", $sformatf("%0d", data[4:0]));
    end
    wait_posted(1, 200000);
    consume_next(1'b1);
    write_table(env.perm, OKAY, "PERM restored while idle");
  endtask

  // IRQ_ENABLE around the posting of the only interrupting job. With both delays measured,
  // o_irq rises at the later of the two effects, or is high from the posting to the clear.
  task enable_round(int offset, bit value, longint post_delay, longint on_delay,
                    longint off_delay);
    stn_tb_job    b;
    longint       trigger;
    longint       effect;
    longint       posted;
    int           high = 0;
    longint       first_high = -1;
    int           resp;
    write_times_t wt;
    env.host.write_ok(MAP_IRQ_ENABLE, 32'(!value));
    env.irq_enabled = !value;
    b = short_decode(1'b1);
    b.what = "only interrupting job, posting around an IRQ_ENABLE write";
    env.submit(b, 1'b1);
    wait_axi_aw(STREAM_DEC_WR, 200000, trigger);
    fork
      begin
        env.cycles(offset);
        raw_write(MAP_IRQ_ENABLE, 32'(value), 4'hF, 0, 0, 0, resp, wt);
      end
      repeat (300) begin
        @(posedge env.vif.i_clk);
        if (env.vif.irq) begin
          high++;
          if (first_high < 0) first_high = longint'(env.vif.cycle);
        end
      end
    join
    env.irq_enabled = value;
    effect = (wt.aw_taken > wt.w_taken ? wt.aw_taken : wt.w_taken) + (value ? on_delay : off_delay);
    posted = trigger + post_delay;
    if (value && first_high != (effect > posted ? effect : posted)) begin
      stn_tb_report::fail(b.num, $sformatf("o_irq rise, IRQ_ENABLE set %0d cycles after the posting",
                          effect - posted), $sformatf("at %0d", effect > posted ? effect : posted),
                          $sformatf("at %0d", first_high));
    end
    if (!value && high != (effect > posted ? effect - posted : 0)) begin
      stn_tb_report::fail(b.num, $sformatf("o_irq high cycles, IRQ_ENABLE cleared %0d cycles after the posting",
                          effect - posted), $sformatf("%0d", effect > posted ? effect - posted : 0),
                          $sformatf("%0d", high));
    end
    if (effect == posted) stn_tb_cover::hit("host_irq_enable_meets_posting");
    env.host.read_expect(MAP_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS with the job posted");
    wait_posted(1, 200000);
    consume_next(1'b1);
  endtask

  // Refused before some offset and taken from it on, over a sweep of three offsets either
  // side of the posting
  function void judge_sweep(int resps[int], int exact, string what);
    foreach (resps[offset]) begin
      if (resps.exists(offset - 1) && resps[offset - 1] == OKAY && resps[offset] != OKAY) begin
        stn_tb_report::fail(-1, what, "refused, then taken",
                            $sformatf("taken at offset %0d, refused at %0d", offset - 1, offset));
      end
    end
    if (resps[exact - 3] == OKAY || resps[exact + 3] != OKAY) begin
      stn_tb_report::fail(-1, what, "refused early and taken late",
                          $sformatf("%0d at offset %0d, %0d at %0d", resps[exact - 3], exact - 3,
                          resps[exact + 3], exact + 3));
    end
  endfunction

  task host_irq_clear();
    int     dips[int];
    int     resps[int];
    int     low;
    int     resp;
    int     start;
    int     exact = -1;
    longint rise;

    quiet_host();
    env.mem.cfg.set_fast();
    env.host.max_delay = 0;
    env.set_irq_enable(1'b1);

    // drop against offset
    clear_round(0, 1'b1, 1'b0, low, resp, rise);
    dips[0] = low;
    start = low > 3 ? low - 3 : 1;
    for (int offset = start; offset <= dips[0] + 3; offset++) begin
      clear_round(offset, 1'b1, 1'b0, low, resp, rise);
      dips[offset] = low;
    end
    foreach (dips[offset]) begin
      $display("CLEAR offset %0d: o_irq low for %0d cycles", offset, dips[offset]);
      if (dips.exists(offset - 1) && dips[offset - 1] == 1 && dips[offset] == 0 && exact < 0) begin
        exact = offset;
      end
      if (dips.exists(offset - 1) && dips[offset - 1] > 0
          && dips[offset] != dips[offset - 1] - 1) begin
        note($sformatf("drop at offset %0d is %0d after %0d", offset, dips[offset],
                       dips[offset - 1]));
      end
    end
    if (exact < 0) begin
      stn_tb_report::fail(-1, "test precondition: a CQ_CI write in the posting cycle",
                          "a drop of 1 followed by none", "not reached");
    end else begin
      $display("CLEAR the CQ_CI write meets the posting of B at offset %0d", exact);
      stn_tb_cover::hit("host_irq_clear_meets_posting");

      // B without IRQ
      for (int offset = exact - 2; offset <= exact + 2; offset++) begin
        clear_round(offset, 1'b0, 1'b0, low, resp, rise);
      end

      // CQ_CI past B
      for (int offset = exact - 3; offset <= exact + 3; offset++) begin
        clear_round(offset, 1'b1, 1'b1, low, resp, rise);
        resps[offset] = resp;
        $display("CQ_CI past B at offset %0d: BRESP %0d", offset, resps[offset]);
      end
      judge_sweep(resps, exact, "CQ_CI past a job being posted");
      stn_tb_cover::hit("host_cq_ci_meets_posting");

      // PERM at the end of busy
      resps.delete();
      for (int offset = exact - 3; offset <= exact + 3; offset++) begin
        perm_round(offset, resp);
        resps[offset] = resp;
        $display("PERM at offset %0d: BRESP %0d", offset, resps[offset]);
      end
      judge_sweep(resps, exact, "PERM around the last posting");
      stn_tb_cover::hit("host_perm_meets_posting");

      // IRQ_ENABLE, delays first
      begin
        stn_tb_job    a;
        stn_tb_job    b;
        longint       trigger;
        longint       post_delay;
        longint       on_delay;
        longint       off_delay;
        longint       first_low;
        longint       last_low;
        write_times_t wt;
        env.set_irq_enable(1'b1);
        b = short_decode(1'b1);
        env.submit(b, 1'b1);
        wait_axi_aw(STREAM_DEC_WR, 200000, trigger);
        irq_first_rise(1000, rise);
        post_delay = rise - trigger;
        wait_posted(1, 200000);
        fork
          raw_write(MAP_IRQ_ENABLE, 32'h0, 4'hF, 0, 0, 0, resp, wt);
          irq_window(40, low, first_low, last_low);
        join
        off_delay = first_low - (wt.aw_taken > wt.w_taken ? wt.aw_taken : wt.w_taken);
        fork
          raw_write(MAP_IRQ_ENABLE, 32'h1, 4'hF, 0, 0, 0, resp, wt);
          irq_first_rise(40, rise);
        join
        on_delay = rise - (wt.aw_taken > wt.w_taken ? wt.aw_taken : wt.w_taken);
        consume_next(1'b1);
        $display("ENABLE posting %0d cycles after the trigger, IRQ_ENABLE acts after %0d (set) and %0d (clear)",
                 post_delay, on_delay, off_delay);
        for (int offset = exact - 3; offset <= exact + 3; offset++) begin
          enable_round(offset, 1'b1, post_delay, on_delay, off_delay);
          enable_round(offset, 1'b0, post_delay, on_delay, off_delay);
        end
        env.set_irq_enable(1'b1);
      end
    end
    env.consumer_paused = 1'b0;
    finish_jobs(200000);
  endtask

  // RESUME AGAINST A HALTING COMPLETION
  // The interface note has the RESUME act in the cycle after its later handshake, and the
  // completion of the oldest unposted job arrive three cycles before the o_irq rise of its
  // posting. A RESUME that acts before or in the arrival cycle leaves dispatch halted, and
  // only a later one releases the job behind.
  localparam int RESUME_ACTS = 1;  // cycles after the later handshake
  localparam int ARRIVAL_TO_IRQ = 3;  // cycles from a completion's arrival to its o_irq rise

  // Damaged soft buffer, with a fixed shape so that every round posts at the same cycle
  function stn_tb_job halting_sb_error();
    stn_tb_job j = env.gen.make(K_MIN);
    bit [31:0] addr;
    j.d.sb_write = 1'b1;
    j.d.harq = 1'b0;
    j.d.f = '0;
    j.d.rv = '0;
    j.d.ncb = CB_W'(192);
    j.d.e = CB_W'(132);
    env.prepare(j);
    addr = j.d.sb_out_addr + 32'(8 * 8);
    env.inject(j, STREAM_SB_WR, addr, env.gen.chance(50));
    j.what = "soft-buffer write error, K = 40";
    if (!j.exp.halt) stn_tb_report::fail(j.num, {"model halt for ", j.what}, "1", "0");
    return j;
  endfunction

  task resume_round(int offset, int variant, output bit halted, output longint margin);
    stn_tb_job    h;
    stn_tb_job    v;
    write_times_t pt;
    write_times_t rt;
    read_times_t  qt;
    int           resp;
    int           resp_pi;
    longint       rise;
    bit [31:0]    data;
    bit [31:0]    pi_after;
    h = variant < 3 ? halting_param(variant) : halting_sb_error();
    h.d.irq = 1'b1;
    v = short_decode(1'b0);
    v.what = "held behind the halting job";
    env.submit(h, 1'b0);
    env.submit(v, 1'b0);
    for (int i = env.advanced; i < env.submitted; i++) env.jobs[i].submit_cycle = env.vif.cycle;
    fork
      begin
        raw_write(MAP_RING_PI, 32'(env.submitted % 32), 4'hF, 0, 0, 0, resp, pt);
        env.advanced = env.submitted;
        stn_tb_report::check_int(-1, "BRESP of RING_PI", OKAY, resp);
        if (offset >= 0) begin
          env.cycles(offset);
          raw_write(MAP_RESUME, 32'h1, 4'hF, 0, 0, 0, resp, rt);
          raw_read(MAP_CQ_PI, 0, 0, pi_after, resp_pi, qt);
          stn_tb_report::check_int(-1, "BRESP of RESUME", OKAY, resp);
        end
      end
      irq_first_rise(5000, rise);
    join
    if (rise < 0) begin
      stn_tb_report::fail(h.num, "o_irq for the halting completion", "rises", "stays low");
      margin = 0;
    end else begin
      margin = offset < 0 ? -1000 : (rt.aw_taken > rt.w_taken ? rt.aw_taken : rt.w_taken)
               + RESUME_ACTS - (rise - ARRIVAL_TO_IRQ);
    end
    env.cycles(40);
    env.host.read_ok(MAP_STATUS, data);
    halted = data[1];
    if (offset >= 0) begin
      $display("RESUME round: RING_PI taken at %0d, RESUME AW at %0d, W at %0d, B at %0d, CQ_PI read %0d answered at %0d, o_irq rise at %0d, %s",
               pt.b_taken, rt.aw_taken, rt.w_taken, rt.b_taken, pi_after[4:0], qt.r_taken, rise,
               halted ? "halted" : "released");
    end

    // A RESUME answered before CQ_PI passes the halting job found dispatch running
    if (offset >= 0 && int'(pi_after[4:0]) == h.seq % 32) begin
      stn_tb_cover::hit("host_resume_before_halt");
      if (!halted) begin
        stn_tb_report::fail(h.num, $sformatf("dispatch after a RESUME answered at %0d, CQ_PI read at %0d still %0d, o_irq rise at %0d",
                            rt.b_taken, qt.r_taken, pi_after[4:0], rise), "halted", "released");
      end
    end
    if (halted) begin
      env.host.read_expect(MAP_HALT, {19'b0, 5'(h.index), 7'b0, 1'b1}, 32'h1F01,
                           "HALT names the halting job");
      // The job behind may have been dispatched before the halt, and then it runs on
      env.host.read_ok(MAP_DISPATCH_IDX, data);
      if (int'(data[4:0]) == (h.seq + 2) % 32) begin
        note($sformatf("job %0d dispatched before the halt", v.num));
      end else if (int'(data[4:0]) != (h.seq + 1) % 32) begin
        stn_tb_report::fail(h.num, "DISPATCH_IDX while halted", $sformatf("%0d or %0d",
                            (h.seq + 1) % 32, (h.seq + 2) % 32), $sformatf("%0d", data[4:0]));
      end else begin
        env.cycles(600);
        if (env.windows.held_access(v.num) != "") begin
          stn_tb_report::fail(v.num, "access of the held job while halted", "none",
                              env.windows.held_access(v.num));
        end
      end
      env.host.write_ok(MAP_RESUME, 32'h1);
    end
    env.halts.delete();
    env.windows.set_blocked(v.num, 1'b0);
    v.blocked = 1'b0;
    env.windows.clear_held_access();
    wait_posted(2, 400000);
    if (variant == 3) check_fault_fired(h);
    consume_next(1'b0);
    consume_next(1'b1);
    env.host.read_expect(MAP_STATUS, 0, 32'h3, "STATUS after the round");
    env.cycles(3);
    if (env.vif.irq) stn_tb_report::fail(h.num, "o_irq after the round", "0", "1");
  endtask

  task host_resume_race();
    stn_tb_job    a;
    write_times_t wt;
    int           resp;
    int           low;
    longint       first_low;
    longint       last_low;
    longint       latency;
    longint       margin;
    longint       margins[int];
    bit           halted;
    bit           outcome[int];
    int           estimate[int];
    int           switch_at = -1;

    quiet_host();
    env.mem.cfg.set_fast();
    env.host.max_delay = 0;
    env.auto_resume = 1'b0;
    env.set_irq_enable(1'b1);

    // write delay on CQ_CI
    a = short_decode(1'b1);
    env.submit(a, 1'b1);
    wait_posted(1, 200000);
    consume_next(1'b0);
    env.cycles(3);
    fork
      raw_write(MAP_CQ_CI, 32'(env.consumed % 32), 4'hF, 0, 0, 0, resp, wt);
      irq_window(40, low, first_low, last_low);
    join
    env.released = env.consumed;
    latency = first_low - (wt.aw_taken > wt.w_taken ? wt.aw_taken : wt.w_taken);
    $display("RESUME a CQ_CI write moves o_irq %0d cycles after its handshake", latency);

    // Each kind once without RESUME, then RESUME aimed at -2 to 2 cycles of the posting,
    // with the posting delay of each kind taken from its round before
    for (int variant = 0; variant < 4; variant++) begin
      resume_round(-1, variant, halted, margin);
      if (!halted) stn_tb_report::fail(-1, "STATUS halted with no RESUME", "1", "0");
    end
    for (int round = 0; round < 44; round++) begin
      int variant = round % 4;
      int aim = round / 4 % 5 - 2;
      int offset = estimate.exists(variant) ? aim - estimate[variant] : 10;
      if (offset < 0) offset = 0;
      resume_round(offset, variant, halted, margin);
      estimate[variant] = int'(margin) - offset;
      margins[round] = margin;
      outcome[round] = halted;
      $display("RESUME kind %0d offset %0d: acts %0d cycles after the arrival, dispatch %s",
               variant, offset, margin, halted ? "halted" : "released");
    end
    // judged by the rule of the interface note
    foreach (outcome[round]) begin
      if (margins[round] <= 0 && !outcome[round]) begin
        stn_tb_report::fail(-1, $sformatf("dispatch after a RESUME acting %0d cycles after the halting arrival",
                            margins[round]), "halted", "released");
      end
      if (margins[round] > 0 && outcome[round]) begin
        stn_tb_report::fail(-1, $sformatf("dispatch after a RESUME acting %0d cycles after the halting arrival",
                            margins[round]), "released", "halted");
      end
      if (margins[round] == 0) switch_at = round;
    end
    if (switch_at < 0) begin
      stn_tb_report::fail(-1, "test precondition: a RESUME in the posting cycle", "reached",
                          "not reached");
    end else begin
      stn_tb_cover::hit("host_resume_meets_halt");
    end
    env.auto_resume = 1'b1;
    env.consumer_paused = 1'b0;
    for (int i = 0; i < 4; i++) env.submit(valid_job(env.gen.pick_k(5)), 1'b1);
    finish_jobs(400000);
  endtask

  // RING AND COMPLETION QUEUE UNDER A BUSY HOST
  // A completion word read below CQ_PI is final, whatever else the host reads or writes
  function bit [31:0] result_word(stn_tb_job j);
    return {11'b0, 5'(j.exp.half_iters), 2'b0, j.exp.halt, j.exp.sb_invalid, 2'(j.exp.crc),
            2'(j.exp.stop), 8'(j.exp.status)};
  endfunction

  function void check_final(stn_tb_job j, int w, bit [31:0] seen);
    string key = $sformatf("%0d/%0d", j.num, w);
    if (w == CMPL_RESULT) begin
      stn_tb_report::check_hex(j.num, "RESULT read under load", result_word(j), seen);
    end else if (w == CMPL_TAG) begin
      stn_tb_report::check_hex(j.num, "TAG read under load", j.d.tag, seen);
    end else if (w >= 3 && w < 3 + ACC_COUNTERS && w != 3 + int'(ACC_DROPPED)) begin
      stn_tb_report::check_int(j.num, $sformatf("counter %0d read under load", w - 3),
                               j.acc_exp[w-3], longint'(seen));
    end else if (w >= 3 + ACC_COUNTERS) begin
      stn_tb_report::check_hex(j.num, $sformatf("reserved word %0d read under load", w), 0, seen);
    end
    if (final_word.exists(key) && final_word[key] != longint'(seen)) begin
      stn_tb_report::fail(j.num, $sformatf("completion word %0d read again below CQ_PI", w),
                          $sformatf("0x%08h", final_word[key]), $sformatf("0x%08h", seen));
    end
    final_word[key] = longint'(seen);
  endfunction

  task hammer_reads(ref bit done, output int checked, output int unposted);
    checked = 0;
    unposted = 0;
    while (!done) begin
      bit [31:0] pi;
      bit [31:0] data;
      int        resp;
      int        released = env.released;
      int        posted;
      env.host.read(MAP_CQ_PI, pi, resp);
      posted = (int'(pi[4:0]) - released % 32 + 32) % 32;
      if (env.gen.chance(30) || posted == 0) begin
        // slot at CQ_PI
        int w = env.range(0, 15);
        env.host.read(MAP_CMPL + 12'(64 * (int'(pi[4:0]) % 16) + 4 * w), data, resp);
        stn_tb_report::check_int(-1, "RRESP of a completion word at CQ_PI", OKAY, resp);
        unposted++;
      end else begin
        int        seq = released + env.range(0, posted - 1);
        int        w = env.range(0, 15);
        stn_tb_job j = env.jobs[seq];
        env.host.read(MAP_CMPL + 12'(64 * (j.index % 16) + 4 * w), data, resp);
        stn_tb_report::check_int(j.num, "RRESP of a posted completion word", OKAY, resp);
        if (env.released == released) begin
          check_final(j, w, data);
          checked++;
        end
      end
    end
  endtask

  task hammer_writes(ref bit done, output int refused);
    refused = 0;
    while (!done) begin
      if (env.gen.chance(50) || env.advanced - env.consumed < 2) begin
        env.host.write_expect(MAP_CMPL + 12'(4 * env.range(0, 255)), env.rng.next32(), SLVERR,
                              "completion word under load", random_strobes());
      end else begin
        stn_tb_job j = env.jobs[env.consumed + 1 + env.range(0, env.advanced - env.consumed - 2)];
        env.host.write_expect(MAP_DESC + 12'(64 * (j.index % 16) + 4 * env.range(13, 15)),
                              env.rng.next32(), SLVERR, "reserved word of an owned slot under load",
                              random_strobes());
      end
      refused++;
    end
  endtask

  task host_ring();
    bit        done = 1'b0;
    int        checked;
    int        unposted;
    int        refused;
    int        made = 0;
    longint    reads_before;
    longint    deadline;
    stn_tb_job list[$];

    quiet_host();

    // doorbell on an empty ring
    reads_before = env.mem.ar_log.size();
    env.host.write_expect(MAP_RING_PI, 32'h0, OKAY, "RING_PI rewritten on an empty ring");
    env.host.write_expect(MAP_RING_PI, 32'h0, OKAY, "RING_PI on an empty ring, no strobes", 4'h0);
    env.cycles(300);
    env.host.read_expect(MAP_DISPATCH_IDX, 0, 32'h1F, "DISPATCH_IDX after a doorbell on an empty ring");
    env.host.read_expect(MAP_STATUS, 0, 32'h3, "STATUS after a doorbell on an empty ring");
    if (env.mem.ar_log.size() != reads_before) begin
      stn_tb_report::fail(-1, "AXI4 reads after a doorbell on an empty ring", "none", "bursts");
    end

    // doorbell on a full ring
    for (int i = 0; i < RING_SLOTS; i++) list.push_back(valid_job(K_MIN));
    foreach (list[i]) env.submit(list[i], 1'b0);
    env.advance_pi();
    env.host.write_expect(MAP_RING_PI, 32'(env.advanced % 32), OKAY, "RING_PI rewritten on a full ring");
    env.host.write_expect(MAP_RING_PI, 32'((env.advanced + 1) % 32), SLVERR,
                          "RING_PI one past a full ring");
    env.host.write_expect(MAP_CQ_CI, 32'(env.released % 32), OKAY, "CQ_CI rewritten on a full ring");
    wait_posted(RING_SLOTS, 1500000);
    env.host.read_expect(MAP_STATUS, 0, 32'h3, "STATUS with the full ring posted");
    env.host.write_expect(MAP_RING_PI, 32'(env.advanced % 32), OKAY,
                          "RING_PI rewritten with a full completion queue");
    env.host.read_expect(MAP_IRQ_STATUS, 32'(irq_pending(32'(env.advanced % 32))), 32'h1,
                         "IRQ_STATUS with a full completion queue");
    for (int i = 0; i < RING_SLOTS; i++) consume_next(1'b1);
    stn_tb_cover::hit("host_doorbell_full_and_empty");

    // streaming under a busy host
    fork
      hammer_reads(done, checked, unposted);
      hammer_writes(done, refused);
      begin
        deadline = env.vif.cycle + 2500000;
        while ((made < jobs || env.consumed < env.submitted) && env.vif.cycle < deadline) begin
          bit [31:0] pi;
          while (made < jobs && env.submitted - env.released < RING_SLOTS) begin
            stn_tb_job j = env.gen.chance(85) ? short_decode(env.gen.chance(50))
                         : valid_job(env.gen.pick_k(10));
            env.submit(j, env.gen.chance(50));
            made++;
          end
          env.advance_pi();
          env.host.read_ok(MAP_CQ_PI, pi);
          if (posted_count(pi) != 0) consume_next(1'b1);
          else env.cycles(env.range(0, 40));
        end
        done = 1'b1;
      end
    join
    $display("host_ring: %0d words checked below CQ_PI, %0d reads at CQ_PI, %0d refused writes",
             checked, unposted, refused);
    if (checked < 200 || unposted < 50) begin
      stn_tb_report::fail(-1, "test precondition: completion reads under load",
                          "200 below and 50 at CQ_PI", $sformatf("%0d and %0d", checked, unposted));
    end
    stn_tb_cover::hit("host_completion_hammer");
    env.consumer_paused = 1'b0;
    finish_jobs(400000);
  endtask
endclass
