// Model, AXI4-Lite driver and scheduler stand-in of the stn_csr unit testbench.
package csr_tb_pkg;
  import stn_pkg::*;

  // REGISTER MAP
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_RING_PI = 12'h014;
  localparam logic [11:0] A_DISPATCH_IDX = 12'h018;
  localparam logic [11:0] A_CQ_PI = 12'h01C;
  localparam logic [11:0] A_CQ_CI = 12'h020;
  localparam logic [11:0] A_HALT = 12'h024;
  localparam logic [11:0] A_RESUME = 12'h028;
  localparam logic [11:0] A_PERM = 12'h080;
  localparam logic [11:0] A_DESC = 12'h400;
  localparam logic [11:0] A_CMPL = 12'h800;

  localparam logic [31:0] ID_VALUE = 32'h5354_4E44;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int SLOTS = 16;
  localparam int WORDS = 16;
  localparam int CMPL_USED_WORDS = CMPL_ACC_BASE + ACC_COUNTERS;

  // TS 36.212 Table 5.1.4-1
  localparam int LTE_PERM[32] = '{
      0, 16, 8, 24, 4, 20, 12, 28, 2, 18, 10, 26, 6, 22, 14, 30,
      1, 17, 9, 25, 5, 21, 13, 29, 3, 19, 11, 27, 7, 23, 15, 31
  };

  localparam logic [7:0] STATUS_CODES[10] = '{
      8'h00, 8'h01, 8'h02, 8'h03, 8'h10, 8'h11, 8'h12, 8'h13, 8'h14, 8'h15
  };

  typedef enum int {
    T_NONE,
    T_ID,
    T_VERSION,
    T_STATUS,
    T_IRQ_ENABLE,
    T_IRQ_STATUS,
    T_RING_PI,
    T_DISPATCH_IDX,
    T_CQ_PI,
    T_CQ_CI,
    T_HALT,
    T_RESUME,
    T_PERM,
    T_DESC,
    T_CMPL
  } tb_target_e;

  typedef bit [31:0] desc_words_t[WORDS];

  function automatic tb_target_e tb_decode(logic [11:0] addr);
    logic [11:0] a;
    a = {addr[11:2], 2'b00};
    if (a >= 12'h400 && a <= 12'h7FC) return T_DESC;
    if (a >= 12'h800 && a <= 12'hBFC) return T_CMPL;
    if (a >= 12'h080 && a <= 12'h0FC) return T_PERM;
    case (a)
      A_ID: return T_ID;
      A_VERSION: return T_VERSION;
      A_STATUS: return T_STATUS;
      A_IRQ_ENABLE: return T_IRQ_ENABLE;
      A_IRQ_STATUS: return T_IRQ_STATUS;
      A_RING_PI: return T_RING_PI;
      A_DISPATCH_IDX: return T_DISPATCH_IDX;
      A_CQ_PI: return T_CQ_PI;
      A_CQ_CI: return T_CQ_CI;
      A_HALT: return T_HALT;
      A_RESUME: return T_RESUME;
      default: return T_NONE;
    endcase
  endfunction

  // Slot of a ring index, the index wrapping at its own width
  function automatic int slot_of(bit [4:0] index);
    return int'(index[3:0]);
  endfunction

  function automatic logic [11:0] desc_addr(int slot, int word);
    return A_DESC + 12'(64 * slot + 4 * word);
  endfunction

  function automatic logic [11:0] cmpl_addr(int slot, int word);
    return A_CMPL + 12'(64 * slot + 4 * word);
  endfunction

  function automatic bit [31:0] merge_strobes(bit [31:0] old_value, bit [31:0] data,
                                              bit [3:0] strb);
    bit [31:0] merged;
    merged = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    end
    return merged;
  endfunction

  // Descriptor fields at the positions of the descriptor table
  function automatic desc_t tb_parse(desc_words_t w);
    desc_t d;
    d = '0;
    d.job_type = job_type_e'(w[0][0]);
    d.irq = w[0][1];
    d.harq = w[0][2];
    d.sb_write = w[0][3];
    d.mode = dec_mode_e'(w[0][4]);
    d.crc_stop = w[0][5];
    d.esd_en = w[0][6];
    d.iter_limit = w[0][11:8];
    d.sign_count = w[0][15:12];
    d.ext_scale = w[0][20:16];
    d.crc_len = w[0][28:24];
    d.rv = w[0][31:30];
    d.k = w[1][12:0];
    d.f = w[1][28:16];
    d.f1 = w[2][9:0];
    d.f2 = w[2][25:16];
    d.e = w[3][14:0];
    d.ncb = w[4][14:0];
    d.crc_poly = w[5][23:0];
    d.esd_threshold = w[6][7:0];
    d.esd_start = w[6][11:8];
    d.llr_addr = w[8];
    d.sb_in_addr = w[9];
    d.sb_out_addr = w[10];
    d.out_addr = w[11];
    d.tag = w[12];
    return d;
  endfunction

  // RESULT word of the completion table
  function automatic bit [31:0] tb_result_word(cmpl_t c);
    bit [31:0] r;
    r = '0;
    r[7:0] = c.status;
    r[9:8] = c.stop;
    r[11:10] = c.crc;
    r[12] = c.sb_invalid;
    r[13] = c.halt;
    r[20:16] = c.half_iters;
    return r;
  endfunction

  // MODEL
  class csr_model;
    virtual csr_if vif;

    // host-side state, exact
    bit [4:0] ring_pi;
    bit [4:0] cq_ci;
    bit irq_enable;
    bit [4:0] perm[32];
    bit [31:0] desc[SLOTS][WORDS];
    bit desc_known[SLOTS][WORDS];

    // block progress, from the scheduler side and from reads
    bit [4:0] dispatched;
    bit [4:0] posted_min;  // CQ_PI is known to be at least this
    bit reported[SLOTS];
    bit [31:0] cmpl_word[SLOTS][CMPL_USED_WORDS];
    bit cmpl_irq[SLOTS];
    bit halted;
    bit [4:0] halt_idx;
    longint unsigned halt_cycle;

    // host accesses in flight
    bit ring_pi_pending_valid;
    bit [4:0] ring_pi_pending;
    bit resume_pending;
    bit ci_write_pending;  // halting reports wait, the kept index depends on CQ_CI
    bit write_in_flight;
    longint unsigned write_end_cycle;
    int unsigned generation;

    int unsigned passed;
    int unsigned failed;
    int unsigned unchecked;

    function new(virtual csr_if vif);
      this.vif = vif;
      foreach (desc_known[s, w]) desc_known[s][w] = 1'b0;
      generation = 0;
      passed = 0;
      failed = 0;
      unchecked = 0;
      reset();
    endfunction

    // Memory contents survive a reset, so the descriptor copy is kept
    function void reset();
      ring_pi = 0;
      cq_ci = 0;
      irq_enable = 0;
      foreach (perm[i]) perm[i] = 5'(LTE_PERM[i]);
      dispatched = 0;
      posted_min = 0;
      foreach (reported[s]) begin
        reported[s] = 0;
        cmpl_irq[s] = 0;
      end
      halted = 0;
      halt_idx = 0;
      ring_pi_pending_valid = 0;
      resume_pending = 0;
      ci_write_pending = 0;
      write_in_flight = 0;
      write_end_cycle = vif.cycle;
      generation++;
    endfunction

    function void check(bit condition, string what);
      if (condition) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL cycle %0d: %s", vif.cycle, what);
      end
    endfunction

    function bit [4:0] ahead(bit [4:0] index);
      return index - cq_ci;
    endfunction

    function int slot_offset(int slot);
      return (slot - int'(cq_ci)) & 15;
    endfunction

    // End of the run of reported jobs from CQ_CI, the furthest CQ_PI can be
    function bit [4:0] posted_max();
      int n;
      n = 0;
      while (n < int'(ahead(dispatched)) && reported[(int'(cq_ci) + n) % SLOTS]) n++;
      return cq_ci + 5'(n);
    endfunction

    function bit irq_any(bit [4:0] upto);
      for (int n = 0; n < int'(ahead(upto)); n++) begin
        if (cmpl_irq[(int'(cq_ci) + n) % SLOTS]) return 1;
      end
      return 0;
    endfunction

    function void learn_posted(bit [4:0] value);
      if (ahead(value) > ahead(posted_min)) posted_min = value;
    endfunction

    function desc_words_t slot_words(int slot);
      desc_words_t w;
      foreach (w[i]) w[i] = desc[slot][i];
      return w;
    endfunction

    function bit slot_parse_known(int slot);
      for (int i = 0; i <= 12; i++) begin
        if (i != 7 && !desc_known[slot][i]) return 0;
      end
      return 1;
    endfunction

    function void on_dispatch(int slot, desc_t got);
      bit [4:0] limit;
      limit = ring_pi_pending_valid ? ring_pi_pending : ring_pi;
      check(slot == int'(dispatched[3:0]), $sformatf("dispatch slot %0d, expected %0d", slot,
                                                       dispatched[3:0]));
      check(ahead(dispatched) < ahead(limit), $sformatf(
            "dispatch of index %0d beyond RING_PI %0d", dispatched, limit));
      check(!halted || resume_pending, "descriptor accepted while halted");
      if (slot_parse_known(slot)) begin
        check(got == tb_parse(slot_words(slot)), $sformatf(
              "descriptor of slot %0d: got %h expected %h", slot, got, tb_parse(slot_words(slot))
              ));
      end else begin
        unchecked++;
      end
      dispatched++;
    endfunction

    function void on_report(int slot, cmpl_t c);
      reported[slot] = 1;
      cmpl_word[slot][0] = tb_result_word(c);
      cmpl_word[slot][1] = c.cycles;
      cmpl_word[slot][2] = c.tag;
      for (int m = 0; m < ACC_COUNTERS; m++) cmpl_word[slot][3+m] = c.access[m];
      cmpl_irq[slot] = c.irq;
      // At most one job halts before RESUME, and HALT names it
      if (c.halt) begin
        check(!halted, "halting report sent while halted");
        halted = 1;
        halt_idx = cq_ci + 5'(slot_offset(slot));
        halt_cycle = vif.cycle;
      end
    endfunction

    function void consume(bit [4:0] new_ci);
      for (int n = 0; n < int'(ahead(new_ci)); n++) begin
        reported[(int'(cq_ci) + n) % SLOTS] = 0;
        cmpl_irq[(int'(cq_ci) + n) % SLOTS] = 0;
      end
      if (ahead(posted_min) < ahead(new_ci)) posted_min = new_ci;
      cq_ci = new_ci;
    endfunction
  endclass

  // AXI4-LITE DRIVER
  // Drives at the falling edge and samples one time unit later, so every handshake seen here
  // completes at the next rising edge.
  class csr_axil_driver;
    virtual csr_if vif;
    int unsigned max_delay;
    int fixed_delay[5];  // AW, W, B, AR, R; negative picks at random

    function new(virtual csr_if vif);
      this.vif = vif;
      max_delay = 3;
      clear_delays();
    endfunction

    function void clear_delays();
      foreach (fixed_delay[i]) fixed_delay[i] = -1;
    endfunction

    function void set_delays(int aw, int w, int b, int ar, int r);
      fixed_delay = '{aw, w, b, ar, r};
    endfunction

    function int unsigned delay(int channel);
      if (fixed_delay[channel] >= 0) return fixed_delay[channel];
      return $urandom_range(max_delay, 0);
    endfunction

    task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                         output logic [1:0] resp, output bit aborted, output int unsigned aw_wait,
                         input bit in_cycle = 0);
      int unsigned aw_delay;
      int unsigned w_delay;
      int unsigned b_delay;
      int unsigned count;
      bit aw_done;
      bit w_done;
      aw_delay = delay(0);
      w_delay = delay(1);
      b_delay = delay(2);
      aw_done = 0;
      w_done = 0;
      aborted = 0;
      resp = 2'bxx;
      aw_wait = 0;
      count = 0;
      vif.awaddr = addr;
      vif.awprot = 3'($urandom);
      vif.wdata = data;
      vif.wstrb = strb;
      while (!(aw_done && w_done)) begin
        if (!(in_cycle && count == 0)) @(negedge vif.clk);
        vif.awvalid = !aw_done && count >= aw_delay;
        vif.wvalid = !w_done && count >= w_delay;
        #1;
        if (!vif.rst_n) begin
          vif.awvalid = 0;
          vif.wvalid  = 0;
          aborted = 1;
          return;
        end
        if (vif.awvalid && vif.awready) begin
          aw_done = 1;
          aw_wait = count - aw_delay;
        end
        if (vif.wvalid && vif.wready) w_done = 1;
        count++;
      end
      count = 0;
      forever begin
        @(negedge vif.clk);
        vif.awvalid = 0;
        vif.wvalid  = 0;
        vif.bready  = count >= b_delay;
        #1;
        if (!vif.rst_n) begin
          vif.bready = 0;
          aborted = 1;
          return;
        end
        if (vif.bvalid && vif.bready) begin
          resp = vif.bresp;
          return;
        end
        count++;
      end
    endtask

    task automatic read(input logic [11:0] addr, output logic [31:0] data,
                        output logic [1:0] resp, output bit aborted, output int unsigned ar_wait,
                        input bit in_cycle = 0);
      int unsigned ar_delay;
      int unsigned r_delay;
      int unsigned count;
      ar_delay = delay(3);
      r_delay = delay(4);
      aborted = 0;
      data = 'x;
      resp = 2'bxx;
      ar_wait = 0;
      count = 0;
      vif.araddr = addr;
      vif.arprot = 3'($urandom);
      forever begin
        if (!(in_cycle && count == 0)) @(negedge vif.clk);
        vif.arvalid = count >= ar_delay;
        #1;
        if (!vif.rst_n) begin
          vif.arvalid = 0;
          aborted = 1;
          return;
        end
        if (vif.arvalid && vif.arready) begin
          ar_wait = count - ar_delay;
          break;
        end
        count++;
      end
      count = 0;
      forever begin
        @(negedge vif.clk);
        vif.arvalid = 0;
        vif.rready  = count >= r_delay;
        #1;
        if (!vif.rst_n) begin
          vif.rready = 0;
          aborted = 1;
          return;
        end
        if (vif.rvalid && vif.rready) begin
          data = vif.rdata;
          resp = vif.rresp;
          return;
        end
        count++;
      end
    endtask
  endclass

  // SCHEDULER STAND-IN
  typedef struct {
    int    slot;
    desc_t desc;
  } stub_job_t;

  typedef struct {
    int slot;
    bit halt;
  } forced_report_t;

  class csr_sched_stub;
    virtual csr_if vif;
    csr_model model;
    int unsigned ready_pct;
    int unsigned report_pct;
    int unsigned halt_pct;
    bit hold_reports;
    bit reverse_order;
    int accept_budget;  // descriptors still to accept, negative for no limit
    bit double_report;  // reports one job twice, to show the assertion
    stub_job_t inflight[$];
    forced_report_t forced[$];
    int unsigned reports_sent;
    int unsigned back_to_back;
    bit reported_last_cycle;

    function new(virtual csr_if vif, csr_model model);
      this.vif = vif;
      this.model = model;
      ready_pct = 50;
      report_pct = 20;
      halt_pct = 0;
      hold_reports = 0;
      reverse_order = 0;
      accept_budget = -1;
      double_report = 0;
      reports_sent = 0;
      back_to_back = 0;
      reported_last_cycle = 0;
    endfunction

    function cmpl_t make_report(desc_t d, bit halt);
      cmpl_t c;
      c.status = status_e'(STATUS_CODES[$urandom_range(9, 0)]);
      c.stop = stop_reason_e'($urandom_range(3, 0));
      c.crc = crc_result_e'($urandom_range(2, 0));
      c.sb_invalid = 1'($urandom);
      c.halt = halt;
      c.half_iters = 5'($urandom_range(16, 0));
      c.cycles = $urandom;
      c.tag = d.tag;
      for (int m = 0; m < ACC_COUNTERS; m++) c.access[m] = $urandom;
      c.irq = d.irq;
      return c;
    endfunction

    task run();
      vif.desc_ready = 0;
      vif.cmpl_valid = 0;
      vif.cmpl = '0;
      vif.cmpl_slot = '0;
      forever begin
        @(negedge vif.clk);
        step();
      end
    endtask

    task automatic step();
      int pick;
      bit halt;
      cmpl_t report;
      pick = -1;
      halt = 0;
      if (forced.size() != 0) begin
        foreach (inflight[i]) if (inflight[i].slot == forced[0].slot) pick = i;
        halt = forced[0].halt;
        void'(forced.pop_front());
      end else if (!hold_reports && inflight.size() != 0 && $urandom_range(99, 0) < report_pct) begin
        pick = reverse_order ? inflight.size() - 1 : $urandom_range(inflight.size() - 1, 0);
        halt = ($urandom_range(99, 0) < halt_pct) && !model.halted && !model.resume_pending
            && !model.ci_write_pending;
      end
      if (pick >= 0) begin
        report = make_report(inflight[pick].desc, halt);
        vif.cmpl_valid = 1;
        vif.cmpl = report;
        vif.cmpl_slot = SLOT_W'(inflight[pick].slot);
      end else begin
        vif.cmpl_valid = 0;
        vif.cmpl = make_report(vif.desc, 1'($urandom));
        vif.cmpl_slot = SLOT_W'($urandom);
      end
      // A halting report is never sent together with an accept
      vif.desc_ready = !halt && accept_budget != 0 && $urandom_range(99, 0) < ready_pct;
      #1;
      if (!vif.rst_n) begin
        inflight.delete();
        forced.delete();
        reported_last_cycle = 0;
        return;
      end
      if (vif.cmpl_valid && vif.cmpl_ready) begin
        model.on_report(inflight[pick].slot, report);
        if (reported_last_cycle) back_to_back++;
        if (double_report) begin
          double_report = 0;
        end else begin
          inflight.delete(pick);
        end
        reports_sent++;
      end
      reported_last_cycle = vif.cmpl_valid;
      if (vif.desc_valid && vif.desc_ready) begin
        model.on_dispatch(int'(vif.desc_slot), vif.desc);
        inflight.push_back('{slot: int'(vif.desc_slot), desc: vif.desc});
        if (accept_budget > 0) accept_budget--;
      end
    endtask
  endclass

endpackage
