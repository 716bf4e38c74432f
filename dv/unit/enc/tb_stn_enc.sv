// Unit testbench of stn_enc against the reference model's encoder and rate matcher.
module tb_stn_enc;
  import stn_pkg::*;
  import stn_model_pkg::*;

  localparam int unsigned K6144_CYCLES_MAX = 26000;
  localparam int unsigned JOB_TIMEOUT = 200000;
  localparam int unsigned GUARD_BYTES = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic start;
  desc_t desc;
  logic [SUBBLOCK_COLS-1:0][PERM_W-1:0] perm;
  logic busy;
  logic done;
  status_e status;
  logic first_fetch;  // the read command is accepted
  logic rd_cmd_valid;
  logic rd_cmd_ready;
  logic [AXI_ADDR_W-1:0] rd_cmd_addr;
  logic [DMA_BYTES_W-1:0] rd_cmd_bytes;
  logic rd_valid;
  logic rd_ready;
  logic [AXI_DATA_W-1:0] rd_data;
  logic rd_last;
  logic rd_done;
  logic rd_err;
  logic wr_cmd_valid;
  logic wr_cmd_ready;
  logic [AXI_ADDR_W-1:0] wr_cmd_addr;
  logic [DMA_BYTES_W-1:0] wr_cmd_bytes;
  logic wr_valid;
  logic wr_ready;
  logic [AXI_DATA_W-1:0] wr_data;
  logic wr_done;
  logic wr_err;

  stn_enc u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_desc        (desc),
      .i_perm        (perm),
      .o_busy        (busy),
      .o_done        (done),
      .o_status      (status),
      .o_rd_cmd_valid(rd_cmd_valid),
      .i_rd_cmd_ready(rd_cmd_ready),
      .o_rd_cmd_addr (rd_cmd_addr),
      .o_rd_cmd_bytes(rd_cmd_bytes),
      .i_rd_valid    (rd_valid),
      .o_rd_ready    (rd_ready),
      .i_rd_data     (rd_data),
      .i_rd_last     (rd_last),
      .i_rd_done     (rd_done),
      .i_rd_err      (rd_err),
      .o_wr_cmd_valid(wr_cmd_valid),
      .i_wr_cmd_ready(wr_cmd_ready),
      .o_wr_cmd_addr (wr_cmd_addr),
      .o_wr_cmd_bytes(wr_cmd_bytes),
      .o_wr_valid    (wr_valid),
      .i_wr_ready    (wr_ready),
      .o_wr_data     (wr_data),
      .i_wr_done     (wr_done),
      .i_wr_err      (wr_err)
  );

  assign first_fetch = rd_cmd_valid && rd_cmd_ready;

  // CHECKS
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // MEMORY
  byte unsigned mem[longint];

  function automatic byte unsigned mem_read(longint addr);
    if (!mem.exists(addr)) mem[addr] = 8'($urandom);
    return mem[addr];
  endfunction

  // STREAM MODELS
  // The encoder sees the client side of stn_dma: one command at a time, beats with random
  // gaps, a done pulse after the last beat or after an error.
  int rd_error_beat = -1;  // beat that answers with an error, -1 for none
  int wr_error_beat = -1;
  int gap_percent = 30;
  bit rd_busy;
  longint rd_word;
  int rd_beats_left;
  int rd_beat_index;
  bit rd_failing;
  int rd_fail_wait;
  bit wr_busy;
  longint wr_start;
  longint wr_end;
  longint wr_word;
  int wr_beats_left;
  int wr_beat_index;
  bit wr_failing;
  int wr_fail_wait;
  int wr_done_wait;
  int read_commands;
  int write_commands;
  int beats_after_done;
  int write_beats_dropped;

  function automatic logic [AXI_DATA_W-1:0] word_at(longint addr);
    logic [AXI_DATA_W-1:0] word;
    for (int lane = 0; lane < 8; lane++) word[8*lane+:8] = mem_read(addr + lane);
    return word;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_busy <= 1'b0;
      rd_valid <= 1'b0;
      rd_last <= 1'b0;
      rd_done <= 1'b0;
      rd_err <= 1'b0;
      rd_failing <= 1'b0;
    end else begin
      rd_done <= 1'b0;
      rd_err  <= 1'b0;
      if (rd_cmd_valid && rd_cmd_ready) begin
        rd_busy <= 1'b1;
        rd_word <= longint'(rd_cmd_addr) & ~longint'(7);
        rd_beats_left <= (int'(rd_cmd_addr % 8) + int'(rd_cmd_bytes) + 7) / 8;
        rd_beat_index <= 0;
        rd_failing <= 1'b0;
        read_commands <= read_commands + 1;
      end else if (rd_busy) begin
        if (rd_failing) begin
          rd_valid <= 1'b0;
          if (rd_fail_wait == 0) begin
            rd_done <= 1'b1;
            rd_err  <= 1'b1;
            rd_busy <= 1'b0;
          end else begin
            rd_fail_wait <= rd_fail_wait - 1;
          end
        end else if (rd_valid && rd_ready) begin
          rd_valid <= 1'b0;
          rd_last <= 1'b0;
          rd_word <= rd_word + 8;
          rd_beats_left <= rd_beats_left - 1;
          rd_beat_index <= rd_beat_index + 1;
          if (rd_beats_left == 1) begin
            rd_done <= 1'b1;
            rd_busy <= 1'b0;
          end
        end else if (!rd_valid) begin
          if (rd_beat_index == rd_error_beat) begin
            rd_failing   <= 1'b1;
            rd_fail_wait <= $urandom_range(12, 0);
          end else if ($urandom_range(99, 0) >= gap_percent) begin
            rd_valid <= 1'b1;
            rd_data  <= word_at(rd_word);
            rd_last  <= (rd_beats_left == 1);
          end
        end
      end
    end
  end

  assign rd_cmd_ready = rst_n && !rd_busy && !rd_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_busy <= 1'b0;
      wr_ready <= 1'b0;
      wr_done <= 1'b0;
      wr_err <= 1'b0;
      wr_failing <= 1'b0;
    end else begin
      wr_done <= 1'b0;
      wr_err  <= 1'b0;
      if (wr_valid && !wr_busy) begin
        beats_after_done <= beats_after_done + 1;
      end
      if (wr_cmd_valid && wr_cmd_ready) begin
        wr_busy <= 1'b1;
        wr_start <= longint'(wr_cmd_addr);
        wr_end <= longint'(wr_cmd_addr) + longint'(wr_cmd_bytes);
        wr_word <= longint'(wr_cmd_addr) & ~longint'(7);
        wr_beats_left <= (int'(wr_cmd_addr % 8) + int'(wr_cmd_bytes) + 7) / 8;
        wr_beat_index <= 0;
        wr_failing <= 1'b0;
        wr_done_wait <= -1;
        wr_ready <= 1'b0;
        write_commands <= write_commands + 1;
      end else if (wr_busy) begin
        if (wr_valid && wr_ready) begin
          if (wr_beat_index == wr_error_beat && !wr_failing) begin
            wr_failing   <= 1'b1;
            wr_fail_wait <= $urandom_range(20, 0);
          end
          if (wr_failing || wr_beat_index == wr_error_beat) begin
            write_beats_dropped <= write_beats_dropped + 1;
          end else begin
            for (int lane = 0; lane < 8; lane++) begin
              if (wr_word + lane >= wr_start && wr_word + lane < wr_end)
                mem[wr_word+lane] = wr_data[8*lane+:8];
            end
          end
          wr_word <= wr_word + 8;
          wr_beats_left <= wr_beats_left - 1;
          wr_beat_index <= wr_beat_index + 1;
          if (wr_beats_left == 1 && !wr_failing && wr_beat_index != wr_error_beat) begin
            wr_done_wait <= $urandom_range(10, 0);
          end
        end
        if (wr_failing) begin
          wr_ready <= 1'b1;
          if (wr_fail_wait == 0) begin
            wr_done  <= 1'b1;
            wr_err   <= 1'b1;
            wr_busy  <= 1'b0;
            wr_ready <= 1'b0;
          end else begin
            wr_fail_wait <= wr_fail_wait - 1;
          end
        end else if (wr_done_wait >= 0) begin
          wr_ready <= 1'b0;
          if (wr_done_wait == 0) begin
            wr_done <= 1'b1;
            wr_busy <= 1'b0;
          end
          wr_done_wait <= wr_done_wait - 1;
        end else begin
          wr_ready <= ($urandom_range(99, 0) >= gap_percent) &&
              !(wr_valid && wr_ready && wr_beats_left == 1);
        end
      end
    end
  end

  assign wr_cmd_ready = rst_n && !wr_busy && !wr_done;

  // CYCLE COUNT
  longint now = 0;
  longint fetch_cycle;

  always_ff @(posedge clk) begin
    now <= now + 1;
    if (first_fetch) fetch_cycle <= now;
  end

  // PHASE LENGTHS
  // Cycles of each encoder phase of the last job, printed for the K = 6,144 jobs
  longint phase_cycles[8];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (start) begin
        foreach (phase_cycles[i]) phase_cycles[i] <= 0;
      end else begin
        phase_cycles[int'(u_dut.state_r)] <= phase_cycles[int'(u_dut.state_r)] + 1;
      end
    end
  end

  // JOBS
  int perm_table[32];

  function automatic void standard_perm();
    perm_table = '{
        0,
        16,
        8,
        24,
        4,
        20,
        12,
        28,
        2,
        18,
        10,
        26,
        6,
        22,
        14,
        30,
        1,
        17,
        9,
        25,
        5,
        21,
        13,
        29,
        3,
        19,
        11,
        27,
        7,
        23,
        15,
        31
    };
  endfunction

  function automatic void shuffle_perm();
    standard_perm();
    perm_table.shuffle();
  endfunction

  // Expected bits by the model's rate matcher, or by a walk over the model's circular-buffer
  // map where E needs more turns than the rate matcher's guard allows
  function automatic void expected_bits(int k, int f, int e, int ncb, int rv, input int d0[],
                                        input int d1[], input int d2[], output bit e_bits[]);
    int stream[];
    int index[];
    int non_null;
    int q;
    int value;
    int n;
    bit model_bits[];
    stn_rm_model::cb_map(k, f, perm_table, stream, index);
    non_null = 0;
    for (q = 0; q < ncb; q++) if (stream[q] >= 0) non_null++;
    if (e <= 3 * non_null) begin
      stn_channel::rate_match(k, f, e, ncb, rv, perm_table, d0, d1, d2, e_bits);
      return;
    end
    stn_channel::rate_match(k, f, 3 * non_null, ncb, rv, perm_table, d0, d1, d2, model_bits);
    e_bits = new[e];
    n = 0;
    for (int j = 0; n < e; j++) begin
      q = (stn_rm_model::k0(k, ncb, rv) + j) % ncb;
      if (stream[q] < 0) continue;
      case (stream[q])
        0: value = d0[index[q]];
        1: value = d1[index[q]];
        default: value = d2[index[q]];
      endcase
      e_bits[n] = value[0];
      n++;
    end
    for (int i = 0; i < model_bits.size(); i++) begin
      if (model_bits[i] != e_bits[i]) begin
        $fatal(1, "tb_stn_enc: walk disagrees with the model's rate matcher at bit %0d", i);
      end
    end
  endfunction

  int jobs_run = 0;
  longint k6144_cycles = 0;

  task automatic run_job(int k, int f, int e, int ncb, int rv, int rd_fail = -1, int wr_fail = -1,
                         string name = "job", bit at_once = 1'b0);
    bit info[];
    bit c[];
    int d0[];
    int d1[];
    int d2[];
    bit e_bits[];
    longint in_addr;
    longint out_addr;
    int in_bytes;
    int out_bytes;
    byte unsigned old_bytes[];
    byte unsigned expect_byte;
    status_e expect_status;
    int waited;
    longint cycles;
    int f1;
    int f2;
    bit bytes_ok;
    bit mixed_ok;

    f1 = stn_qpp_table::f1_for(k);
    f2 = stn_qpp_table::f2_for(k);
    in_addr = 64'h1000_0000 + 8 * longint'($urandom_range(4000, 0));
    out_addr = 64'h2000_0000 + 8 * longint'($urandom_range(4000, 0));
    in_bytes = (k - f + 7) / 8;
    out_bytes = (e + 7) / 8;

    // information bits and the expected output
    info = new[k - f];
    c = new[k];
    foreach (info[n]) begin
      info[n] = 1'($urandom);
      c[f+n]  = info[n];
    end
    for (int b = 0; b < in_bytes; b++) begin
      byte unsigned value;
      value = 8'($urandom);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (8 * b + bit_index < k - f) value[bit_index] = info[8*b+bit_index];
      end
      mem[in_addr+b] = value;
    end
    stn_channel::encode(k, f, f1, f2, c, d0, d1, d2);
    expected_bits(k, f, e, ncb, rv, d0, d1, d2, e_bits);

    old_bytes = new[out_bytes + 2 * GUARD_BYTES];
    foreach (old_bytes[i]) begin
      old_bytes[i] = 8'($urandom);
      mem[out_addr-GUARD_BYTES+i] = old_bytes[i];
    end

    // descriptor
    desc = '0;
    desc.job_type = JOB_ENCODE;
    desc.k = K_W'(k);
    desc.f = K_W'(f);
    desc.f1 = QPP_F_W'(f1);
    desc.f2 = QPP_F_W'(f2);
    desc.e = CB_W'(e);
    desc.ncb = CB_W'(ncb);
    desc.rv = 2'(rv);
    desc.llr_addr = 32'(in_addr);
    desc.out_addr = 32'(out_addr);
    desc.sb_in_addr = 32'($urandom);
    desc.sb_out_addr = 32'($urandom);
    for (int col = 0; col < 32; col++) perm[col] = PERM_W'(perm_table[col]);
    rd_error_beat = rd_fail;
    wr_error_beat = wr_fail;
    expect_status = (rd_fail >= 0) ? STATUS_AXI_ENC_RD :
        (wr_fail >= 0) ? STATUS_AXI_ENC_WR : STATUS_OK;

    if (!at_once) @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    waited = 0;
    while (!done && waited < JOB_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(done, $sformatf("%s: K=%0d F=%0d E=%0d Ncb=%0d rv=%0d finished", name, k, f, e, ncb, rv));
    if (!done) return;
    cycles = now - fetch_cycle;
    check(status == expect_status, $sformatf(
          "%s: status 0x%02h, expected 0x%02h", name, status, expect_status));

    // output bytes
    bytes_ok = 1'b1;
    mixed_ok = 1'b1;
    for (int i = 0; i < out_bytes + 2 * GUARD_BYTES; i++) begin
      longint addr;
      int byte_index;
      addr = out_addr - GUARD_BYTES + i;
      byte_index = i - GUARD_BYTES;
      if (byte_index < 0 || byte_index >= out_bytes) begin
        if (mem[addr] != old_bytes[i]) begin
          bytes_ok = 1'b0;
          $display("  byte %0d outside the output changed", byte_index);
        end
        continue;
      end
      expect_byte = '0;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (8 * byte_index + bit_index < e) expect_byte[bit_index] = e_bits[8*byte_index+bit_index];
      end
      if (expect_status == STATUS_AXI_ENC_WR) begin
        if (mem[addr] != expect_byte && mem[addr] != old_bytes[i]) mixed_ok = 1'b0;
      end else if (expect_status == STATUS_AXI_ENC_RD) begin
        if (mem[addr] != old_bytes[i]) bytes_ok = 1'b0;
      end else if (mem[addr] != expect_byte) begin
        if (bytes_ok) begin
          $display("  first wrong byte %0d: 0x%02h, expected 0x%02h", byte_index, mem[addr],
                   expect_byte);
        end
        bytes_ok = 1'b0;
      end
    end
    check(bytes_ok && mixed_ok, $sformatf(
          "%s: K=%0d F=%0d E=%0d Ncb=%0d rv=%0d output bytes", name, k, f, e, ncb, rv));
    if (expect_status == STATUS_AXI_ENC_RD) begin
      check(!wr_cmd_valid && !wr_busy, $sformatf("%s: no write after a read error", name));
    end
    if (k == 6144 && e == 18444 && expect_status == STATUS_OK) begin
      $display("PHASES geometry %0d read %0d trellis %0d rate %0d drain %0d end %0d",
               phase_cycles[1], phase_cycles[2], phase_cycles[3], phase_cycles[4], phase_cycles[5],
               phase_cycles[6]);
      k6144_cycles = cycles;
      check(cycles <= K6144_CYCLES_MAX, $sformatf(
            "%s: %0d cycles from the first fetch", name, cycles));
    end
    $display("JOB %s K=%0d F=%0d E=%0d Ncb=%0d rv=%0d status=0x%02h cycles=%0d", name, k, f, e,
             ncb, rv, status, cycles);
    jobs_run++;
    rd_error_beat = -1;
    wr_error_beat = -1;
  endtask

  function automatic int kpi_of(int k);
    return stn_rm_model::kpi(k);
  endfunction

  function automatic int random_k();
    return stn_qpp_table::k_at($urandom_range(stn_qpp_table::count() - 1, 0));
  endfunction

  task automatic reset_for(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // TESTS
  initial begin
    int k;
    int f;
    int ncb;
    int e;
    int seed;
    int cut_cycles[3] = '{100, 3000, 7000};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    start = 1'b0;
    desc  = '0;
    perm  = '0;
    standard_perm();
    reset_for(3);

    // K = 40 with and without filler, every rv, full and short circular buffers
    for (int rv = 0; rv < 4; rv++) begin
      run_job(40, 8, 100, stn_rm_model::kw(40), rv, -1, -1, "k40_filler");
      run_job(40, 0, 132, stn_rm_model::kw(40), rv, -1, -1, "k40");
      run_job(40, 24, 60, kpi_of(40) + 17, rv, -1, -1, "k40_short_ncb");
    end

    // every E across two beat boundaries, so the last beat holds 0 to 63 bits
    for (int bits = 60; bits <= 140; bits++) begin
      run_job(40, 0, bits, stn_rm_model::kw(40), bits % 4, -1, -1, "e_sweep");
    end
    for (int bits = 120; bits <= 136; bits++) begin
      run_job(1056, 16, bits, stn_rm_model::kw(1056), bits % 4, -1, -1, "e_sweep");
    end

    // K = 6,144 at E = 18,444
    run_job(6144, 0, 18444, stn_rm_model::kw(6144), 0, -1, -1, "k6144");
    run_job(6144, 32, 18444, stn_rm_model::kw(6144), 2, -1, -1, "k6144_rv2");

    // repetition: E up to several times Ncb
    run_job(40, 8, 32767, kpi_of(40), 1, -1, -1, "k40_repeat");
    run_job(1024, 4, 9000, kpi_of(1024) + 101, 3, -1, -1, "k1024_repeat");
    run_job(104, 0, 2000, stn_rm_model::kw(104) - 5, 0, -1, -1, "k104_repeat");

    // random sizes, filler, rv, Ncb and E with a shuffled column table
    for (int i = 0; i < 40; i++) begin
      if (i % 4 == 0) shuffle_perm();
      k   = random_k();
      f   = (i % 3 == 0) ? 0 : $urandom_range(((i % 3 == 1) ? 64 : k - 1), 0);
      ncb = $urandom_range(stn_rm_model::kw(k), kpi_of(k));
      e   = $urandom_range((i % 5 == 0) ? 3 * ncb : ncb, 1);
      if (e > 32767) e = 32767;
      gap_percent = (i % 2 == 0) ? 0 : 50;
      run_job(k, f, e, ncb, i % 4, -1, -1, "random");
    end
    gap_percent = 30;
    standard_perm();

    // read errors, each followed by a clean job
    run_job(40, 8, 120, stn_rm_model::kw(40), 0, 0, -1, "read_error_first");
    run_job(40, 8, 120, stn_rm_model::kw(40), 1, -1, -1, "after_read_error");
    run_job(2048, 0, 6000, stn_rm_model::kw(2048), 2, 17, -1, "read_error_mid");
    run_job(2048, 0, 6000, stn_rm_model::kw(2048), 2, -1, -1, "after_read_error");

    // write errors, each followed by a clean job
    run_job(512, 16, 1600, stn_rm_model::kw(512), 0, -1, 0, "write_error_first");
    run_job(512, 16, 1600, stn_rm_model::kw(512), 0, -1, -1, "after_write_error");
    run_job(6144, 0, 18444, stn_rm_model::kw(6144), 1, -1, 150, "write_error_mid");
    run_job(6144, 0, 18444, stn_rm_model::kw(6144), 1, -1, -1, "after_write_error");
    run_job(40, 0, 130, stn_rm_model::kw(40), 3, -1, 2, "write_error_last");
    run_job(40, 0, 130, stn_rm_model::kw(40), 3, -1, -1, "after_write_error");

    // reset in the middle of a job, then a job in the first cycle after reset
    // in the read, the trellis and the walk
    for (int hold = 0; hold < 3; hold++) begin
      fork
        run_job(6144, 0, 18444, stn_rm_model::kw(6144), 0, -1, -1, "cut_by_reset");
      join_none
      repeat (cut_cycles[hold]) @(posedge clk);
      disable fork;
      $display("CUT in encoder state %s", u_dut.state_r.name());
      start <= 1'b0;
      rst_n <= 1'b0;
      repeat (hold + 1) @(posedge clk);
      rst_n <= 1'b1;
      #1;
      check(rd_cmd_ready && wr_cmd_ready, "stream models ready in the first cycle after reset");
      check(!busy && !rd_cmd_valid && !wr_cmd_valid && !wr_valid && !done, $sformatf(
            "quiet in the first cycle after reset (busy %0b rd %0b wr %0b %0b done %0b)",
            busy,
            rd_cmd_valid,
            wr_cmd_valid,
            wr_valid,
            done
            ));
      run_job(296, 8, 900, stn_rm_model::kw(296), hold, -1, -1, "after_reset", 1'b1);
    end

    check(beats_after_done == 0, $sformatf("%0d write beats offered after done", beats_after_done));
    $display("K6144_CYCLES %0d", k6144_cycles);
    $display("JOBS %0d", jobs_run);
    $display("tb_stn_enc: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // TIME-OUT
  initial begin
    #(64'd2_000_000_000);
    $fatal(1, "tb_stn_enc: time-out");
  end

endmodule
