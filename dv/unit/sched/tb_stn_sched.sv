// Top-level smoke test of the job pipeline: completions, throughput and a mid-traffic reset.
module tb_stn_sched;

  import stn_pkg::*;
  import stn_sched_pkg::*;

  localparam int unsigned CLK_PERIOD = 16;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PHASE_CYCLES_MAX = 400_000;
  localparam int unsigned QUIET_CYCLES = 2_000;
  localparam int unsigned CYCLES_TARGET = 26_000;  // first fetch to completion, K = 6,144
  localparam int unsigned HALF_OVERHEAD_TARGET = 64;  // a half-iteration takes at most W + 64
  localparam logic [31:0] LLR_BASE = 32'h0010_0000;
  localparam logic [31:0] SB_BASE = 32'h0080_0000;
  localparam logic [31:0] OUT_BASE = 32'h00C0_0000;
  localparam logic [31:0] JOB_STRIDE = 32'h0001_0000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #(CLK_PERIOD / 2) clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // PORTS
  logic axil_awvalid;
  logic axil_awready;
  logic [AXIL_ADDR_W-1:0] axil_awaddr;
  logic axil_wvalid;
  logic axil_wready;
  logic [AXIL_DATA_W-1:0] axil_wdata;
  logic axil_bvalid;
  logic axil_bready;
  logic [1:0] axil_bresp;
  logic axil_arvalid;
  logic axil_arready;
  logic [AXIL_ADDR_W-1:0] axil_araddr;
  logic axil_rvalid;
  logic axil_rready;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;

  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [AXI_LEN_W-1:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic irq;

  stn_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_mode   (1'b0),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awprot (3'b000),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (4'hF),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arprot (3'b000),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (axi_awready),
      .o_axi_awid    (axi_awid),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (axi_awsize),
      .o_axi_awburst (axi_awburst),
      .o_axi_awcache (axi_awcache),
      .o_axi_awprot  (axi_awprot),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (axi_wready),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .i_axi_bvalid  (axi_bvalid),
      .o_axi_bready  (axi_bready),
      .i_axi_bid     (axi_bid),
      .i_axi_bresp   (axi_bresp),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (axi_arready),
      .o_axi_arid    (axi_arid),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (axi_arsize),
      .o_axi_arburst (axi_arburst),
      .o_axi_arcache (axi_arcache),
      .o_axi_arprot  (axi_arprot),
      .i_axi_rvalid  (axi_rvalid),
      .o_axi_rready  (axi_rready),
      .i_axi_rid     (axi_rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (axi_rresp),
      .i_axi_rlast   (axi_rlast),
      .o_irq         (irq)
  );

  // CHECK COUNTS
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s (cycle %0d)", what, cycle);
    end
  endfunction

  // AXI4 MEMORY
  // Sparse bytes. Bursts of one ID are served in order, and reads and writes get random
  // back-pressure. Outstanding transactions are abandoned in reset, like the block's own.
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
  } burst_t;

  logic [7:0] mem[logic [31:0]];
  bit written[logic [31:0]];
  burst_t read_q[$];
  burst_t write_q[$];
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    bit                    err;
  } resp_t;

  resp_t resp_q[$];
  logic [31:0] read_err_addr = '1;  // the read beat holding this byte gets SLVERR
  logic [31:0] write_err_addr = '1;  // the write burst holding this byte gets SLVERR
  logic [31:0] watch_lo = '1;  // reads in [watch_lo, watch_hi) are counted
  logic [31:0] watch_hi = '0;
  int unsigned watch_reads = 0;
  int unsigned w_ready_percent = 75;
  int unsigned r_gap = 0;  // above 0, a read beat is offered once in about r_gap + 1 cycles
  bit steady = 1'b0;  // every ready and valid high whenever it can be, for repeatable timing
  bit hold_w = 1'b0;  // WREADY low
  logic [31:0] hold_read_lo = '1;  // reads from [hold_read_lo, hold_read_hi) get no data
  logic [31:0] hold_read_hi = '0;
  logic [31:0] hold_resp_lo = '1;  // write responses of bursts in [hold_resp_lo, hold_resp_hi)
  logic [31:0] hold_resp_hi = '0;  // wait, and the ones behind them
  int unsigned read_beat;
  int unsigned write_beat;
  int unsigned reads_outstanding;

  function automatic logic [7:0] mem_byte(input logic [31:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_arready <= 1'b0;
      axi_rvalid  <= 1'b0;
      axi_rlast   <= 1'b0;
      read_q.delete();
      read_beat = 0;
      reads_outstanding = 0;
    end else begin
      if (axi_rvalid && axi_rready) begin
        if (read_beat == read_q[0].len) begin
          void'(read_q.pop_front());
          read_beat = 0;
          reads_outstanding--;
        end else begin
          read_beat++;
        end
      end
      if (axi_arvalid && axi_arready) begin
        read_q.push_back('{id: axi_arid, addr: axi_araddr, len: int'(axi_arlen)});
        reads_outstanding++;
        if (axi_araddr >= watch_lo && axi_araddr < watch_hi) begin
          watch_reads++;
        end
        check(
            axi_arsize == 3'd3 && axi_arburst == 2'b01 && axi_arlen <= 8'd15 &&
              (axi_araddr % PAGE_BYTES) + 8 * (int'(axi_arlen) + 1) <= PAGE_BYTES &&
              reads_outstanding <= READS_OUTSTANDING,
            "AXI read burst rules");
      end
      axi_arready <= steady || ($urandom_range(3) != 0);
      if (!axi_rvalid || axi_rready) begin
        if (read_q.size() != 0 &&
            !(read_q[0].addr >= hold_read_lo && read_q[0].addr < hold_read_hi) &&
            (steady || (r_gap == 0 ? $urandom_range(7) != 0 : $urandom_range(r_gap) == 0))) begin
          axi_rvalid <= 1'b1;
          axi_rid <= read_q[0].id;
          axi_rresp <= ((read_q[0].addr + 32'(8 * read_beat)) >> 3 == read_err_addr >> 3) ?
              2'b10 : 2'b00;
          axi_rlast <= (read_beat == read_q[0].len);
          for (int b = 0; b < 8; b++) begin
            axi_rdata[8*b+:8] <= mem_byte(read_q[0].addr + 32'(8 * read_beat + b));
          end
        end else begin
          axi_rvalid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_bvalid  <= 1'b0;
      write_q.delete();
      resp_q.delete();
      write_beat = 0;
    end else begin
      if (axi_bvalid && axi_bready) begin
        void'(resp_q.pop_front());
      end
      if (axi_wvalid && axi_wready) begin
        for (int b = 0; b < 8; b++) begin
          if (axi_wstrb[b]) begin
            mem[write_q[0].addr+32'(8*write_beat+b)] = axi_wdata[8*b+:8];
            written[write_q[0].addr+32'(8*write_beat+b)] = 1'b1;
          end
        end
        check(axi_wlast == (write_beat == write_q[0].len), "AXI WLAST on the last beat");
        if (axi_wlast) begin
          resp_q.push_back('{id: write_q[0].id,
                           addr: write_q[0].addr,
                           err:
                           write_err_addr
                           >=
                           write_q[0].addr
                           &&
                           write_err_addr
                           <
                           write_q[0].addr
                           + 32'(
                           8 * (write_q[0].len + 1)
                           )
                           });
          void'(write_q.pop_front());
          write_beat = 0;
        end else begin
          write_beat++;
        end
      end
      if (axi_awvalid && axi_awready) begin
        write_q.push_back('{id: axi_awid, addr: axi_awaddr, len: int'(axi_awlen)});
        check(
            axi_awsize == 3'd3 && axi_awburst == 2'b01 && axi_awlen <= 8'd15 &&
              (axi_awaddr % PAGE_BYTES) + 8 * (int'(axi_awlen) + 1) <= PAGE_BYTES,
            "AXI write burst rules");
      end
      axi_awready <= steady || ($urandom_range(3) != 0);
      axi_wready <= (write_q.size() != 0) && !hold_w &&
          (steady || ($urandom_range(99) < w_ready_percent));
      if (!axi_bvalid || axi_bready) begin
        if (resp_q.size() != 0 &&
            !(resp_q[0].addr >= hold_resp_lo && resp_q[0].addr < hold_resp_hi) &&
            (steady || $urandom_range(3) != 0)) begin
          axi_bvalid <= 1'b1;
          axi_bid <= resp_q[0].id;
          axi_bresp <= resp_q[0].err ? 2'b10 : 2'b00;
        end else begin
          axi_bvalid <= 1'b0;
        end
      end
    end
  end

  // The data channels carry nothing while the block is in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          !axi_awvalid && !axi_wvalid && !axi_arvalid && !axi_bready && !axi_rready &&
            !axil_awready && !axil_wready && !axil_arready && !axil_bvalid && !axil_rvalid,
          "quiet ports in reset");
    end
  end

  // AXI4-LITE HOST
  initial begin
    axil_awvalid = 1'b0;
    axil_wvalid  = 1'b0;
    axil_bready  = 1'b0;
    axil_arvalid = 1'b0;
    axil_rready  = 1'b0;
    axil_awaddr  = '0;
    axil_wdata   = '0;
    axil_araddr  = '0;
  end

  task automatic reg_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    aw_done = 1'b0;
    w_done  = 1'b0;
    axil_awvalid <= 1'b1;
    axil_awaddr  <= addr;
    axil_wvalid  <= 1'b1;
    axil_wdata   <= data;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (axil_awvalid && axil_awready) begin
        aw_done = 1'b1;
        axil_awvalid <= 1'b0;
      end
      if (axil_wvalid && axil_wready) begin
        w_done = 1'b1;
        axil_wvalid <= 1'b0;
      end
    end
    axil_bready <= 1'b1;
    do begin
      @(posedge clk);
    end while (!axil_bvalid);
    resp = axil_bresp;
    axil_bready <= 1'b0;
  endtask

  task automatic reg_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
    axil_arvalid <= 1'b1;
    axil_araddr  <= addr;
    do begin
      @(posedge clk);
    end while (!axil_arready);
    axil_arvalid <= 1'b0;
    axil_rready  <= 1'b1;
    do begin
      @(posedge clk);
    end while (!axil_rvalid);
    data = axil_rdata;
    axil_rready <= 1'b0;
  endtask

  task automatic write_ok(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    reg_write(addr, data, resp);
    check(resp == 2'b00, $sformatf("register write 0x%03h accepted", addr));
  endtask

  // JOBS
  typedef struct {
    int unsigned  k;
    int unsigned  f1;
    int unsigned  f2;
    int unsigned  iter;
    bit           max_log;
    bit           sb_write;
    bit           zero_block;     // every LLR at +31, so every decision is 0
    int unsigned  crc_len;
    logic [23:0]  crc_poly;
    bit           crc_stop;
    int unsigned  sign;
    int unsigned  tag;
    logic [31:0]  out_addr;
    status_e      expect_status;
    stop_reason_e expect_stop;
    crc_result_e  expect_crc;
    int unsigned  expect_half;
    bit           expect_halt;    // SB_INVALID and HALT
    int unsigned  e;              // received LLRs, 0 for e_of(k)
    bit           encode;
    bit           check_access;
    logic [31:0]  expect_access[ACC_COUNTERS];
  } job_t;

  job_t jobs[$];  // submitted, not yet completed, in ring order
  int unsigned ring_pi = 0;
  int unsigned cq_ci = 0;
  int unsigned next_tag = 1;
  int unsigned job_count = 0;

  function automatic int unsigned kpi_of(input int unsigned k);
    return 32 * ((k + 4 + 31) / 32);
  endfunction

  // Rate 1/3 with every non-null position received once, for decode and encode jobs alike
  function automatic int unsigned e_of(input int unsigned k);
    return 3 * (k + 4);
  endfunction

  // Random LLRs with both stopping rules off, so the job runs exactly its limit
  function automatic job_t limit_job(
      input int unsigned k, input int unsigned f1, input int unsigned f2, input int unsigned iter,
      input bit max_log, input bit sb_write, input status_e expect_status);
    job_t job;
    job = '{
        k: k,
        f1: f1,
        f2: f2,
        iter: iter,
        max_log: max_log,
        sb_write: sb_write,
        zero_block: 1'b0,
        crc_len: 0,
        crc_poly: '0,
        crc_stop: 1'b0,
        sign: 0,
        tag: 0,
        out_addr: '0,
        expect_status: expect_status,
        expect_stop: STOP_LIMIT,
        expect_crc: CRC_NOT_CHECKED,
        expect_half: 2 * iter,
        expect_halt: 1'b0,
        e: 0,
        encode: 1'b0,
        check_access: 1'b0,
        expect_access: '{default: '0}
    };
    return job;
  endfunction

  // An encode job writes ceil(E / 8) bytes and reports no decoder result
  function automatic job_t encode_job(input int unsigned k, input int unsigned f1,
                                      input int unsigned f2);
    job_t job;
    job = limit_job(k, f1, f2, 1, 1'b0, 1'b0, STATUS_OK);
    job.encode = 1'b1;
    job.expect_stop = STOP_NONE;
    job.expect_half = 0;
    return job;
  endfunction

  // Access counts of a limit job with F = 0, one walk and early state decision off, from the
  // interface note, section "Access counters"
  function automatic void expect_limit_access(ref job_t job);
    int unsigned h;
    int unsigned nw;
    int unsigned r;
    h = job.expect_half;
    nw = (job.k / LANES + 31) / 32;
    r = LANES * nw;
    job.check_access = 1'b1;
    job.expect_access = '{default: '0};
    job.expect_access[ACC_LLR_RD] = job.k * (h + h / 2);
    job.expect_access[ACC_LLR_WR] = 3 * job.k;
    job.expect_access[ACC_EXTR_RD] = job.k * (h - 1);
    job.expect_access[ACC_EXTR_WR] = job.k * h;
    job.expect_access[ACC_METRIC_RD] = job.k * h;
    job.expect_access[ACC_METRIC_WR] = job.k * h;
    job.expect_access[ACC_BOUNDARY] = (h >= 2) ? LANES * (nw - 1) * (2 * h - 2) : LANES * (nw - 1);
    job.expect_access[ACC_HARD] = job.k * h + r + ((job.crc_len > 0) ? h * r : 0);
  endfunction

  // The all-zero block at full confidence decides 0 everywhere from the first
  // half-iteration. Its CRC passes at h = 1, and with the CRC off the first stable
  // iteration is the second, so a sign count of 1 stops at h = 4.
  function automatic job_t zero_job(input int unsigned k, input int unsigned f1,
                                    input int unsigned f2, input bit crc_stop,
                                    input int unsigned sign);
    job_t job;
    job = limit_job(k, f1, f2, 6, 1'b0, 1'b0, STATUS_OK);
    job.zero_block = 1'b1;
    job.crc_stop = crc_stop;
    job.sign = sign;
    if (crc_stop) begin
      job.crc_len = 24;
      job.crc_poly = 24'h864CFB;
      job.expect_stop = STOP_CRC;
      job.expect_crc = CRC_PASS;
      job.expect_half = 1;
    end else begin
      job.expect_stop = STOP_SIGN;
      job.expect_half = 4;
    end
    return job;
  endfunction

  // The ring index is advanced here unless advance is clear, for a caller that times it
  task automatic submit(input job_t job, input bit advance = 1'b1);
    int unsigned slot;
    int unsigned kpi;
    int unsigned e;
    int unsigned ncb;
    logic [31:0] words[DESC_WORDS];
    logic [31:0] llr_addr;

    kpi = kpi_of(job.k);
    ncb = 3 * kpi;
    e = (job.e != 0) ? job.e : e_of(job.k);
    llr_addr = LLR_BASE + job_count * JOB_STRIDE;
    job.tag = next_tag;
    job.out_addr = OUT_BASE + job_count * JOB_STRIDE;
    if (job.encode) begin
      for (int unsigned n = 0; n < (job.k + 7) / 8; n++) begin
        mem[llr_addr+n] = 8'($urandom);
      end
    end else begin
      for (int unsigned n = 0; n < e; n++) begin
        mem[llr_addr+n] = job.zero_block ? 8'd31 : 8'($urandom_range(62)) - 8'd31;
      end
    end

    foreach (words[w]) words[w] = '0;
    words[DESC_CTRL] = {
      2'd0,
      1'b0,
      5'(job.crc_len),
      3'd0,
      5'd16,
      4'(job.sign),
      4'(job.iter),
      1'b0,
      1'b0,
      job.crc_stop,
      job.max_log,
      job.sb_write,
      1'b0,
      1'b1,
      job.encode
    };
    words[DESC_SIZE] = 32'(job.k);
    words[DESC_QPP] = (32'(job.f2) << 16) | 32'(job.f1);
    words[DESC_E] = 32'(e);
    words[DESC_NCB] = 32'(ncb);
    words[DESC_CRC_POLY] = 32'(job.crc_poly);
    words[DESC_LLR_ADDR] = llr_addr;
    words[DESC_SB_OUT_ADDR] = SB_BASE + job_count * JOB_STRIDE;
    words[DESC_OUT_ADDR] = job.out_addr;
    words[DESC_TAG] = job.tag;

    slot = ring_pi % RING_SLOTS;
    foreach (words[w]) begin
      write_ok(REG_DESC_BASE + AXIL_ADDR_W'(64 * slot + 4 * w), words[w]);
    end
    ring_pi = (ring_pi + 1) % 32;
    if (advance) begin
      write_ok(REG_RING_PI, 32'(ring_pi));
    end
    jobs.push_back(job);
    next_tag++;
    job_count++;
  endtask

  task automatic advance_ring();
    write_ok(REG_RING_PI, 32'(ring_pi));
  endtask

  // Completions in ring order, each exactly once
  int unsigned cycles_of_6144[$];

  task automatic check_completion(input string phase, input job_t job);
    logic [31:0] result;
    logic [31:0] cycles;
    logic [31:0] tag;
    logic [31:0] access;
    logic [AXIL_ADDR_W-1:0] entry;
    int unsigned bytes;
    bit refused;
    bit footprint;

    entry = REG_CMPL_BASE + AXIL_ADDR_W'(64 * (cq_ci % RING_SLOTS));
    reg_read(entry + AXIL_ADDR_W'(4 * CMPL_RESULT), result);
    reg_read(entry + AXIL_ADDR_W'(4 * CMPL_CYCLES), cycles);
    reg_read(entry + AXIL_ADDR_W'(4 * CMPL_TAG), tag);
    if (job.check_access) begin
      for (int unsigned m = 0; m < ACC_COUNTERS; m++) begin
        reg_read(entry + AXIL_ADDR_W'(4 * (CMPL_ACC_BASE + m)), access);
        check(access == job.expect_access[m], $sformatf(
              "%s job %0d access counter %0d: 0x%08h, seen 0x%08h",
              phase,
              job.tag,
              m,
              job.expect_access[m],
              access
              ));
      end
    end
    check(tag == job.tag, $sformatf(
          "%s completion tag %0d in ring order, seen %0d", phase, job.tag, tag));
    check(result[7:0] == job.expect_status, $sformatf(
          "%s job %0d status 0x%02h, seen 0x%02h", phase, job.tag, job.expect_status, result[7:0]));
    check(result[12] == job.expect_halt && result[13] == job.expect_halt, $sformatf(
          "%s job %0d SB_INVALID and HALT %0d, seen %0d %0d",
          phase,
          job.tag,
          job.expect_halt,
          result[12],
          result[13]
          ));
    refused = (job.expect_status == STATUS_PARAM || job.expect_status == STATUS_QPP);
    if (job.expect_status == STATUS_OK) begin
      check(
          result[9:8] == job.expect_stop && result[11:10] == job.expect_crc &&
            result[20:16] == 5'(job.expect_half),
          $sformatf(
          "%s job %0d stop %0d crc %0d after %0d half-iterations, seen %0d %0d %0d",
          phase,
          job.tag,
          job.expect_stop,
          job.expect_crc,
          job.expect_half,
          result[9:8],
          result[11:10],
          result[20:16]
          ));
      $display("CYCLES job %0d K %0d: %0d", job.tag, job.k, cycles);
      if (job.k == K_MAX && job.expect_stop == STOP_LIMIT) begin
        cycles_of_6144.push_back(cycles);
      end
    end else begin
      check(result[11:8] == '0 && result[20:16] == '0 && (cycles == '0) == refused, $sformatf(
            "%s job %0d ends by error with no decoder result", phase, job.tag));
    end

    // Exactly the decoded bytes are written, none for a job that fails before its output,
    // and never past the buffer
    bytes = job.encode ? (e_of(job.k) + 7) / 8 : (job.k + 7) / 8;
    footprint = 1'b1;
    for (int unsigned n = 0; n < bytes + 16; n++) begin
      if (n >= bytes || job.expect_status != STATUS_AXI_DEC_WR) begin
        if (written.exists(job.out_addr + n) != (n < bytes && job.expect_status == STATUS_OK)) begin
          footprint = 1'b0;
        end
      end
    end
    check(footprint, $sformatf("%s job %0d decoded-bit footprint", phase, job.tag));
    if (job.zero_block) begin
      for (int unsigned n = 0; n < bytes; n++) begin
        footprint &= (mem_byte(job.out_addr + n) == 8'h00);
      end
      check(footprint, $sformatf("%s job %0d decodes the all-zero block", phase, job.tag));
    end

    cq_ci = (cq_ci + 1) % 32;
    write_ok(REG_CQ_CI, 32'(cq_ci));
  endtask

  // Wait for the next count completions and check them
  task automatic collect_some(input string phase, input int unsigned count);
    logic [31:0] cq_pi;
    longint unsigned start_cycle;

    start_cycle = cycle;
    while (count != 0) begin
      reg_read(REG_CQ_PI, cq_pi);
      while (cq_ci != cq_pi[IDX_W-1:0] && count != 0) begin
        check_completion(phase, jobs.pop_front());
        count--;
      end
      if (cycle - start_cycle > PHASE_CYCLES_MAX) begin
        check(1'b0, $sformatf("%s completes within %0d cycles", phase, PHASE_CYCLES_MAX));
        return;
      end
    end
  endtask

  // Every submitted job, then a quiet period with no extra completion
  task automatic collect(input string phase);
    logic [31:0] cq_pi;

    collect_some(phase, jobs.size());
    repeat (QUIET_CYCLES) @(posedge clk);
    reg_read(REG_CQ_PI, cq_pi);
    check(cq_pi[IDX_W-1:0] == IDX_W'(cq_ci), $sformatf("%s posts no extra completion", phase));
  endtask

  // HALF-ITERATION LENGTH
  // From one engine start to the next of the same job, and from the first stage in to the
  // last stage out
  longint unsigned last_start;
  longint unsigned first_in;
  bit expect_first_in;
  int unsigned period_max[int unsigned];
  int unsigned span_max[int unsigned];

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_first_in = 1'b0;
    end else begin
      if (dut.siso_start) begin
        if (!dut.siso_first_job) begin
          if (!period_max.exists(
                  32'(dut.siso_seg_len)
              ) || period_max[32'(dut.siso_seg_len)] < cycle - last_start) begin
            period_max[32'(dut.siso_seg_len)] = int'(cycle - last_start);
          end
        end
        last_start = cycle;
        expect_first_in = 1'b1;
      end
      if (expect_first_in && dut.siso_in_valid) begin
        first_in = cycle;
        expect_first_in = 1'b0;
      end
      if (dut.siso_done[0]) begin
        if (!span_max.exists(
                32'(dut.siso_seg_len)
            ) || span_max[32'(dut.siso_seg_len)] < cycle - first_in) begin
          span_max[32'(dut.siso_seg_len)] = int'(cycle - first_in);
        end
      end
    end
  end

  // LOAD TIMING
  // Load length, and how long the loaded job then waits for the decode stage
  longint unsigned load_start_cycle;
  longint unsigned load_done_cycle;
  longint unsigned handoff_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.load_start) begin
        load_start_cycle = cycle;
      end
      if (dut.load_done) begin
        load_done_cycle = cycle;
      end
      if (dut.u_sched.loaded_valid && dut.u_sched.loaded_ready) begin
        $display("LOAD K %0d: %0d cycles, then %0d waiting, decode stage idle for %0d",
                 dut.u_sched.loaded_job.k, load_done_cycle - load_start_cycle,
                 cycle - load_done_cycle, cycle - handoff_cycle);
      end
      if (dut.u_sched.decoded_valid && dut.u_sched.decoded_ready) begin
        handoff_cycle = cycle;
      end
    end
  end

  // CASES REACHED
  int unsigned buffer_waits = 0;  // a half-iteration waits for a hard-decision buffer
  int unsigned running_aborts = 0;  // a stop verdict aborts a running half-iteration
  int unsigned start_aborts = 0;  // or one allocated but not started, not always reached
  int unsigned dropped_beats = 0;  // decoded bits read out and dropped after a write error
  int unsigned overlapped_loads = 0;  // load cycles under a running decode

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_sched.u_decode.state_r == 3'd2 && dut.stop_buf_free == '0) begin
        buffer_waits++;
      end
      if (dut.siso_abort) begin
        running_aborts++;
      end
      if (dut.stop_abort_done && !dut.siso_abort) begin
        start_aborts++;
      end
      if (dut.stop_out_valid && dut.stop_out_ready && !dut.wr_valid[1]) begin
        dropped_beats++;
      end
      if (dut.u_sched.u_load.state_r == 3'd2 && dut.u_sched.decode_busy) begin
        overlapped_loads++;
      end
    end
  end

  // COVER POINTS
  // Printed as COVER lines at the end. A required point with no hit fails the test.
  localparam string REQUIRED_COVERS[6] = '{
      "report_held_load",
      "report_held_encode",
      "abort_at_start",
      "margin_held_at_max",
      "margin_held_at_zero",
      "access_counter_saturated"
  };
  int unsigned cover_count[string];

  function automatic void count_cover(input string name);
    if (!cover_count.exists(name)) begin
      cover_count[name] = 0;
    end
    cover_count[name]++;
  endfunction

  function automatic int unsigned cover_of(input string name);
    return cover_count.exists(name) ? cover_count[name] : 0;
  endfunction

  // REPORT SOURCES
  // A report that is not taken stays offered, unchanged, in the next cycle. The sources are
  // numbered in their order of precedence, with the encode stage last.
  localparam int unsigned REPORT_SOURCES = 4;
  localparam int unsigned REPORT_OUTPUT = 0;
  localparam int unsigned REPORT_LOAD = 1;
  localparam int unsigned REPORT_DISPATCH = 2;
  localparam int unsigned REPORT_ENCODE = 3;
  localparam string REPORT_NAMES[REPORT_SOURCES] = '{"output", "load", "dispatch", "encode"};

  bit report_waiting[REPORT_SOURCES];
  report_t report_held[REPORT_SOURCES];
  longint unsigned report_offered[REPORT_SOURCES];  // cycle a report was last first offered

  always @(posedge clk) begin
    for (int unsigned s = 0; s < REPORT_SOURCES; s++) begin
      if (!rst_n) begin
        report_waiting[s] = 1'b0;
      end else begin
        if (report_waiting[s]) begin
          check(dut.u_sched.report_valid[s] && dut.u_sched.report[s] == report_held[s],
                $sformatf("held %s report offered unchanged", REPORT_NAMES[s]));
        end else if (dut.u_sched.report_valid[s]) begin
          report_offered[s] = cycle;
        end
        report_waiting[s] = dut.u_sched.report_valid[s] && !dut.u_sched.report_ready[s];
        report_held[s] = dut.u_sched.report[s];
        if (report_waiting[s]) begin
          count_cover({"report_held_", REPORT_NAMES[s]});
        end
      end
    end
  end

  // LEARNED LOAD MARGIN
  // The margin m in 1/16 of the load estimate B grows by one after a load that took longer than
  // B + m B / 16, up to 7, and shrinks by one after a load that ended more than B / 16 before it,
  // down to 0. A load longer than B + 7 B / 16 is late whatever m was, so seven of them in a row
  // make m known. From then on the testbench follows m, and a load within a few cycles of either
  // limit makes it unknown again.
  localparam int unsigned MARGIN_SLACK = 6;  // cycles between the load pulses and the count

  int unsigned margin_bases[$];  // estimate B of each load to come in a margin phase
  int unsigned margin_base;
  bit margin_known = 1'b0;
  int unsigned margin_expect;
  int unsigned late_streak = 0;
  int unsigned margin_loads = 0;
  longint unsigned margin_start_cycle;

  // B = max(R / 8, KPI / 8 + Ncb / 8) + 64 for a job without HARQ, where R is E, twice when E
  // is above Ncb
  function automatic int unsigned load_base(input int unsigned k, input int unsigned e);
    int unsigned reads;
    int unsigned walk;
    reads = ((e > 3 * kpi_of(k)) ? 2 * e : e) / 8;
    walk = kpi_of(k) / 8 + 3 * kpi_of(k) / 8;
    return (reads > walk ? reads : walk) + 64;
  endfunction

  always @(posedge clk) begin
    int unsigned took;
    int unsigned limit;
    if (!rst_n) begin
      margin_known = 1'b0;
      late_streak  = 0;
    end else begin
      if (dut.load_start) begin
        margin_start_cycle = cycle;
        margin_base = (margin_bases.size() != 0) ? margin_bases.pop_front() : 0;
      end
      if (dut.load_done && dut.load_status == STATUS_OK && margin_base != 0) begin
        margin_loads++;
        took = int'(cycle - margin_start_cycle);
        if (margin_known) begin
          check(dut.u_sched.u_load.margin_r == 3'(margin_expect), $sformatf(
                "load margin %0d, seen %0d", margin_expect, dut.u_sched.u_load.margin_r));
          limit = margin_base + margin_expect * margin_base / 16;
          if (took > limit + MARGIN_SLACK) begin
            if (margin_expect == 7) begin
              count_cover("margin_held_at_max");
            end else begin
              margin_expect++;
            end
          end else if (took + margin_base / 16 + MARGIN_SLACK < limit) begin
            if (margin_expect == 0) begin
              count_cover("margin_held_at_zero");
            end else begin
              margin_expect--;
            end
          end else if (took + MARGIN_SLACK >= limit || took + margin_base / 16 <= limit + MARGIN_SLACK) begin
            margin_known = 1'b0;
            late_streak  = 0;
          end
        end else if (took > margin_base + 7 * margin_base / 16 + MARGIN_SLACK) begin
          late_streak++;
          if (late_streak == 7) begin
            margin_known  = 1'b1;
            margin_expect = 7;
          end
        end else begin
          late_streak = 0;
        end
        $display("MARGIN load of %0d cycles, estimate %0d without margin, margin %0d, then %0s",
                 took, margin_base, dut.u_sched.u_load.margin_r,
                 margin_known ? $sformatf("%0d", margin_expect) : "unknown");
      end
    end
  end

  // ENGINE INPUT AFTER AN ABORT
  // Reads stop in the cycle of an abort, so no stage enters the engines before their next start
  bit engines_aborted = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || dut.siso_start) begin
      engines_aborted = 1'b0;
    end else begin
      if (engines_aborted && dut.siso_in_valid) begin
        check(1'b0, "a stage enters the engines after an abort");
      end
      if (dut.siso_abort) begin
        engines_aborted = 1'b1;
      end
    end
  end

  // RATE RECOVERY CLOCK ENABLE
  // High from the load's start pulse through its done pulse, and while reset is asserted
  bit load_running = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_running = 1'b0;
      if (!dut.ratedm_clk_en) begin
        check(1'b0, "rate recovery enable low during reset");
      end
    end else begin
      if (dut.load_start) begin
        load_running = 1'b1;
      end
      if (dut.ratedm_clk_en != load_running) begin
        check(1'b0, $sformatf("rate recovery enable %0d while a load is %0s", dut.ratedm_clk_en,
                              load_running ? "running" : "not running"));
      end
      if (dut.load_done) begin
        load_running = 1'b0;
      end
    end
  end

  // DIRECTED CASES
  // Cases that need two events in one cycle run as a series of trials with steady bus timing.
  // Each trial measures how far apart the two events fell and moves the release of a held
  // transfer by that amount, so the next trial meets the cycle.
  localparam int unsigned TRIALS_MAX = 8;
  localparam int unsigned SETTLE_CYCLES = 32;
  localparam logic [31:0] ACC_FULL = '1;

  // Held transfers that a timed case waits for
  typedef enum int {
    HELD_LOAD_AND_OUTPUT,
    HELD_ENCODE
  } held_e;

  function automatic bit held(input held_e which);
    if (resp_q.size() == 0 || resp_q[0].addr < hold_resp_lo || resp_q[0].addr >= hold_resp_hi) begin
      return 1'b0;
    end
    if (which == HELD_ENCODE) begin
      return write_q.size() == 0;
    end
    return read_q.size() != 0 && read_q[0].addr >= hold_read_lo && read_q[0].addr < hold_read_hi;
  endfunction

  // Wait until the transfers are held and nothing has moved on the AXI4 channels for a while
  task automatic settle(input held_e which);
    int unsigned quiet;
    longint unsigned start_cycle;
    quiet = 0;
    start_cycle = cycle;
    while (quiet < SETTLE_CYCLES) begin
      @(posedge clk);
      if (!held(which) || (axi_arvalid && axi_arready) || (axi_awvalid && axi_awready) ||
          (axi_rvalid && axi_rready) || (axi_wvalid && axi_wready)) begin
        quiet = 0;
      end else begin
        quiet++;
      end
      if (cycle - start_cycle > PHASE_CYCLES_MAX) begin
        check(1'b0, $sformatf("held transfers settle (%s)", which.name()));
        return;
      end
    end
  endtask

  // First output-done pulse and first verdict after the arming cycle
  bit arm_events = 1'b0;
  longint unsigned out_done_cycle;
  longint unsigned verdict_cycle;
  int unsigned engine_starts;

  always @(posedge clk) begin
    if (arm_events) begin
      if (dut.stop_out_done && out_done_cycle == 0) begin
        out_done_cycle = cycle;
      end
      if (dut.stop_verdict_valid && verdict_cycle == 0) begin
        verdict_cycle = cycle;
      end
      engine_starts += int'(dut.siso_start);
    end
  end

  // Loads far slower than their estimate drive the learned margin to 7 and hold it there
  task automatic margin_phase();
    job_t job;

    // Loads far slower than their estimate drive the margin to 7 and hold it there
    margin_loads = 0;
    r_gap = 24;
    for (int unsigned n = 0; n < 10; n++) begin
      margin_bases.push_back(load_base(40, e_of(40)));
      submit(limit_job(40, 3, 10, 1, 1'b0, 1'b0, STATUS_OK));
    end
    collect("slow loads");
    r_gap = 0;
    check(margin_loads == 10 && margin_known && margin_expect == 7, $sformatf(
          "slow loads: %0d loads, margin %0s", margin_loads, margin_known ? "known" : "unknown"));

    // A walk repeated once counts E twice in the estimate but reads only Ncb more bytes, so at
    // full bus speed the load ends well before it and the margin falls to 0 and stays there.
    // E = 6,158 is just below two walks of the 3,084 non-null positions of K = 1,024.
    steady = 1'b1;
    job = limit_job(1024, 31, 64, 1, 1'b0, 1'b1, STATUS_OK);
    job.e = 6158;
    for (int unsigned n = 0; n < 9; n++) begin
      margin_bases.push_back(load_base(job.k, job.e));
      submit(job);
    end
    collect("repeated walks");
    steady = 1'b0;
    check(margin_loads == 19 && margin_known && margin_expect == 0, $sformatf(
          "repeated walks: %0d loads in all, margin %0s", margin_loads,
          margin_known ? $sformatf("%0d", margin_expect) : "unknown"));
  endtask

  // The counters of a job saturate at 0xFFFFFFFF. No job comes near that, so the job totals are
  // preloaded once the decode stage has taken the job and cleared them.
  task automatic preload_totals(input logic [31:0] values[ACC_COUNTERS]);
    do begin
      @(posedge clk);
    end while (!dut.u_sched.u_stats.decode_take_r);
    @(negedge clk);
    for (int unsigned c = 0; c < ACC_COUNTERS; c++) begin
      if (c != ACC_DROPPED) begin
        dut.u_sched.u_stats.total_r[c] = values[c];
      end
    end
  endtask

  task automatic saturation_phase();
    job_t job;
    logic [31:0] counts[ACC_COUNTERS];
    logic [31:0] preload[ACC_COUNTERS];
    logic [32:0] sum;

    // The same job without and with preloaded totals
    job = limit_job(1024, 31, 64, 1, 1'b0, 1'b0, STATUS_OK);
    expect_limit_access(job);
    counts = job.expect_access;
    submit(job);
    collect("access counts");

    // Preloads around the limit: saturating early, late (HARD during the output reads), exactly
    // at the limit, one below it, at the limit with nothing added, and with the load's writes
    // already counted
    preload = '{default: ACC_FULL};
    preload[ACC_LLR_RD] = ACC_FULL - counts[ACC_LLR_RD] / 2;
    preload[ACC_LLR_WR] = ACC_FULL - 3;
    preload[ACC_EXTR_RD] = ACC_FULL - counts[ACC_EXTR_RD] + 1;
    preload[ACC_EXTR_WR] = ACC_FULL - counts[ACC_EXTR_WR];
    preload[ACC_METRIC_RD] = ACC_FULL - counts[ACC_METRIC_RD] - 1;
    preload[ACC_DECIDED_WR] = ACC_FULL - 7;
    preload[ACC_BOUNDARY] = ACC_FULL - counts[ACC_BOUNDARY] / 2;
    preload[ACC_HARD] = ACC_FULL - counts[ACC_HARD] + 12;
    foreach (preload[c]) begin
      if (c == ACC_DROPPED) begin
        job.expect_access[c] = '0;
      end else if (c == ACC_LLR_WR) begin
        job.expect_access[c] = preload[c];
      end else begin
        sum = {1'b0, preload[c]} + {1'b0, counts[c]};
        job.expect_access[c] = sum[32] ? ACC_FULL : sum[31:0];
      end
    end
    fork
      preload_totals(preload);
    join_none
    submit(job);
    collect("saturated access counts");
    foreach (preload[c]) begin
      if (c != ACC_DROPPED && c != ACC_LLR_WR && {1'b0, preload[c]} + {1'b0, counts[c]} > {1'b0, ACC_FULL}) begin
        count_cover("access_counter_saturated");
      end
    end
  endtask

  // A stop verdict in the cycle after the second half-iteration is given its buffer. That
  // buffer is the previous job's output buffer, freed when its last beat is taken, so the write
  // channel is held until a chosen cycle after the first engine start of the stopping job.
  task automatic abort_at_start_phase();
    int offset;
    longint unsigned start_cycle;
    int unsigned aborts_before;

    offset = 24;
    aborts_before = start_aborts;
    for (int unsigned trial = 0; trial < TRIALS_MAX && start_aborts == aborts_before; trial++) begin
      steady = 1'b1;
      hold_w = 1'b1;
      submit(limit_job(2048, 31, 64, 1, 1'b0, 1'b0, STATUS_OK));
      submit(zero_job(40, 3, 10, 1'b1, 0));
      do begin
        @(posedge clk);
      end while (!(dut.siso_start && dut.siso_first_job && dut.siso_seg_len == 10));
      start_cycle = cycle;
      @(negedge clk);
      out_done_cycle = 0;
      verdict_cycle = 0;
      engine_starts = 0;
      arm_events = 1'b1;
      repeat (offset) @(negedge clk);
      hold_w = 1'b0;
      collect("abort at start");
      arm_events = 1'b0;
      $display("CASES abort at start, trial %0d: write channel held %0d cycles, buffer free at %0d, verdict at %0d",
               trial, offset, out_done_cycle - start_cycle, verdict_cycle - start_cycle);
      if (start_aborts != aborts_before) begin
        check(engine_starts == 0, "no engine start after the verdict that stops the job at h = 1");
      end
      check(dut.stop_buf_free == 2'b11, "both hard-decision buffers free after the jobs");
      offset += int'(verdict_cycle - 1) - int'(out_done_cycle);
      steady = 1'b0;
      if (offset < 0) begin
        break;
      end
    end
    if (start_aborts != aborts_before) begin
      count_cover("abort_at_start");
    end
  endtask

  // The report of a failed load meets the output stage's report in one cycle. The read data of
  // the failing load and the write response of the job ahead are held, then released apart.
  task automatic load_report_phase();
    int gap;
    longint unsigned release_cycle;

    gap = 0;
    for (int unsigned trial = 0; trial < TRIALS_MAX && cover_of("report_held_load") == 0; trial++) begin
      steady = 1'b1;
      hold_resp_lo = OUT_BASE + job_count * JOB_STRIDE;
      hold_resp_hi = hold_resp_lo + JOB_STRIDE;
      submit(limit_job(40, 3, 10, 1, 1'b0, 1'b0, STATUS_OK));
      read_err_addr = LLR_BASE + job_count * JOB_STRIDE;
      hold_read_lo = read_err_addr;
      hold_read_hi = hold_read_lo + JOB_STRIDE;
      submit(limit_job(40, 3, 10, 1, 1'b0, 1'b0, STATUS_AXI_LLR_RD));
      settle(HELD_LOAD_AND_OUTPUT);
      @(negedge clk);
      release_cycle = cycle;
      fork
        begin
          repeat (gap < 0 ? -gap : 0) @(negedge clk);
          hold_read_lo = '1;
          hold_read_hi = '0;
        end
        begin
          repeat (gap > 0 ? gap : 0) @(negedge clk);
          hold_resp_lo = '1;
          hold_resp_hi = '0;
        end
      join
      collect("load report held");
      $display("CASES load report, trial %0d: released %0d apart, reports at %0d and %0d", trial,
               gap, report_offered[REPORT_OUTPUT] - release_cycle,
               report_offered[REPORT_LOAD] - release_cycle);
      gap += int'(report_offered[REPORT_LOAD]) - int'(report_offered[REPORT_OUTPUT]);
      read_err_addr = '1;
      steady = 1'b0;
    end
  endtask

  // An encode report meets the report of a job refused at dispatch in one cycle. The encode
  // job's write response is held and released at a chosen cycle after the refused job's ring
  // index write starts.
  task automatic encode_report_phase();
    int gap;
    longint unsigned release_cycle;

    gap = 0;
    for (int unsigned trial = 0; trial < TRIALS_MAX && cover_of("report_held_encode") == 0; trial++) begin
      steady = 1'b1;
      hold_resp_lo = OUT_BASE + job_count * JOB_STRIDE;
      hold_resp_hi = hold_resp_lo + JOB_STRIDE;
      submit(encode_job(40, 3, 10));
      settle(HELD_ENCODE);
      submit(limit_job(40, 3, 2, 6, 1'b0, 1'b0, STATUS_QPP), 1'b0);
      @(negedge clk);
      release_cycle = cycle;
      fork
        begin
          repeat (gap < 0 ? -gap : 0) @(negedge clk);
          advance_ring();
        end
        begin
          repeat (gap > 0 ? gap : 0) @(negedge clk);
          hold_resp_lo = '1;
          hold_resp_hi = '0;
        end
      join
      collect("encode report held");
      $display("CASES encode report, trial %0d: released %0d apart, reports at %0d and %0d", trial,
               gap, report_offered[REPORT_DISPATCH] - release_cycle,
               report_offered[REPORT_ENCODE] - release_cycle);
      gap -= int'(report_offered[REPORT_ENCODE]) - int'(report_offered[REPORT_DISPATCH]);
      steady = 1'b0;
    end
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] value;
    job_t job;
    int unsigned halt_index;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // First access in the first cycle after reset
    reg_read(REG_ID, value);
    check(value == BLOCK_ID, "ID read in the first cycle after reset");
    write_ok(REG_IRQ_ENABLE, 32'd1);

    // Small blocks in both modes, with an invalid QPP pair among them
    submit(limit_job(40, 3, 10, 6, 1'b0, 1'b1, STATUS_OK));
    submit(limit_job(40, 3, 10, 6, 1'b1, 1'b0, STATUS_OK));
    submit(limit_job(40, 3, 2, 6, 1'b0, 1'b0, STATUS_QPP));
    submit(limit_job(1024, 31, 64, 2, 1'b1, 1'b1, STATUS_OK));
    submit(limit_job(40, 3, 10, 1, 1'b0, 1'b0, STATUS_OK));
    collect("small");

    // Back-to-back large blocks, so that loads overlap decodes
    submit(limit_job(6144, 263, 480, 6, 1'b0, 1'b1, STATUS_OK));
    submit(limit_job(6144, 263, 480, 6, 1'b1, 1'b1, STATUS_OK));
    submit(limit_job(6144, 263, 480, 6, 1'b0, 1'b1, STATUS_OK));
    submit(limit_job(40, 3, 10, 6, 1'b0, 1'b1, STATUS_OK));
    collect("large");

    // Early stops on both hard-decision buffers, a long block followed by short ones while
    // its decoded bits are still leaving
    w_ready_percent = 5;
    submit(zero_job(6144, 263, 480, 1'b1, 0));
    submit(zero_job(40, 3, 10, 1'b1, 0));
    submit(zero_job(40, 3, 10, 1'b0, 1));
    submit(zero_job(1024, 31, 64, 1'b0, 1));
    submit(zero_job(40, 3, 10, 1'b1, 0));
    collect("early stops");
    w_ready_percent = 75;

    // Decoded-bit write errors, one in the first burst of a long output
    job = limit_job(40, 3, 10, 2, 1'b0, 1'b1, STATUS_AXI_DEC_WR);
    write_err_addr = OUT_BASE + job_count * JOB_STRIDE;
    submit(job);
    collect("short write error");
    job = limit_job(6144, 263, 480, 1, 1'b0, 1'b0, STATUS_AXI_DEC_WR);
    write_err_addr = OUT_BASE + job_count * JOB_STRIDE + 8;
    submit(job);
    submit(limit_job(40, 3, 10, 1, 1'b0, 1'b0, STATUS_OK));
    collect("long write error");
    write_err_addr = '1;

    // An LLR read error part-way through the walk of a job with a soft-buffer write halts
    // dispatch, and the job queued behind it reads nothing until RESUME
    job = limit_job(1024, 31, 64, 2, 1'b0, 1'b1, STATUS_AXI_LLR_RD);
    job.expect_halt = 1'b1;
    read_err_addr = LLR_BASE + job_count * JOB_STRIDE + 1504;
    halt_index = ring_pi;
    submit(job);
    watch_lo = LLR_BASE + job_count * JOB_STRIDE;
    watch_hi = watch_lo + JOB_STRIDE;
    submit(limit_job(40, 3, 10, 2, 1'b0, 1'b1, STATUS_OK));
    collect_some("halt", 1);
    repeat (QUIET_CYCLES) @(posedge clk);
    reg_read(REG_CQ_PI, value);
    check(value[IDX_W-1:0] == IDX_W'(cq_ci), "no completion while halted");
    reg_read(REG_HALT, value);
    check(value[0] && value[12:8] == 5'(halt_index), "HALT names the failed job");
    check(watch_reads == 0, "the job behind a halt reads nothing");
    write_ok(REG_RESUME, 32'd1);
    collect("resume");
    check(watch_reads != 0, "the job behind a halt runs after RESUME");
    read_err_addr = '1;

    // Reset with two large jobs in flight, then a register access in the first cycle after
    submit(limit_job(6144, 263, 480, 6, 1'b0, 1'b1, STATUS_OK));
    submit(limit_job(6144, 263, 480, 6, 1'b0, 1'b1, STATUS_OK));
    repeat (9000) @(posedge clk);
    check(dut.u_sched.u_decode.state_r != 0, "reset lands during a decode");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reg_read(REG_CQ_PI, value);
    check(value == '0, "completion index is zero after reset");
    reg_read(REG_STATUS, value);
    check(value == '0, "block idle after reset");
    jobs.delete();
    ring_pi = 0;
    cq_ci   = 0;
    write_ok(REG_IRQ_ENABLE, 32'd1);
    submit(limit_job(40, 3, 10, 6, 1'b0, 1'b1, STATUS_OK));
    submit(limit_job(1024, 31, 64, 3, 1'b0, 1'b0, STATUS_OK));
    collect("after reset");

    // Directed cases after the timed phases, so that the measurements above stay as they were
    margin_phase();
    saturation_phase();
    abort_at_start_phase();
    load_report_phase();
    encode_report_phase();

    // THROUGHPUT
    foreach (cycles_of_6144[i]) begin
      check(cycles_of_6144[i] <= CYCLES_TARGET, $sformatf(
            "K = 6,144 job within %0d cycles, seen %0d", CYCLES_TARGET, cycles_of_6144[i]));
    end
    foreach (period_max[w]) begin
      $display("HALF_ITERATION W %0d: start to start %0d, first stage in to done %0d", w,
               period_max[w], span_max[w]);
    end
    check(period_max.exists(K_MAX / LANES), "half-iterations of K = 6,144 were measured");
    if (period_max.exists(K_MAX / LANES)) begin
      check(period_max[K_MAX/LANES] <= K_MAX / LANES + HALF_OVERHEAD_TARGET, $sformatf(
            "K = 6,144 half-iteration within W + %0d cycles", HALF_OVERHEAD_TARGET));
    end

    $display("CASES buffer waits %0d, running aborts %0d, start aborts %0d", buffer_waits,
             running_aborts, start_aborts);
    $display("CASES dropped beats %0d, overlapped load cycles %0d", dropped_beats,
             overlapped_loads);
    check(buffer_waits != 0 && running_aborts != 0 && dropped_beats != 0 && overlapped_loads != 0,
          "every scheduler case was reached");
    if (start_aborts != 0) begin
      cover_count["abort_at_start"] = start_aborts;
    end
    foreach (cover_count[name]) begin
      $display("COVER %s %0d", name, cover_count[name]);
    end
    foreach (REQUIRED_COVERS[i]) begin
      check(cover_of(REQUIRED_COVERS[i]) != 0, $sformatf("cover point %s hit", REQUIRED_COVERS[i]));
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
