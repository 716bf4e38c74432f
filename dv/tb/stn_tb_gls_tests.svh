// NETLIST TEST
class stn_tb_gls_tests extends stn_tb_cover_tests;

  function new(stn_tb_env env, int jobs, string latency_file);
    super.new(env, jobs, latency_file);
  endfunction

  virtual task run(string name);
    if (name == "gls") gls();
    else super.run(name);
  endtask

  // K = 40, a HARQ pair at K = 512 on two soft buffers, an encode job and a K = 512 job with a
  // 24-bit CRC and early state decision, kept short because the netlist runs slowly. With
  // +GLS_STIMULUS and +GLS_EXPECT it also writes every block input, sampled on the falling edge,
  // and the model's values of every output byte and completion word, for the replay of the same
  // run on the netlist.
  task gls();
    stn_tb_job             list[$];
    stn_tb_job             first;
    stn_tb_job             crc_job;
    int                    rvs[$];
    string                 path;
    int                    stimulus;
    int                    expect_file;
    bit                    recording = 1'b1;
    virtual stn_tb_axi_if  axi = env.mem.vif;
    virtual stn_tb_axil_if axil = env.vif;

    list.push_back(valid_job(K_MIN));
    first = env.gen.make(512);
    first.d.iter_limit = ITER_W'(3);
    rvs.push_back(0);
    rvs.push_back(2);
    harq_chain(list, first, rvs, 1'b0, 1'b0, 100);
    list.push_back(encode_job(256, 1));

    // CRC stop with early state decision
    // The firmware setting T = 80, S = 4 decided no stage in 50 channels drawn here, because the
    // CRC stop ends nearly all of them before iteration 4, so T = 60 from iteration 1 is used.
    // The channel is drawn again until the model reads a decided state back before the CRC stop.
    for (int t = 0; t < 100; t++) begin
      real eb_n0 = env.range(5, 60) / 10.0;
      crc_job = env.gen.make(512);
      crc_job.d.f = '0;
      crc_job.d.crc_len = CRC_LEN_W'(24);
      crc_job.d.crc_poly = CRC_MAX'('h864CFB);
      crc_job.d.crc_stop = 1'b1;
      crc_job.d.sign_count = '0;
      crc_job.d.iter_limit = ITER_W'(ITER_MAX);
      crc_job.d.sb_write = 1'b0;
      crc_job.d.ncb = CB_W'(stn_rm_model::kw(512));
      crc_job.d.e = CB_W'(stn_rm_model::max_e(512, 0, stn_rm_model::kw(512)));
      set_esd(crc_job, 60, 1);
      crc_job.es_n0 = eb_n0 + 10.0 * $log10(real'(512) / real'(crc_job.d.e));
      env.gen.make_llr(crc_job);
      env.expect_result(crc_job);
      if (crc_job.exp.stop == STOP_CRC && crc_job.exp.half_iters inside {[3 : 6]} &&
          crc_job.acc_exp[ACC_DECIDED_RD] > 0)
        break;
    end
    require(crc_job, crc_job.exp.stop == STOP_CRC && crc_job.acc_exp[ACC_DECIDED_RD] > 0,
            "CRC stop after a decided state was read back");
    env.place(crc_job);
    env.load(crc_job);
    list.push_back(crc_job);

    foreach (list[i]) require(list[i], list[i].exp.status == STATUS_OK, "status OK");
    require(list[2], list[2].d.harq && list[2].d.sb_write, "HARQ with soft-buffer write");

    // Block inputs, one line a cycle, the first line after the cycle it was taken in
    stimulus = $value$plusargs("GLS_STIMULUS=%s", path) ? $fopen(path, "w") : 0;
    if (stimulus != 0) begin
      @(negedge axil.i_clk);
      $fwrite(stimulus, "%0d\n", axil.cycle);
      fork
        while (recording) begin
          $fwrite(stimulus, "%h\n", {axil.rst_n, axil.awvalid, axil.awaddr, axil.awprot,
                                     axil.wvalid, axil.wdata, axil.wstrb, axil.bready,
                                     axil.arvalid, axil.araddr, axil.arprot, axil.rready,
                                     axi.awready, axi.wready, axi.bvalid, axi.bid, axi.bresp,
                                     axi.arready, axi.rvalid, axi.rid, axi.rdata, axi.rresp,
                                     axi.rlast});
          @(negedge axil.i_clk);
        end
      join_none
    end

    foreach (list[i]) env.submit(list[i], 1'b0);
    finish_jobs(1000000);
    if (stimulus != 0) begin
      recording = 1'b0;
      @(negedge axil.i_clk);
      $fclose(stimulus);
    end

    // Model values: 0 address byte for memory, 1 address low high for a completion word
    expect_file = $value$plusargs("GLS_EXPECT=%s", path) ? $fopen(path, "w") : 0;
    if (expect_file != 0) begin
      foreach (list[n]) begin
        stn_tb_job j = list[n];
        bit [AXIL_ADDR_W-1:0] base = REG_CMPL_BASE + AXIL_ADDR_W'(64 * (j.index % RING_SLOTS));
        bit [31:0] result = {11'b0, 5'(j.exp.half_iters), 2'b0, j.exp.halt, j.exp.sb_invalid,
                             2'(j.exp.crc), 2'(j.exp.stop), 8'(j.exp.status)};
        if (j.is_encode()) begin
          foreach (j.enc_bytes[i]) $fwrite(expect_file, "0 %h %h %h\n", j.d.out_addr + 32'(i),
                                           j.enc_bytes[i], j.enc_bytes[i]);
        end else begin
          foreach (j.exp.decoded[i]) $fwrite(expect_file, "0 %h %h %h\n", j.d.out_addr + 32'(i),
                                             j.exp.decoded[i], j.exp.decoded[i]);
          if (j.d.sb_write) begin
            foreach (j.exp.sb_out[i]) $fwrite(expect_file, "0 %h %h %h\n",
                                              j.d.sb_out_addr + 32'(i), j.exp.sb_out[i],
                                              j.exp.sb_out[i]);
          end
        end
        $fwrite(expect_file, "1 %h %h %h\n", base + 4 * CMPL_RESULT, result, result);
        $fwrite(expect_file, "1 %h %h %h\n", base + 4 * CMPL_CYCLES, 32'd1, 32'hFFFF_FFFF);
        $fwrite(expect_file, "1 %h %h %h\n", base + 4 * CMPL_TAG, j.d.tag, j.d.tag);
        for (int m = 0; m < ACC_COUNTERS; m++) begin
          bit [31:0] low = m == ACC_DROPPED ? 0 : 32'(j.acc_exp[m]);
          bit [31:0] high = m == ACC_DROPPED ? 32'(j.dropped_max) : 32'(j.acc_exp[m]);
          $fwrite(expect_file, "1 %h %h %h\n", base + 4 * (CMPL_ACC_BASE + m), low, high);
        end
        for (int w = CMPL_ACC_BASE + ACC_COUNTERS; w < CMPL_WORDS; w++) begin
          $fwrite(expect_file, "1 %h %h %h\n", base + 4 * w, 32'd0, 32'd0);
        end

        // The packed RESULT word must match the fields the scoreboard checked
        stn_tb_report::check_hex(j.num, "RESULT word against the written value", result,
                                 j.cmpl[CMPL_RESULT]);
      end
      $fclose(expect_file);
    end
  endtask

endclass
